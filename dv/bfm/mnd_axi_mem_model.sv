// ============================================================================
// mnd_axi_mem_model.sv : AXI4 DRAM channel model for one memory port
// ============================================================================

module mnd_axi_mem_model
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
#(
    parameter int PORT_INDEX    = 0,
    parameter int NUM_MEM_PORTS = 1,
    parameter int ID_W          = M_ID_W,
    // Check the attributes and ordering rules that the cache promises
    parameter bit STRICT        = 1'b1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [   ID_W-1:0] awid,
    input  logic [ ADDR_W-1:0] awaddr,
    input  logic [  LEN_W-1:0] awlen,
    input  logic [ SIZE_W-1:0] awsize,
    input  logic [BURST_W-1:0] awburst,
    input  logic               awlock,
    input  logic [        3:0] awcache,
    input  logic [        2:0] awprot,
    input  logic [  QOS_W-1:0] awqos,
    input  logic               awvalid,
    output logic               awready,
    input  logic [ DATA_W-1:0] wdata,
    input  logic [ STRB_W-1:0] wstrb,
    input  logic               wlast,
    input  logic               wvalid,
    output logic               wready,
    output logic [   ID_W-1:0] bid,
    output logic [        1:0] bresp,
    output logic               bvalid,
    input  logic               bready,
    input  logic [   ID_W-1:0] arid,
    input  logic [ ADDR_W-1:0] araddr,
    input  logic [  LEN_W-1:0] arlen,
    input  logic [ SIZE_W-1:0] arsize,
    input  logic [BURST_W-1:0] arburst,
    input  logic               arlock,
    input  logic [        3:0] arcache,
    input  logic [        2:0] arprot,
    input  logic [  QOS_W-1:0] arqos,
    input  logic               arvalid,
    output logic               arready,
    output logic [   ID_W-1:0] rid,
    output logic [ DATA_W-1:0] rdata,
    output logic [        1:0] rresp,
    output logic               rlast,
    output logic               rvalid,
    input  logic               rready
);

  localparam int unsigned MEM_BITS = log2_ceil(NUM_MEM_PORTS);

  // Jobs are objects, so beats can be added to the one in a queue
  class read_job;
    int unsigned            serial;
    logic        [ID_W-1:0] id;
    addr_t                  addr;
    int                     len;
    int                     size;
    int                     burst;
    longint                 ready_cycle;
    longint                 accept_cycle;
    int                     beat;
    mnd_mem_inject          last_fault;
    mnd_mem_inject          wrong_id;
    mnd_resp_e              beat_resp   [$];
  endclass

  class write_job;
    int unsigned            serial;
    logic        [ID_W-1:0] id;
    addr_t                  addr;
    int                     len;
    int                     size;
    int                     burst;
    longint                 ready_cycle;
    int                     beats_in;
    beat_data_t             data        [$];
    beat_strb_t             strobes     [$];
  endclass

  typedef struct {
    logic [ID_W-1:0] id;
    mnd_resp_e       resp;
    line_addr_t      line;
  } b_job_t;

  mnd_mem_state state;
  read_job      read_jobs     [          $];
  write_job     write_jobs    [          $];
  beat_data_t   early_data    [          $];
  beat_strb_t   early_strobes [          $];
  b_job_t       b_jobs        [          $];
  int unsigned  writes_open   [line_addr_t];
  int unsigned  reads_open    [line_addr_t];
  int unsigned  next_serial;
  int unsigned  r_serial;
  int           r_chosen;
  int unsigned  ar_blocked;
  int unsigned  aw_blocked;
  int unsigned  w_blocked;
  int unsigned  r_gaps;
  int unsigned  b_gaps;
  b_job_t       b_current;
  longint       cycle;

  // Injected responses on the R and B channels
  mnd_mem_inject r_stray;
  int            r_stray_beat;
  logic          r_stray_out;
  // The beat on R names no operation, so the reference model skips it
  logic          r_unowned;
  int unsigned   wrong_id_open;
  mnd_mem_inject b_stray;
  logic          b_stray_out;
  // Kind of the injected response whose last handshake was at the edge
  // before, for the cover points, or -1
  int            r_inject_accepted;
  int            b_inject_accepted;

  initial begin
    state       = get_memory(PORT_INDEX);
    cycle       = 0;
    next_serial = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Ready for the next cycle.  A run of cycles with VALID high and READY low
  // never exceeds backpressure_max, except while the memory is stalled.
  function automatic logic next_ready(inout int unsigned blocked, input logic valid,
                                      input logic ready);
    if (valid && !ready) blocked++;
    else blocked = 0;
    if (state.stall) return 1'b0;
    if (blocked >= state.backpressure_max) return 1'b1;
    return $urandom_range(99) < state.ready_percent;
  endfunction

  // Whether a response may go out this cycle, with gap runs bounded the same way
  function automatic bit response_slot(inout int unsigned gaps, input int unsigned gap_percent);
    if (state.stall) return 1'b0;
    if (gaps < state.backpressure_max && $urandom_range(99) < gap_percent) begin
      gaps++;
      return 1'b0;
    end
    gaps = 0;
    return 1'b1;
  endfunction

  function automatic int unsigned pick_latency();
    if (state.latency_max <= state.latency_min) return state.latency_min;
    return $urandom_range(state.latency_max, state.latency_min);
  endfunction

  // ==========================================================================
  // Request checks
  // ==========================================================================

  function automatic void check_request(string channel, logic [ID_W-1:0] id, addr_t address,
                                        int len, int size, int burst, logic lock, logic [3:0] cache,
                                        logic [2:0] prot, logic [3:0] qos);
    line_addr_t line = line_of(address);
    int expected = (NUM_MEM_PORTS > 1) ? int'(mem_channel(line, MEM_BITS)) : 0;
    if (expected != PORT_INDEX) begin
      tb_error($sformatf(
               "memory port %0d: %s of line %09h belongs to memory port %0d",
               PORT_INDEX,
               channel,
               line,
               expected
               ));
    end
    if (!STRICT) return;
    if (len != 1 || size != 5 || burst != BURST_INCR || address[LINE_OFFSET_W-1:0] != 0) begin
      tb_error($sformatf(
               "memory port %0d: %s addr=%010h len=%0d size=%0d burst=%0d is not one line",
               PORT_INDEX,
               channel,
               address,
               len,
               size,
               burst
               ));
    end
    if (cache != 4'b0011 || prot != 3'b000 || qos != 4'd0 || lock != 1'b0) begin
      tb_error($sformatf(
               "memory port %0d: %s cache=%0h prot=%0h qos=%0h lock=%0b differ from the fixed attributes",
               PORT_INDEX,
               channel,
               cache,
               prot,
               qos,
               lock
               ));
    end
    // Every memory operation of a line waits for the acknowledgement of every
    // earlier write of that line.
    if (writes_open.exists(line) && writes_open[line] != 0) begin
      state.ordering_errors++;
      tb_error($sformatf(
               "memory port %0d: %s of line %09h issued while %0d earlier write(s) of it are unacknowledged",
               PORT_INDEX,
               channel,
               line,
               writes_open[line]
               ));
    end
  endfunction

  // ==========================================================================
  // AR and R
  // ==========================================================================

  function automatic void accept_read();
    read_job job = new();
    line_addr_t line = line_of(araddr);
    check_request("read", arid, araddr, int'(arlen), int'(arsize), int'(arburst), arlock, arcache,
                  arprot, arqos);
    if (STRICT && state.read_ids_open.exists(arid) && state.read_ids_open[arid] != 0) begin
      tb_error($sformatf("memory port %0d: read ID %0h reused while outstanding", PORT_INDEX, arid
               ));
    end
    state.read_ids_open[arid] =
        state.read_ids_open.exists(arid) ? state.read_ids_open[arid] + 1 : 1;
    reads_open[line]    = reads_open.exists(line) ? reads_open[line] + 1 : 1;
    job.serial          = next_serial++;
    job.id              = arid;
    job.addr            = araddr;
    job.len             = int'(arlen);
    job.size            = int'(arsize);
    job.burst           = int'(arburst);
    job.accept_cycle    = cycle;
    job.ready_cycle     = cycle + pick_latency() - 1;
    job.beat            = 0;
    job.last_fault      = null;
    if (state.last_inject.exists(line)) begin
      job.last_fault = state.last_inject[line];
      job.last_fault.id = int'(arid);
      job.last_fault.sent = 1'b1;
      state.last_inject.delete(line);
    end
    if (state.next_read_resp.exists(line)) begin
      job.beat_resp = state.next_read_resp[line];
      state.next_read_resp.delete(line);
    end
    job.wrong_id = null;
    if (state.wrong_id_inject.exists(line)) begin
      job.wrong_id = state.wrong_id_inject[line];
      job.wrong_id.owner_id = int'(arid);
      state.wrong_id_inject.delete(line);
    end
    read_jobs.push_back(job);
    state.reads++;
    state.outstanding_reads++;
    state.reads_seen[line] = state.reads_seen.exists(line) ? state.reads_seen[line] + 1 : 1;
  endfunction

  // Oldest job of each ID is eligible; beats of different IDs interleave when
  // enabled.  Returns the job index or -1.
  function automatic int choose_read_job();
    int     eligible       [$];
    int     chosen = -1;
    longint oldest = cycle;
    if (!response_slot(r_gaps, state.r_gap_percent)) return -1;
    for (int i = 0; i < read_jobs.size(); i++) begin
      bit older_same_id = 1'b0;
      for (int j = 0; j < i; j++) if (read_jobs[j].id == read_jobs[i].id) older_same_id = 1'b1;
      if (!older_same_id && read_jobs[i].ready_cycle <= cycle) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    // Without interleaving a started burst keeps the channel
    if (!state.interleave) begin
      foreach (eligible[k]) if (read_jobs[eligible[k]].beat != 0) return eligible[k];
    end
    // A job ready for long goes first, which bounds the latency
    foreach (eligible[k]) begin
      if (read_jobs[eligible[k]].ready_cycle + 16 < oldest) begin
        oldest = read_jobs[eligible[k]].ready_cycle;
        chosen = eligible[k];
      end
    end
    if (chosen < 0) chosen = eligible[$urandom_range(eligible.size()-1)];
    return chosen;
  endfunction

  task automatic drive_read_beat(int chosen);
    addr_t address = transfer_addr(
        read_jobs[chosen].addr,
        read_jobs[chosen].len,
        read_jobs[chosen].size,
        read_jobs[chosen].burst,
        read_jobs[chosen].beat
    );
    line_addr_t line = line_of(address);
    line_data_t image = state.peek(line);
    mnd_resp_e  resp = RESP_OKAY;
    if (read_jobs[chosen].beat == 0) begin
      int latency = int'(cycle - read_jobs[chosen].accept_cycle) + 1;
      state.read_latency[line] = latency;
      if (latency > state.max_read_latency) state.max_read_latency = latency;
    end
    rid   <= read_jobs[chosen].id;
    rlast <= (read_jobs[chosen].beat == read_jobs[chosen].len);
    if (read_jobs[chosen].last_fault != null) begin
      if (read_jobs[chosen].last_fault.kind == INJECT_EARLY_LAST)
        rlast <= (read_jobs[chosen].beat == 0);
      else rlast <= 1'b0;
    end
    r_serial = read_jobs[chosen].serial;
    r_stray_out <= 1'b0;
    r_unowned   <= 1'b0;
    // The wrong ID is picked at the first beat, and AR waits until the
    // second is taken
    if (read_jobs[chosen].wrong_id != null) begin
      if (read_jobs[chosen].beat == 0) begin
        read_jobs[chosen].wrong_id.id   = stray_id(read_jobs[chosen].wrong_id, 1'b0);
        read_jobs[chosen].wrong_id.sent = 1'b1;
        wrong_id_open++;
      end
      rid       <= ID_W'(read_jobs[chosen].wrong_id.id);
      r_unowned <= 1'b1;
    end
    if (read_jobs[chosen].beat < read_jobs[chosen].beat_resp.size()) begin
      resp = read_jobs[chosen].beat_resp[read_jobs[chosen].beat];
    end else if (state.read_error.exists(line)) begin
      resp = state.read_error[line];
    end
    rresp <= resp;
    if (resp == RESP_OKAY) rdata <= image[address[LINE_OFFSET_W-1]*DATA_W+:DATA_W];
    else rdata <= {(DATA_W / 32) {32'hDEAD_BEEF}};
    rvalid <= 1'b1;
  endtask

  // ==========================================================================
  // Injected responses
  // ==========================================================================

  function automatic bit read_open_elsewhere(int id);
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (m != PORT_INDEX && get_memory(m).read_open(id)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit write_open_elsewhere(int id);
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (m != PORT_INDEX && get_memory(m).write_open(id)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ID of a stray response, never one outstanding on this port. The IDs
  // outstanding here are fixed from now until the stray's last handshake,
  // because the channel's AR or AW is held off meanwhile.
  function automatic int stray_id(mnd_mem_inject record, bit write);
    int candidates[$];
    int slots = write ? (1 << MEM_ID_W) : state.id_mshrs;
    // An address that waits now keeps waiting, since VALID stays high and
    // READY is held low from this edge; up to 2000 edges are tried for one
    if (record.choice == STRAY_PENDING) begin
      logic valid = write ? awvalid : arvalid;
      logic ready = write ? awready : arready;
      int   id = write ? int'(awid) : int'(arid);
      if (valid && !ready && !(write ? state.write_open(id) : state.read_open(id))) begin
        record.pending = 1'b1;
        return id;
      end
      if (++record.tries < 2000) return -1;
    end
    if (record.choice == STRAY_ABSENT_SLICE) begin
      for (int slice = int'(state.id_slices); slice < MAX_SLICES; slice++) begin
        for (int slot = 0; slot < slots; slot++) candidates.push_back((slice << MEM_ID_W) | slot);
      end
    end
    for (int slice = 0; slice < int'(state.id_slices); slice++) begin
      if (record.slice_wanted >= 0 && slice != record.slice_wanted) continue;
      for (int slot = 0; slot < slots; slot++) begin
        int id = (slice << MEM_ID_W) | slot;
        bit here = write ? state.write_open(id) : state.read_open(id);
        bit elsewhere = write ? write_open_elsewhere(id) : read_open_elsewhere(id);
        bit other_channel = write ? state.read_open(id) : state.write_open(id);
        case (record.choice)
          STRAY_OTHER_CHANNEL: if (!here && other_channel) candidates.push_back(id);
          STRAY_OTHER_PORT: if (!here && elsewhere) candidates.push_back(id);
          STRAY_ALIAS: begin
            int alias_id = id | (1 << MSHR_W);
            if (!write && here && !state.read_open(alias_id)) candidates.push_back(alias_id);
          end
          default: if (!here && !elsewhere) candidates.push_back(id);
        endcase
      end
    end
    // A choice that finds no ID falls back to an idle one
    if (candidates.size() == 0 && record.choice != STRAY_IDLE) begin
      record.choice = STRAY_IDLE;
      return stray_id(record, write);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic bit start_stray_read();
    bit busy_burst = 1'b0;
    if (state.r_inject.size() == 0 || state.stall || state.inject_hold) return 1'b0;
    if (!state.interleave) foreach (read_jobs[i]) if (read_jobs[i].beat != 0) busy_burst = 1'b1;
    if (busy_burst) return 1'b0;
    r_stray = state.r_inject[0];
    if (r_stray.kind == INJECT_STRAY_READ && r_stray.choice != STRAY_GIVEN)
      r_stray.id = stray_id(r_stray, 1'b0);
    if (r_stray.id >= 0 && state.read_open(r_stray.id)) begin
      tb_error($sformatf("memory port %0d: stray read ID %03h is outstanding", PORT_INDEX,
                         r_stray.id));
    end
    if (r_stray.id < 0) begin
      r_stray = null;
      return 1'b0;
    end
    void'(state.r_inject.pop_front());
    r_stray.aliased    = state.read_open(r_stray.id & ~(1 << MSHR_W));
    r_stray.other_port = read_open_elsewhere(r_stray.id);
    r_stray.sent       = 1'b1;
    r_stray_beat       = 0;
    return 1'b1;
  endfunction

  // RLAST is set on the last beat of the stray
  task automatic drive_stray_beat();
    rid         <= ID_W'(r_stray.id);
    rlast       <= (r_stray_beat == r_stray.beats - 1);
    rresp       <= RESP_OKAY;
    for (int word = 0; word < DATA_W / 32; word++) rdata[word*32+:32] <= $urandom();
    rvalid      <= 1'b1;
    r_stray_out <= 1'b1;
    r_unowned   <= 1'b1;
  endtask

  function automatic int finish_inject(mnd_mem_inject record);
    record.done       = 1'b1;
    record.done_cycle = cycle;
    state.injected.push_back(record);
    return int'(record.kind);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      r_stray_out <= 1'b0;
      r_unowned <= 1'b0;
      wrong_id_open = 0;
      r_inject_accepted <= -1;
      r_stray = null;
      read_jobs.delete();
      state.read_ids_open.delete();
      state.r_inject.delete();
      state.extra_inject.delete();
      state.last_inject.delete();
      state.wrong_id_inject.delete();
      reads_open.delete();
      state.outstanding_reads = 0;
    end else begin
      if (arvalid && arready) accept_read();

      // Beat accepted
      r_inject_accepted <= -1;
      if (rvalid && rready && r_stray_out) begin
        r_stray_beat++;
        if (r_stray_beat == r_stray.beats) begin
          r_inject_accepted <= finish_inject(r_stray);
          r_stray = null;
        end
      end else if (rvalid && rready) begin
        for (int i = 0; i < read_jobs.size(); i++) begin
          if (read_jobs[i].serial == r_serial) begin
            read_jobs[i].beat++;
            if (read_jobs[i].beat == 1 && state.beat_hold.exists(line_of(read_jobs[i].addr))) begin
              read_jobs[i].ready_cycle = cycle + state.beat_hold[line_of(read_jobs[i].addr)];
              state.beat_hold.delete(line_of(read_jobs[i].addr));
            end
            if (read_jobs[i].beat > read_jobs[i].len) begin
              if (read_jobs[i].last_fault != null)
                r_inject_accepted <= finish_inject(read_jobs[i].last_fault);
              if (read_jobs[i].wrong_id != null) begin
                r_inject_accepted <= finish_inject(read_jobs[i].wrong_id);
                wrong_id_open--;
              end
              state.read_ids_open[read_jobs[i].id]--;
              if (state.extra_inject.size() != 0 && !state.read_open(int'(read_jobs[i].id))) begin
                state.extra_inject[0].id = int'(read_jobs[i].id);
                state.r_inject.push_front(state.extra_inject.pop_front());
              end
              reads_open[line_of(read_jobs[i].addr)]--;
              read_jobs.delete(i);
              state.outstanding_reads--;
            end
            break;
          end
        end
      end

      // Next beat: an injected pair goes out whole first, then the oldest
      // job of each ID is eligible, and beats of different IDs interleave
      // when enabled
      if (!rvalid || rready) begin
        if (r_stray == null) void'(start_stray_read());
        if (r_stray != null) begin
          drive_stray_beat();
        end else begin
          r_chosen = choose_read_job();
          if (r_chosen >= 0) drive_read_beat(r_chosen);
          else rvalid <= 1'b0;
        end
      end
      arready <= next_ready(ar_blocked, arvalid, arready) && r_stray == null &&
          state.r_inject.size() == 0 && wrong_id_open == 0;
    end
  end

  // ==========================================================================
  // AW, W, commit and B
  // ==========================================================================

  function automatic void count_w_done(write_job job);
    line_addr_t line = line_of(job.addr);
    state.w_done_seen[line] = state.w_done_seen.exists(line) ? state.w_done_seen[line] + 1 : 1;
  endfunction

  function automatic bit write_held(write_job job);
    return state.b_hold || state.b_hold_lines.exists(line_of(job.addr));
  endfunction

  function automatic void attach_beat(beat_data_t data, beat_strb_t strobes, logic last);
    for (int i = 0; i < write_jobs.size(); i++) begin
      if (write_jobs[i].beats_in <= write_jobs[i].len) begin
        write_jobs[i].data.push_back(data);
        write_jobs[i].strobes.push_back(strobes);
        write_jobs[i].beats_in++;
        if (write_jobs[i].beats_in == write_jobs[i].len + 1) count_w_done(write_jobs[i]);
        if (last != (write_jobs[i].beats_in == write_jobs[i].len + 1)) begin
          tb_error($sformatf(
                   "memory port %0d: WLAST=%0b on beat %0d of a %0d-beat write",
                   PORT_INDEX,
                   last,
                   write_jobs[i].beats_in,
                   write_jobs[i].len + 1
                   ));
        end
        return;
      end
    end
    early_data.push_back(data);
    early_strobes.push_back(strobes);
  endfunction

  function automatic void accept_write();
    write_job   job = new();
    line_addr_t line = line_of(awaddr);
    check_request("write", awid, awaddr, int'(awlen), int'(awsize), int'(awburst), awlock, awcache,
                  awprot, awqos);
    if (STRICT && state.write_ids_open.exists(awid) && state.write_ids_open[awid] != 0) begin
      tb_error($sformatf("memory port %0d: write ID %0h reused while outstanding", PORT_INDEX, awid
               ));
    end
    // A line is never written while a read of it is outstanding, since a
    // fill read holds the line's MSHR until its last beat
    if (reads_open.exists(line) && reads_open[line] != 0) begin
      state.ordering_errors++;
      tb_error($sformatf(
               "memory port %0d: write of line %09h issued while a read of it is outstanding",
               PORT_INDEX,
               line
               ));
    end
    state.write_ids_open[awid] =
        state.write_ids_open.exists(awid) ? state.write_ids_open[awid] + 1 : 1;
    writes_open[line]    = writes_open.exists(line) ? writes_open[line] + 1 : 1;
    job.serial           = next_serial++;
    job.id               = awid;
    job.addr             = awaddr;
    job.len              = int'(awlen);
    job.size             = int'(awsize);
    job.burst            = int'(awburst);
    job.ready_cycle      = cycle + pick_latency() + state.write_latency_extra;
    if (state.commit_delay.exists(line)) begin
      job.ready_cycle += state.commit_delay[line];
      state.commit_delay.delete(line);
    end
    job.beats_in = 0;
    while (early_data.size() != 0 && job.beats_in <= job.len) begin
      job.data.push_back(early_data.pop_front());
      job.strobes.push_back(early_strobes.pop_front());
      job.beats_in++;
    end
    if (job.beats_in == job.len + 1) count_w_done(job);
    write_jobs.push_back(job);
    state.writes++;
    state.outstanding_writes++;
    state.writes_seen[line] = state.writes_seen.exists(line) ? state.writes_seen[line] + 1 : 1;
  endfunction

  // Commit one complete write; different IDs may commit out of AW order
  function automatic void commit_write();
    int eligible[$];
    int pick;
    write_job job;
    b_job_t b_job;
    for (int i = 0; i < write_jobs.size(); i++) begin
      bit older_same_id = 1'b0;
      for (int j = 0; j < i; j++) if (write_jobs[j].id == write_jobs[i].id) older_same_id = 1'b1;
      if (!older_same_id && write_jobs[i].beats_in > write_jobs[i].len &&
          write_jobs[i].ready_cycle <= cycle && !write_held(write_jobs[i])) begin
        eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) return;
    pick = state.reorder_writes ? eligible[$urandom_range(eligible.size()-1)] : eligible[0];
    job = write_jobs[pick];
    b_job.id = job.id;
    b_job.line = line_of(job.addr);
    b_job.resp = state.write_error.exists(b_job.line) ? state.write_error[b_job.line] : RESP_OKAY;
    if (b_job.resp == RESP_OKAY) begin
      for (int n = 0; n <= job.len; n++) begin
        addr_t address = transfer_addr(job.addr, job.len, job.size, job.burst, n);
        beat_strb_t lanes = transfer_lanes(address, job.size) & job.strobes[n];
        state.write_bytes(line_of(address), beat_to_line_data(address, job.data[n]),
                          beat_to_line_be(address, lanes));
      end
    end
    b_jobs.push_back(b_job);
    write_jobs.delete(pick);
  endfunction

  function automatic bit start_stray_write();
    if (state.b_inject.size() == 0 || state.stall || state.inject_hold) return 1'b0;
    b_stray = state.b_inject[0];
    if (b_stray.kind == INJECT_STRAY_WRITE && b_stray.choice != STRAY_GIVEN) begin
      b_stray.id = stray_id(b_stray, 1'b1);
      if (b_stray.id < 0) begin
        b_stray = null;
        return 1'b0;
      end
      b_stray.other_port = write_open_elsewhere(b_stray.id);
    end
    void'(state.b_inject.pop_front());
    b_stray.sent = 1'b1;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      b_stray_out <= 1'b0;
      b_inject_accepted <= -1;
      b_stray = null;
      write_jobs.delete();
      early_data.delete();
      early_strobes.delete();
      b_jobs.delete();
      writes_open.delete();
      state.write_ids_open.delete();
      state.b_inject.delete();
      state.repeat_inject.delete();
      state.outstanding_writes = 0;
    end else begin
      // Address
      if (awvalid && awready) accept_write();

      // Data
      if (wvalid && wready) attach_beat(wdata, wstrb, wlast);

      if (!state.stall) commit_write();

      // Response. A repeat of a B goes out next, with the ID that B freed.
      b_inject_accepted <= -1;
      if (bvalid && bready && b_stray_out) begin
        b_inject_accepted <= finish_inject(b_stray);
        b_stray = null;
      end else if (bvalid && bready) begin
        state.b_sent_seen[b_current.line] = state.b_sent_seen.exists(b_current.line) ?
            state.b_sent_seen[b_current.line] + 1 : 1;
        writes_open[b_current.line]--;
        state.write_ids_open[b_current.id]--;
        state.outstanding_writes--;
        if (state.repeat_inject.size() != 0 && !state.write_open(int'(b_current.id))) begin
          state.repeat_inject[0].id = int'(b_current.id);
          state.b_inject.push_front(state.repeat_inject.pop_front());
        end
      end
      if (!bvalid || bready) begin
        if (b_stray == null) void'(start_stray_write());
        if (b_stray != null) begin
          bid         <= ID_W'(b_stray.id);
          bresp       <= RESP_OKAY;
          bvalid      <= 1'b1;
          b_stray_out <= 1'b1;
        end else if (b_jobs.size() != 0 && response_slot(b_gaps, state.b_gap_percent)) begin
          b_current = b_jobs.pop_front();
          bid         <= b_current.id;
          bresp       <= b_current.resp;
          bvalid      <= 1'b1;
          b_stray_out <= 1'b0;
        end else begin
          bvalid      <= 1'b0;
          b_stray_out <= 1'b0;
        end
      end
      awready <= next_ready(aw_blocked, awvalid, awready) && b_stray == null &&
          state.b_inject.size() == 0;
      wready  <= next_ready(w_blocked, wvalid, wready) && !state.w_hold;
    end
  end

endmodule
