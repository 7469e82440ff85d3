// ============================================================================
// mnd_ref_model_pkg.sv : transaction-level reference model of the cache
// ============================================================================

package mnd_ref_model_pkg;
  import mnd_pkg::*;
  import mnd_tb_pkg::*;

  // ==========================================================================
  // One fill read of a watched line
  // ==========================================================================

  // The MSHR that a read miss or bypass opened, and the memory's response to
  // each beat of its fill read as the beats arrive
  class mnd_model_fill;
    line_addr_t line;
    longint     open_cycle;
    int         beats_seen;
    mnd_resp_e  resp        [BEATS];
    longint     last_cycle;

    function new(line_addr_t line_address, longint cycle);
      line       = line_address;
      open_cycle = cycle;
      beats_seen = 0;
      foreach (resp[b]) resp[b] = RESP_OKAY;
      last_cycle = -1;
    endfunction
  endclass

  // ==========================================================================
  // One line request of a transaction
  // ==========================================================================

  // A transaction is cut into line requests at every transfer whose line
  // differs from the previous transfer's line.  A FIXED burst is one request,
  // and a WRAP burst that comes back to its first line makes a second one.
  class mnd_model_visit;
    line_addr_t       line;
    int               first_beat;
    int               last_beat;
    line_data_t       wdata;
    line_be_t         wbe;
    bit               serialized;
    int               slice;
    mnd_ser_outcome_e outcome;
    line_data_t       snapshot;
    mnd_resp_e        expect_resp;
    longint           ser_cycle;
    mnd_resp_e        ecc_resp;
    logic [BEATS-1:0] error_beats;
    bit               data_unknown;
    bit               write_lost;
    mnd_model_fill    fill;

    function new(line_addr_t line_address, int beat);
      line        = line_address;
      first_beat  = beat;
      last_beat   = beat;
      wdata       = '0;
      wbe         = '0;
      serialized  = 1'b0;
      slice       = -1;
      outcome     = SER_OTHER;
      snapshot    = '0;
      expect_resp = RESP_OKAY;
      ser_cycle   = -1;
      ecc_resp    = RESP_OKAY;
      error_beats = '0;
      data_unknown = 1'b0;
      write_lost  = 1'b0;
      fill        = null;
    endfunction
  endclass

  class mnd_model_txn;
    int                          port;
    bit                          write;
    logic           [S_ID_W-1:0] id;
    addr_t                       addr;
    int                          len;
    int                          size;
    int                          burst;
    logic           [USER_W-1:0] user;
    logic           [ QOS_W-1:0] qos;
    int unsigned                 serial;
    longint                      accept_cycle;
    longint                      start_cycle;
    longint                      first_cycle;
    longint                      backpressure_at_start;
    int                          earlier_requests;
    int                          w_beats;
    int                          r_beats;
    bit                          timed_out;
    mnd_model_visit              visits                [ $];
    int                          beat_visit            [];

    function new(int port_index, bit is_write, logic [S_ID_W-1:0] axi_id, addr_t address,
                 int burst_len, int burst_size, int burst_type, logic [USER_W-1:0] axi_user,
                 logic [QOS_W-1:0] axi_qos, longint cycle, int unsigned number);
      port                  = port_index;
      write                 = is_write;
      id                    = axi_id;
      addr                  = address;
      len                   = burst_len;
      size                  = burst_size;
      burst                 = burst_type;
      user                  = axi_user;
      qos                   = axi_qos;
      accept_cycle          = cycle;
      start_cycle           = cycle;
      first_cycle           = -1;
      backpressure_at_start = 0;
      earlier_requests      = 0;
      serial                = number;
      w_beats               = 0;
      r_beats               = 0;
      timed_out             = 1'b0;
      beat_visit            = new[len + 1];
      for (int n = 0; n <= len; n++) begin
        line_addr_t line = line_of(beat_addr(n));
        if (n == 0 || visits[$].line != line) begin
          mnd_model_visit visit = new(line, n);
          visits.push_back(visit);
        end
        visits[$].last_beat = n;
        beat_visit[n] = visits.size() - 1;
      end
    endfunction

    function addr_t beat_addr(int n);
      return transfer_addr(addr, len, size, burst, n);
    endfunction

    function bit all_serialized();
      foreach (visits[i]) if (!visits[i].serialized) return 1'b0;
      return 1'b1;
    endfunction

    // Line requests of this transaction not yet complete
    function int requests_open();
      if (write) return visits.size();
      if (r_beats > len) return 0;
      return visits.size() - beat_visit[r_beats];
    endfunction

    function bit all_hit();
      foreach (visits[i]) if (visits[i].outcome != SER_HIT) return 1'b0;
      return 1'b1;
    endfunction

    function string describe();
      return $sformatf(
          "port %0d %s id=%0h addr=%010h len=%0d size=%0d burst=%0d accepted@%0d",
          port,
          write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst,
          accept_cycle
      );
    endfunction
  endclass

  // Summary of a completed read, kept for the latency targets
  typedef struct {
    int                port;
    logic [S_ID_W-1:0] id;
    addr_t             addr;
    longint            accept_cycle;
    longint            first_cycle;
    bit                all_hit;
  } read_summary_t;

  `include "mnd_line_model.svh"

  `include "mnd_maint_model.svh"

  // ==========================================================================
  // The model
  // ==========================================================================

  class mnd_ref_model;
    int unsigned   num_ports;
    int unsigned   num_slices;
    int unsigned   num_mem_ports;
    int unsigned   num_sets;

    // Memory contents in serialization order
    line_data_t    mem                     [      line_addr_t];

    // Open transactions
    mnd_model_txn  read_open               [        MAX_PORTS] [        NUM_IDS] [$];
    mnd_model_txn  write_open              [        MAX_PORTS] [        NUM_IDS] [$];
    mnd_model_txn  w_order                 [        MAX_PORTS] [              $];
    beat_data_t    early_data              [        MAX_PORTS] [              $];
    beat_strb_t    early_strobes           [        MAX_PORTS] [              $];
    bit            early_last              [        MAX_PORTS] [              $];
    mnd_model_txn  open_txns[int unsigned];
    int            locked_txn              [        MAX_PORTS];
    int unsigned   next_serial;

    // Configuration the tests have programmed
    int            qos_map                 [        MAX_PORTS] [QOS_MAP_ENTRIES];
    mnd_region_t   regions                 [      NUM_REGIONS];
    mnd_region_t   old_regions             [      NUM_REGIONS];
    longint        remap_window_first;
    longint        remap_window_last;
    mnd_maint_model maint;
    mnd_line_model lines;

    // A netlist has no serialization records, so a line request is then put
    // in line order when its port takes it (reads) or when its last W beat
    // arrives (writes).  That order is exact only while no two open
    // transactions share a line, which the model checks.
    bit            order_at_ports;

    // Completion bound of one line request (T_req) in cycles, and cycles of
    // requester backpressure on R and B per port, which extend it
    longint        bound;
    longint        extra_bound;
    longint        backpressure            [        MAX_PORTS];

    // Results
    read_summary_t reads_done              [                $];
    int unsigned   read_outcomes           [mnd_ser_outcome_e];
    int unsigned   write_outcomes          [mnd_ser_outcome_e];
    int unsigned   slice_outcomes[int];
    int unsigned   other_records;
    int unsigned   beats_checked;
    int unsigned   reads_completed;
    int unsigned   writes_completed;
    int unsigned   error_responses;
    int unsigned   aborted;

    function new(int unsigned ports, int unsigned slices, int unsigned mem_ports,
                 int unsigned sets);
      num_ports      = ports;
      num_slices     = slices;
      num_mem_ports  = mem_ports;
      num_sets       = sets;
      next_serial    = 0;
      order_at_ports = 1'b0;
      bound          = 10000;
      extra_bound    = 0;
      foreach (backpressure[p]) backpressure[p] = 0;
      other_records    = 0;
      beats_checked    = 0;
      reads_completed  = 0;
      writes_completed = 0;
      error_responses  = 0;
      aborted          = 0;
      foreach (locked_txn[p]) locked_txn[p] = -1;
      for (int p = 0; p < MAX_PORTS; p++) begin
        for (int i = 0; i < QOS_MAP_ENTRIES; i++) qos_map[p][i] = -1;
      end
      foreach (regions[r]) regions[r] = '0;
      old_regions        = regions;
      remap_window_first = -1;
      remap_window_last  = -1;
      lines = new(slices, sets, MAX_WAYS);
      maint = new(this);
      ecc_reset();
      pf_reset();
      pf_records       = 0;
      pf_fills_total   = 0;
      pf_useful_hits   = 0;
      pf_useful_merges = 0;
      pf_demand_merges = 0;
      pf_demand_hits   = 0;
      pf_fill_errors   = 0;
      foreach (pf_slice_records[s, k]) pf_slice_records[s][k] = 0;
    endfunction

    `include "dv/model/mnd_ref_model_ecc.svh"

    `include "dv/model/mnd_ref_model_prefetch.svh"

    // ========================================================================
    // Memory image
    // ========================================================================

    function line_data_t read_line(line_addr_t line);
      if (mem.exists(line)) return mem[line];
      return initial_line(line);
    endfunction

    function void write_line(line_addr_t line, line_data_t data, line_be_t enables);
      line_data_t mask = be_to_bits(enables);
      mem[line] = (read_line(line) & ~mask) | (data & mask);
    endfunction

    function int memory_port_of(line_addr_t line);
      if (num_mem_ports <= 1) return 0;
      return int'(mem_channel(line, log2_ceil(num_mem_ports)));
    endfunction

    // After a reset the cache has lost its dirty lines, so the image becomes
    // whatever the memories hold
    function void resync_from_memories();
      line_addr_t line;
      line_addr_t lines[$];
      if (mem.first(line)) begin
        do lines.push_back(line); while (mem.next(line));
      end
      foreach (lines[i]) mem[lines[i]] = get_memory(memory_port_of(lines[i])).peek(lines[i]);
      for (int port = 0; port < num_mem_ports; port++) begin
        mnd_mem_state memory = get_memory(port);
        if (memory.lines.first(line)) begin
          do mem[line] = memory.lines[line]; while (memory.lines.next(line));
        end
      end
    endfunction

    // ========================================================================
    // Address mapping
    // ========================================================================

    function int slice_of(line_addr_t line);
      logic [ADDR_W-12-1:0] page = (ADDR_W - 12)'(line >> (12 - LINE_OFFSET_W));
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (regions[r].enable && page >= regions[r].base && page <= regions[r].limit) begin
          return regions[r].pinned ? int'(regions[r].slice) : hashed_slice(line);
        end
      end
      return hashed_slice(line);
    endfunction

    // Table of the last remap started under traffic, and the cycles within
    // which an accepted transaction may use either table
    function int table_slice(mnd_region_t entries[NUM_REGIONS], line_addr_t line);
      logic [ADDR_W-12-1:0] page = (ADDR_W - 12)'(line >> (12 - LINE_OFFSET_W));
      for (int r = 0; r < NUM_REGIONS; r++) begin
        if (entries[r].enable && page >= entries[r].base && page <= entries[r].limit) begin
          return entries[r].pinned ? int'(entries[r].slice) : hashed_slice(line);
        end
      end
      return hashed_slice(line);
    endfunction

    function void remap_under_traffic(int region, mnd_region_t entry, longint first,
                                      longint last);
      old_regions        = regions;
      regions[region]    = entry;
      remap_window_first = first;
      remap_window_last  = last;
    endfunction

    function int hashed_slice(line_addr_t line);
      if (num_slices <= 1) return 0;
      return int'(slice_hash(line, log2_ceil(num_slices)));
    endfunction

    function int set_of(line_addr_t line);
      return int'(line_set(line, log2_ceil(num_sets)));
    endfunction

    function void set_qos_entry(int port, int index, int partition);
      qos_map[port][index] = partition;
    endfunction

    // ========================================================================
    // Requester side
    // ========================================================================

    function void ar_accept(int port, logic [S_ID_W-1:0] id, addr_t address, int len, int size,
                            int burst, logic [USER_W-1:0] user, logic [QOS_W-1:0] qos,
                            longint cycle);
      mnd_model_txn txn = new(
          port, 1'b0, id, address, len, size, burst, user, qos, cycle, next_serial++
      );
      stamp_bound(txn);
      if (order_at_ports) begin
        check_lines_apart(txn);
        foreach (txn.visits[v]) order_at_port(txn, txn.visits[v], cycle);
      end
      pf_demand_accept(txn);
      read_open[port][id].push_back(txn);
      open_txns[txn.serial] = txn;
    endfunction

    function void aw_accept(int port, logic [S_ID_W-1:0] id, addr_t address, int len, int size,
                            int burst, logic [USER_W-1:0] user, logic [QOS_W-1:0] qos,
                            longint cycle);
      mnd_model_txn txn = new(
          port, 1'b1, id, address, len, size, burst, user, qos, cycle, next_serial++
      );
      stamp_bound(txn);
      if (order_at_ports) check_lines_apart(txn);
      write_open[port][id].push_back(txn);
      w_order[port].push_back(txn);
      open_txns[txn.serial] = txn;
      while (early_data[port].size() != 0 && w_order[port].size() != 0) begin
        take_w_beat(port, early_data[port].pop_front(), early_strobes[port].pop_front(),
                    early_last[port].pop_front());
      end
    endfunction

    // Inputs of the completion bound taken at acceptance
    function void stamp_bound(mnd_model_txn txn);
      txn.backpressure_at_start = backpressure[txn.port];
      foreach (open_txns[serial]) begin
        if (open_txns[serial].port == txn.port) begin
          txn.earlier_requests += open_txns[serial].requests_open();
        end
      end
    endfunction

    longint last_w_cycle;

    function void w_beat(int port, beat_data_t data, beat_strb_t strobes, bit last, longint cycle);
      last_w_cycle = cycle;
      if (w_order[port].size() == 0) begin
        early_data[port].push_back(data);
        early_strobes[port].push_back(strobes);
        early_last[port].push_back(last);
        return;
      end
      take_w_beat(port, data, strobes, last);
    endfunction

    function void take_w_beat(int port, beat_data_t data, beat_strb_t strobes, bit last);
      mnd_model_txn txn = w_order[port][0];
      int n = txn.w_beats;
      addr_t address = txn.beat_addr(n);
      beat_strb_t lanes = transfer_lanes(address, txn.size) & strobes;
      mnd_model_visit visit = txn.visits[txn.beat_visit[n]];
      line_be_t enables = beat_to_line_be(address, lanes);
      line_data_t mask = be_to_bits(enables);
      if (last != (n == txn.len)) begin
        tb_error($sformatf("model: WLAST=%0b on beat %0d of %s", last, n, txn.describe()));
      end
      visit.wdata = (visit.wdata & ~mask) | (beat_to_line_data(address, data) & mask);
      visit.wbe   = visit.wbe | enables;
      if (order_at_ports && n == visit.last_beat) order_at_port(txn, visit, last_w_cycle);
      txn.w_beats++;
      if (txn.w_beats > txn.len) begin
        txn.start_cycle = last_w_cycle;
        void'(w_order[port].pop_front());
      end
    endfunction

    // ========================================================================
    // Line order taken at the ports
    // ========================================================================

    function void check_lines_apart(mnd_model_txn txn);
      foreach (open_txns[serial]) begin
        foreach (open_txns[serial].visits[i]) begin
          foreach (txn.visits[j]) begin
            if (open_txns[serial].visits[i].line == txn.visits[j].line) begin
              tb_error($sformatf(
                       "model: %s shares line %09h with open %s, so its order is not known at the ports",
                       txn.describe(),
                       txn.visits[j].line,
                       open_txns[serial].describe()
                       ));
            end
          end
        end
      end
    endfunction

    function void order_at_port(mnd_model_txn txn, mnd_model_visit visit, longint cycle);
      visit.serialized = 1'b1;
      visit.slice      = slice_of(visit.line);
      visit.outcome    = SER_OTHER;
      visit.ser_cycle  = cycle;
      if (txn.write) begin
        write_line(visit.line, visit.wdata, visit.wbe);
      end else begin
        visit.snapshot    = read_line(visit.line);
        visit.expect_resp = expected_read_resp(visit.line, visit.outcome);
      end
    endfunction

    // ========================================================================
    // Serialization records
    // ========================================================================

    function mnd_resp_e expected_read_resp(line_addr_t line, mnd_ser_outcome_e outcome);
      mnd_mem_state memory;
      if (outcome == SER_POISONED) return RESP_SLVERR;
      if (outcome == SER_HIT) return RESP_OKAY;
      memory = get_memory(memory_port_of(line));
      if (memory.read_error.exists(line)) return memory.read_error[line];
      return RESP_OKAY;
    endfunction

    function void ser(int slice, mnd_ser_t rec, longint cycle);
      mnd_model_txn   txn;
      mnd_model_visit visit;
      int             port = int'(rec.port);
      int             expected_slice;
      int             index;

      if (rec.op == OP_PREFETCH) begin
        prefetch_record(slice, rec, cycle);
        return;
      end
      if (rec.op == OP_MAINT) maint.visit(slice, rec, cycle);
      if (rec.op != OP_READ && rec.op != OP_WRITE) begin
        bit known = lines.find(slice, rec.line) != null;
        other_records++;
        lines.injected(slice, rec, cycle);
        if (rec.op == OP_FIXUP) maint.fixup(slice, rec, known);
        if (rec.op == OP_FIXUP) pf_fixup(slice, rec);
        if (rec.op == OP_MAINT) pf_walk(slice, rec.line);
        ecc_other_record(slice, rec, cycle);
        return;
      end

      if (port >= num_ports) begin
        tb_error(
            $sformatf(
            "model: slice %0d serialized a request of port %0d, which does not exist", slice, port
            ));
        return;
      end
      if ((rec.op == OP_WRITE) != rec.write) begin
        tb_error($sformatf("model: slice %0d record op=%0d with write=%0b", slice, rec.op, rec.write
                 ));
      end

      // Oldest open transaction of this port and ID with an unserialized
      // request of this line
      if (rec.op == OP_WRITE) begin
        for (int i = 0; i < write_open[port][rec.axi_id].size(); i++) begin
          txn = write_open[port][rec.axi_id][i];
          foreach (txn.visits[v]) begin
            if (!txn.visits[v].serialized && txn.visits[v].line == rec.line) begin
              visit = txn.visits[v];
              break;
            end
          end
          if (visit != null) break;
        end
      end else begin
        for (int i = 0; i < read_open[port][rec.axi_id].size(); i++) begin
          txn = read_open[port][rec.axi_id][i];
          foreach (txn.visits[v]) begin
            if (!txn.visits[v].serialized && txn.visits[v].line == rec.line) begin
              visit = txn.visits[v];
              break;
            end
          end
          if (visit != null) break;
        end
      end
      if (visit == null) begin
        tb_error($sformatf(
                 "model: slice %0d serialized a %s of line %09h for port %0d ID %0h at cycle %0d, which no open transaction needs",
                 slice,
                 rec.write ? "write" : "read",
                 rec.line,
                 port,
                 rec.axi_id,
                 cycle
                 ));
        return;
      end

      // A transaction accepted before a remap's hold uses the old table, one
      // accepted after its release the new one
      expected_slice = slice_of(rec.line);
      if (txn.accept_cycle <= remap_window_last && table_slice(old_regions, rec.line) == slice) begin
        expected_slice = slice;
      end
      if (txn.accept_cycle < remap_window_first) expected_slice = table_slice(old_regions, rec.line);
      if (expected_slice != slice) begin
        tb_error($sformatf(
                 "model: line %09h of %s serialized in slice %0d, its slice is %0d",
                 rec.line,
                 txn.describe(),
                 slice,
                 expected_slice
                 ));
      end

      // Partition from the programmed QoS map
      index = int'({txn.user[PART_ID_W-1:0], txn.qos});
      if (qos_map[port][index] >= 0 && int'(rec.part) != qos_map[port][index]) begin
        tb_error($sformatf(
                 "model: %s serialized with partition %0d, the QoS map gives %0d",
                 txn.describe(),
                 rec.part,
                 qos_map[port][index]
                 ));
      end

      visit.serialized = 1'b1;
      visit.slice      = slice;
      visit.outcome    = mnd_ser_outcome_e'(rec.outcome);
      visit.ser_cycle  = cycle;
      count_slice_outcome(slice, visit.outcome);
      maint.before_request(slice, rec, cycle);
      ecc_request(slice, rec, visit, cycle);

      if (rec.op == OP_WRITE) begin
        if (txn.w_beats <= visit.last_beat) begin
          tb_error($sformatf(
                   "model: %s line %09h serialized at cycle %0d before its W data arrived",
                   txn.describe(),
                   rec.line,
                   cycle
                   ));
        end
        if (rec.full != (&visit.wbe)) begin
          tb_error($sformatf(
                   "model: %s line %09h serialized with full=%0b, byte enables %016h",
                   txn.describe(),
                   rec.line,
                   rec.full,
                   visit.wbe
                   ));
        end
        if (!visit.write_lost) write_line(rec.line, visit.wdata, visit.wbe);
        write_outcomes[visit.outcome] = write_outcomes.exists(visit.outcome) ?
            write_outcomes[visit.outcome] + 1 : 1;
      end else begin
        visit.snapshot = read_line(rec.line);
        visit.expect_resp = expected_read_resp(rec.line, visit.outcome);
        if (visit.ecc_resp != RESP_OKAY) visit.expect_resp = visit.ecc_resp;
        bind_fill(slice, rec, visit, cycle);
        read_outcomes[visit.outcome] = read_outcomes.exists(visit.outcome) ?
            read_outcomes[visit.outcome] + 1 : 1;
      end

      lines.request(slice, rec, txn.user, txn.accept_cycle, cycle, txn.describe());
      pf_demand(slice, rec, cycle);
      if (!rec.write && visit.outcome == SER_MISS_ALLOC && is_poisoned(slice, rec.line)) begin
        poisoned_fill(slice, rec.line);
      end
      maint.after_request(slice, rec);
    endfunction

    // Way of a slice whose last allocation record took the line, or -1
    function int way_of(int slice, line_addr_t line);
      mnd_line_state state = lines.find(slice, line);
      return state == null ? -1 : state.way;
    endfunction

    // ========================================================================
    // Responses
    // ========================================================================

    function void r_beat(int port, logic [S_ID_W-1:0] id, beat_data_t data, mnd_resp_e resp,
                         bit last, longint cycle);
      mnd_model_txn   txn;
      mnd_model_visit visit;
      int             n;
      addr_t          address;
      beat_strb_t     lanes;
      beat_data_t     expected;
      beat_data_t     mask;
      mnd_resp_e      expected_resp;

      if (read_open[port][id].size() == 0) begin
        tb_error(
            $sformatf(
            "model: port %0d R beat with RID %0h at cycle %0d, no read outstanding", port, id, cycle
            ));
        return;
      end
      txn = read_open[port][id][0];
      n   = txn.r_beats;

      // Beats of one line request are contiguous on the port
      if (locked_txn[port] >= 0 && locked_txn[port] != int'(txn.serial)) begin
        tb_error($sformatf(
                 "model: port %0d R beat of ID %0h at cycle %0d interrupts a line of another transaction",
                 port,
                 id,
                 cycle
                 ));
      end

      visit   = txn.visits[txn.beat_visit[n]];
      address = txn.beat_addr(n);
      lanes   = transfer_lanes(address, txn.size);
      if (n == 0) txn.first_cycle = cycle;
      expected_resp = visit.error_beats[address[LINE_OFFSET_W-1]] ? RESP_SLVERR : visit.expect_resp;
      if (visit.fill != null && expected_resp == RESP_OKAY) begin
        expected_resp = fill_beat_resp(visit, address[LINE_OFFSET_W-1], txn, n, cycle);
      end

      if (!visit.serialized) begin
        tb_error($sformatf(
                 "model: %s beat %0d (line %09h) returned at cycle %0d before its line was serialized",
                 txn.describe(),
                 n,
                 visit.line,
                 cycle
                 ));
      end else begin
        if (resp != expected_resp) begin
          tb_error($sformatf(
                   "model: %s beat %0d RRESP %0d, expected %0d (outcome %s, cycle %0d)",
                   txn.describe(),
                   n,
                   resp,
                   expected_resp,
                   visit.outcome.name(),
                   cycle
                   ));
        end
        if (expected_resp == RESP_OKAY && !visit.data_unknown) begin
          expected = visit.snapshot[address[LINE_OFFSET_W-1]*DATA_W+:DATA_W];
          for (int lane = 0; lane < STRB_W; lane++) mask[lane*8+:8] = {8{lanes[lane]}};
          if (((data ^ expected) & mask) != '0) begin
            tb_error($sformatf(
                     "model: %s beat %0d (line %09h, serialized in slice %0d at cycle %0d, %s) data mismatch at cycle %0d\n  expected %064h\n  seen     %064h\n  lanes    %08h",
                     txn.describe(),
                     n,
                     visit.line,
                     visit.slice,
                     visit.ser_cycle,
                     visit.outcome.name(),
                     cycle,
                     expected & mask,
                     data & mask,
                     lanes
                     ));
          end
        end else begin
          error_responses++;
        end
      end
      beats_checked++;

      if (last != (n == txn.len)) begin
        tb_error($sformatf(
                 "model: %s RLAST=%0b on beat %0d at cycle %0d", txn.describe(), last, n, cycle));
      end

      txn.r_beats++;
      if (txn.r_beats <= txn.len && txn.beat_visit[txn.r_beats] == txn.beat_visit[n]) begin
        locked_txn[port] = int'(txn.serial);
      end else begin
        locked_txn[port] = -1;
      end

      if (last || txn.r_beats > txn.len) begin
        read_summary_t summary;
        void'(read_open[port][id].pop_front());
        open_txns.delete(txn.serial);
        reads_completed++;
        summary.port         = port;
        summary.id           = id;
        summary.addr         = txn.addr;
        summary.accept_cycle = txn.accept_cycle;
        summary.first_cycle  = txn.first_cycle;
        summary.all_hit      = txn.all_hit();
        reads_done.push_back(summary);
      end
    endfunction

    function void b_resp(int port, logic [S_ID_W-1:0] id, mnd_resp_e resp, longint cycle);
      mnd_model_txn txn;
      if (write_open[port][id].size() == 0) begin
        tb_error(
            $sformatf(
            "model: port %0d B with BID %0h at cycle %0d, no write outstanding", port, id, cycle));
        return;
      end
      txn = write_open[port][id].pop_front();
      if (txn.w_beats <= txn.len) begin
        tb_error($sformatf(
                 "model: %s answered at cycle %0d before its last W beat", txn.describe(), cycle));
      end
      if (!txn.all_serialized()) begin
        tb_error($sformatf(
                 "model: %s answered at cycle %0d before every line was serialized",
                 txn.describe(),
                 cycle
                 ));
      end
      if (resp != RESP_OKAY) begin
        tb_error($sformatf(
                 "model: %s BRESP %0d at cycle %0d, expected OKAY", txn.describe(), resp, cycle));
      end
      open_txns.delete(txn.serial);
      writes_completed++;
    endfunction

    // ========================================================================
    // Progress, reset and the end of a test
    // ========================================================================

    // A transaction completes within (A + N + 1) request bounds of its start,
    // where A counts earlier open line requests of its port and N its own,
    // plus every cycle its port held back R or B
    function void check_progress(longint cycle);
      foreach (open_txns[serial]) begin
        mnd_model_txn txn = open_txns[serial];
        longint limit = (txn.earlier_requests + txn.visits.size() + 1) * bound + extra_bound +
            backpressure[txn.port] - txn.backpressure_at_start;
        if (!txn.timed_out && cycle - txn.start_cycle > limit) begin
          txn.timed_out = 1'b1;
          tb_error($sformatf(
                   "model: %s not complete after %0d cycles (bound %0d): %0d of %0d lines serialized, %0d beats returned",
                   txn.describe(),
                   cycle - txn.start_cycle,
                   limit,
                   count_serialized(
                       txn
                   ),
                   txn.visits.size(),
                   txn.write ? 0 : txn.r_beats
                   ));
        end
      end
    endfunction

    function void report_open(int limit);
      int shown = 0;
      foreach (open_txns[serial]) begin
        mnd_model_txn txn = open_txns[serial];
        if (shown++ >= limit) break;
        $display("  open: %s, %0d of %0d lines serialized, %0d beats returned", txn.describe(),
                 count_serialized(txn), txn.visits.size(), txn.r_beats);
        foreach (txn.visits[v]) begin
          mnd_mem_state memory = get_memory(memory_port_of(txn.visits[v].line));
          int unsigned reads = memory.reads_seen.exists(
              txn.visits[v].line
          ) ? memory.reads_seen[txn.visits[v].line] : 0;
          if (txn.visits[v].serialized) begin
            $display("    line %09h slice %0d %s at cycle %0d, %0d memory reads of it",
                     txn.visits[v].line, txn.visits[v].slice, txn.visits[v].outcome.name(),
                     txn.visits[v].ser_cycle, reads);
          end else begin
            $display("    line %09h not serialized", txn.visits[v].line);
          end
        end
      end
    endfunction

    function int count_serialized(mnd_model_txn txn);
      int count = 0;
      foreach (txn.visits[i]) if (txn.visits[i].serialized) count++;
      return count;
    endfunction

    function int open_count();
      return open_txns.num();
    endfunction

    // Everything in flight is lost with the requesters, which are reset too
    function void reset();
      aborted += open_txns.num();
      open_txns.delete();
      for (int port = 0; port < MAX_PORTS; port++) begin
        for (int id = 0; id < NUM_IDS; id++) begin
          read_open[port][id].delete();
          write_open[port][id].delete();
        end
        w_order[port].delete();
        early_data[port].delete();
        early_strobes[port].delete();
        early_last[port].delete();
        locked_txn[port] = -1;
      end
      lines.reset();
      for (int p = 0; p < MAX_PORTS; p++) begin
        for (int i = 0; i < QOS_MAP_ENTRIES; i++) qos_map[p][i] = -1;
      end
      foreach (regions[r]) regions[r] = '0;
      old_regions        = regions;
      remap_window_first = -1;
      remap_window_last  = -1;
      maint.reset();
      ecc_reset();
      pf_reset();
    endfunction

    function void final_check();
      foreach (open_txns[serial]) begin
        tb_error($sformatf(
                 "model: %s still open at the end of the test", open_txns[serial].describe()));
      end
      for (int port = 0; port < num_ports; port++) begin
        if (early_data[port].size() != 0) begin
          tb_error($sformatf(
                   "model: port %0d has %0d W beats without a write address",
                   port,
                   early_data[port].size()
                   ));
        end
      end
    endfunction

    function int unsigned outcome_count(bit write, mnd_ser_outcome_e outcome);
      if (write) return write_outcomes.exists(outcome) ? write_outcomes[outcome] : 0;
      return read_outcomes.exists(outcome) ? read_outcomes[outcome] : 0;
    endfunction

    function void count_slice_outcome(int slice, mnd_ser_outcome_e outcome);
      int key = slice * 8 + int'(outcome);
      slice_outcomes[key] = slice_outcomes.exists(key) ? slice_outcomes[key] + 1 : 1;
    endfunction

    // Serialized read and write line requests of one slice with one outcome
    function int unsigned slice_outcome_count(int slice, mnd_ser_outcome_e outcome);
      int key = slice * 8 + int'(outcome);
      return slice_outcomes.exists(key) ? slice_outcomes[key] : 0;
    endfunction

    function int unsigned slice_request_count(int slice);
      int unsigned total = 0;
      for (int outcome = 0; outcome < 8; outcome++) begin
        total += slice_outcome_count(slice, mnd_ser_outcome_e'(outcome));
      end
      return total;
    endfunction

    function void report();
      $display(
          "model: %0d reads and %0d writes completed, %0d R beats checked, %0d error responses, %0d aborted by reset",
          reads_completed, writes_completed, beats_checked, error_responses, aborted);
      $display("model: read lines  hit %0d, miss %0d, merged %0d, bypass %0d, poisoned %0d",
               outcome_count(0, SER_HIT), outcome_count(0, SER_MISS_ALLOC), outcome_count(
               0, SER_MISS_MERGE), outcome_count(0, SER_BYPASS), outcome_count(0, SER_POISONED));
      $display("model: write lines hit %0d, miss %0d, merged %0d, bypass %0d, other records %0d",
               outcome_count(1, SER_HIT), outcome_count(1, SER_MISS_ALLOC), outcome_count(
               1, SER_MISS_MERGE), outcome_count(1, SER_BYPASS), other_records);
      lines.report();
      pf_report();
    endfunction
  endclass
endpackage
