// ============================================================================
// mnd_tb_pkg.sv : testbench transactions, BFM state and traffic profiles
// ============================================================================

package mnd_tb_pkg;
  import mnd_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BE_W-1:0] line_be_t;
  typedef logic [DATA_W-1:0] beat_data_t;
  typedef logic [STRB_W-1:0] beat_strb_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef enum int {
    PROFILE_ISP,
    PROFILE_NPU,
    PROFILE_CPU,
    PROFILE_BULK
  } profile_e;

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned NUM_IDS = 1 << S_ID_W;

  // ==========================================================================
  // Error accounting
  // ==========================================================================

  // Every check reports through tb_error, so the end of the test can refuse
  // to print the pass line after any mismatch, whatever the simulator does.
  int unsigned error_count = 0;
  int unsigned error_print_limit = 40;

  function automatic void tb_error(string text);
    error_count++;
    if (error_count <= error_print_limit) begin
      $error("%s", text);
    end
    if (error_count == error_print_limit) begin
      $display("ERROR limit of %0d printed errors reached, later errors are only counted",
               error_print_limit);
    end
  endfunction

  // ==========================================================================
  // Memory image and AXI address arithmetic
  // ==========================================================================

  // Content of a line that nobody has written, identical in every memory model
  // and in the reference model
  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t data;
    logic [63:0] mix;
    for (int word = 0; word < LINE_BYTES / 8; word++) begin
      mix = 64'(line) * 64'h9E37_79B9_7F4A_7C15 + 64'(word + 1) * 64'hBF58_476D_1CE4_E5B9;
      mix = mix ^ (mix >> 29);
      mix = mix * 64'h94D0_49BB_1331_11EB;
      data[word*64+:64] = mix ^ (mix >> 32);
    end
    return data;
  endfunction

  function automatic int unsigned log2_ceil(int unsigned value);
    int unsigned bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // Address of transfer n of a burst (AXI4 rules for FIXED, INCR and WRAP)
  function automatic addr_t transfer_addr(addr_t start, int len, int size, int burst, int n);
    longint unsigned bytes = 1 << size;
    longint unsigned aligned = (start / bytes) * bytes;
    longint unsigned container;
    longint unsigned boundary;
    longint unsigned address;
    if (burst == BURST_FIXED || n == 0) begin
      return start;
    end
    if (burst == BURST_WRAP) begin
      container = bytes * (len + 1);
      boundary  = (start / container) * container;
      address   = aligned + n * bytes;
      if (address >= boundary + container) address -= container;
      return addr_t'(address);
    end
    return addr_t'(aligned + n * bytes);
  endfunction

  // Byte lanes of the data bus that a transfer at this address uses
  function automatic beat_strb_t transfer_lanes(addr_t address, int size);
    int unsigned bytes = 1 << size;
    int unsigned lower = address % BEAT_BYTES;
    int unsigned upper = ((address / bytes) * bytes) % BEAT_BYTES + bytes - 1;
    beat_strb_t  lanes = '0;
    for (int unsigned lane = lower; lane <= upper; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  function automatic line_addr_t line_of(addr_t address);
    return line_addr_t'(address >> LINE_OFFSET_W);
  endfunction

  // Line byte enables and data of one transfer placed in its line
  function automatic line_be_t beat_to_line_be(addr_t address, beat_strb_t strobes);
    line_be_t enables = '0;
    enables[address[LINE_OFFSET_W-1]*BEAT_BYTES+:BEAT_BYTES] = strobes;
    return enables;
  endfunction

  function automatic line_data_t beat_to_line_data(addr_t address, beat_data_t data);
    line_data_t line_data = '0;
    line_data[address[LINE_OFFSET_W-1]*DATA_W+:DATA_W] = data;
    return line_data;
  endfunction

  function automatic line_data_t be_to_bits(line_be_t enables);
    line_data_t bits;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      bits[byte_index*8+:8] = {8{enables[byte_index]}};
    end
    return bits;
  endfunction

  // ==========================================================================
  // AXI transaction seen from a requester
  // ==========================================================================

  class mnd_axi_txn;
    bit                               write;
    logic               [ S_ID_W-1:0] id;
    addr_t                            addr;
    logic               [  LEN_W-1:0] len;
    logic               [ SIZE_W-1:0] size;
    logic               [BURST_W-1:0] burst;
    logic               [  QOS_W-1:0] qos;
    logic               [ USER_W-1:0] user;
    logic                             lock;
    logic               [        3:0] cache;
    logic               [        2:0] prot;
    profile_e                         profile;
    beat_data_t                       wdata        [];
    beat_strb_t                       wstrb        [];

    // Results
    beat_data_t                       rdata        [];
    mnd_resp_e                        rresp        [];
    mnd_resp_e                        bresp;
    longint                           accept_cycle;
    longint                           first_cycle;
    longint                           done_cycle;
    int                               beats_seen;
    bit                               done;
    bit                               aborted;
    int unsigned                      serial;

    static int unsigned               next_serial      = 0;

    function new();
      write        = 1'b0;
      id           = '0;
      addr         = '0;
      len          = '0;
      size         = 3'd5;
      burst        = BURST_INCR;
      qos          = '0;
      user         = '0;
      lock         = 1'b0;
      cache        = 4'b0011;
      prot         = 3'b000;
      profile      = PROFILE_BULK;
      accept_cycle = -1;
      first_cycle  = -1;
      done_cycle   = -1;
      beats_seen   = 0;
      done         = 1'b0;
      aborted      = 1'b0;
      serial       = next_serial++;
    endfunction

    function int beats();
      return int'(len) + 1;
    endfunction

    function addr_t beat_addr(int n);
      return transfer_addr(addr, int'(len), int'(size), int'(burst), n);
    endfunction

    function beat_strb_t beat_lanes(int n);
      return transfer_lanes(beat_addr(n), int'(size));
    endfunction

    // Random write data; sparse strobes leave holes inside the active lanes
    function void fill_write_data(bit sparse);
      wdata = new[beats()];
      wstrb = new[beats()];
      for (int n = 0; n < beats(); n++) begin
        beat_strb_t lanes = beat_lanes(n);
        for (int word = 0; word < DATA_W / 32; word++) wdata[n][word*32+:32] = $urandom();
        if (sparse) begin
          beat_strb_t pick;
          for (int lane = 0; lane < STRB_W; lane++) pick[lane] = ($urandom_range(3) != 0);
          wstrb[n] = lanes & pick;
        end else begin
          wstrb[n] = lanes;
        end
      end
    endfunction

    function void alloc_results();
      rdata = new[beats()];
      rresp = new[beats()];
    endfunction

    function string describe();
      return $sformatf(
          "%s id=%0h addr=%010h len=%0d size=%0d burst=%0d user=%02h qos=%0d",
          write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst,
          user,
          qos
      );
    endfunction
  endclass

  // ==========================================================================
  // Requester BFM state, shared by the BFM module and the tests
  // ==========================================================================

  class mnd_axi_master_state;
    int          port;
    mnd_axi_txn  ar_queue      [      $];
    mnd_axi_txn  aw_queue      [      $];
    mnd_axi_txn  done_queue    [      $];
    int unsigned reads_in_use  [NUM_IDS];
    int unsigned writes_in_use [NUM_IDS];
    int unsigned pending;

    // Backpressure and pacing, in percent and cycles
    int unsigned rready_percent           = 100;
    int unsigned bready_percent           = 100;
    int unsigned w_gap_percent            = 0;
    int unsigned ar_gap_max               = 0;
    int unsigned aw_gap_max               = 0;
    bit          w_hold                   = 1'b0;
    bit          keep_done                = 1'b0;

    // Counters
    int unsigned reads_sent               = 0;
    int unsigned writes_sent              = 0;
    int unsigned reads_done               = 0;
    int unsigned writes_done              = 0;
    int unsigned aborted                  = 0;

    function new(int port_index);
      port = port_index;
      foreach (reads_in_use[i]) reads_in_use[i] = 0;
      foreach (writes_in_use[i]) writes_in_use[i] = 0;
      pending = 0;
    endfunction

    function void send(mnd_axi_txn txn);
      if (txn.write) begin
        if (txn.wdata.size() != txn.beats()) txn.fill_write_data(1'b0);
        aw_queue.push_back(txn);
        writes_in_use[txn.id]++;
        writes_sent++;
      end else begin
        txn.alloc_results();
        ar_queue.push_back(txn);
        reads_in_use[txn.id]++;
        reads_sent++;
      end
      pending++;
    endfunction

    function void complete(mnd_axi_txn txn, longint cycle);
      txn.done       = 1'b1;
      txn.done_cycle = cycle;
      if (txn.write) begin
        writes_in_use[txn.id]--;
        writes_done++;
      end else begin
        reads_in_use[txn.id]--;
        reads_done++;
      end
      pending--;
      if (keep_done) done_queue.push_back(txn);
    endfunction

    function void abort(mnd_axi_txn txn);
      txn.aborted = 1'b1;
      if (txn.write) writes_in_use[txn.id]--;
      else reads_in_use[txn.id]--;
      pending--;
      aborted++;
    endfunction

    function bit busy();
      return pending != 0;
    endfunction

    // A read ID with nothing queued or outstanding, or -1
    function int free_read_id(int lowest, int highest);
      int start = $urandom_range(highest, lowest);
      for (int step = 0; step <= highest - lowest; step++) begin
        int id = lowest + (start - lowest + step) % (highest - lowest + 1);
        if (reads_in_use[id] == 0) return id;
      end
      return -1;
    endfunction
  endclass

  // ==========================================================================
  // Memory responses injected against the response check
  // ==========================================================================

  // Kinds of response the memory makes up or spoils on purpose
  typedef enum int {
    INJECT_STRAY_READ,
    INJECT_STRAY_WRITE,
    INJECT_REPEAT_WRITE,
    INJECT_EXTRA_BEAT,
    INJECT_EARLY_LAST,
    INJECT_MISSING_LAST,
    INJECT_WRONG_ID
  } inject_e;

  // How a stray response picks its ID: one with nothing outstanding on any
  // memory port, one outstanding on another memory port only, a read ID
  // with MSHR bit 5 set over the low bits of a read outstanding on this port,
  // one whose slice bits name a slice that the build does not have, or one
  // outstanding on this port on the other channel only (a read ID for a B),
  // the ID of an AR or AW that waits for its handshake, or one the test gives
  typedef enum int {
    STRAY_IDLE,
    STRAY_OTHER_PORT,
    STRAY_ALIAS,
    STRAY_ABSENT_SLICE,
    STRAY_OTHER_CHANNEL,
    STRAY_PENDING,
    STRAY_GIVEN
  } stray_e;

  class mnd_mem_inject;
    inject_e     kind;
    stray_e      choice;
    int          slice_wanted;
    line_addr_t  line;
    int          id;
    int          owner_id;
    bit          aliased;
    bit          other_port;
    bit          pending;
    int unsigned tries;
    int          beats;
    bit          sent;
    bit          done;
    longint      done_cycle;

    function new(inject_e kind_value, stray_e choice_value = STRAY_IDLE, int slice_value = -1);
      kind         = kind_value;
      choice       = choice_value;
      slice_wanted = slice_value;
      line         = '0;
      id           = -1;
      owner_id     = -1;
      aliased      = 1'b0;
      other_port   = 1'b0;
      pending      = 1'b0;
      tries        = 0;
      beats        = kind_value == INJECT_EXTRA_BEAT ? 1 : 2;
      sent         = 1'b0;
      done         = 1'b0;
      done_cycle   = -1;
    endfunction

    // Slice named by the ID's slice bits
    function int slice();
      return id < 0 ? -1 : (id >> MEM_ID_W);
    endfunction

    function string describe();
      return $sformatf("%s id %03h (slice %0d)%s%s%s", kind.name(), id, slice(),
                       aliased ? " aliasing a read in flight" : "",
                       other_port ? " outstanding on another memory port" : "",
                       pending ? " of an address waiting for its handshake" : "");
    endfunction
  endclass

  // ==========================================================================
  // Memory model state: one image and one set of knobs per memory port
  // ==========================================================================

  class mnd_mem_state;
    int          port;
    line_data_t  lines             [line_addr_t];

    // Latency from the AR or AW handshake, in cycles
    int unsigned latency_min                      = 20;
    int unsigned latency_max                      = 60;
    // Cycles added to the latency of every write, so B comes later than R
    int unsigned write_latency_extra              = 0;

    // Percent of cycles with a ready or a response withheld; no run of
    // withheld cycles is longer than backpressure_max
    int unsigned ready_percent                    = 100;
    int unsigned r_gap_percent                    = 0;
    int unsigned b_gap_percent                    = 0;
    int unsigned backpressure_max                 = 4;
    bit          stall                            = 1'b0;
    bit          interleave                       = 1'b1;
    bit          reorder_writes                   = 1'b1;

    // Writes held whole (no commit, no B) on the port or per line, and
    // WREADY held low, until a test clears them
    bit          b_hold                           = 1'b0;
    bit          b_hold_lines      [line_addr_t];
    bit          w_hold                           = 1'b0;

    // Error injection and per-line delays
    mnd_resp_e   read_error        [line_addr_t];
    mnd_resp_e   write_error       [line_addr_t];
    int unsigned commit_delay      [line_addr_t];
    // Cycles the rest of the next read of a line waits after its first beat
    int unsigned beat_hold         [line_addr_t];
    // Response of each beat of the next read of a line, ahead of read_error
    mnd_resp_e   next_read_resp    [line_addr_t] [$];

    // Observations
    int unsigned reads                            = 0;
    int unsigned writes                           = 0;
    int unsigned writes_seen       [line_addr_t];
    int unsigned w_done_seen       [line_addr_t];
    int unsigned b_sent_seen       [line_addr_t];
    int unsigned reads_seen        [line_addr_t];
    int          read_latency      [line_addr_t];
    int unsigned max_read_latency                 = 0;
    int unsigned outstanding_reads                = 0;
    int unsigned outstanding_writes               = 0;
    int unsigned ordering_errors                  = 0;

    // IDs outstanding on this port, kept by the model
    int unsigned read_ids_open     [int];
    int unsigned write_ids_open    [int];

    // Injected responses waiting, spoiled reads by line, and every injection
    // in the order of its last handshake
    mnd_mem_inject r_inject        [$];
    mnd_mem_inject b_inject        [$];
    mnd_mem_inject last_inject     [line_addr_t];
    mnd_mem_inject wrong_id_inject [line_addr_t];
    mnd_mem_inject repeat_inject   [$];
    mnd_mem_inject extra_inject    [$];
    mnd_mem_inject injected        [$];
    int unsigned   id_slices                      = 1;
    int unsigned   id_mshrs                       = 1;
    // Injections wait while set, so several can start at one edge
    bit            inject_hold                    = 1'b0;

    function new(int port_index);
      port = port_index;
    endfunction

    function bit read_open(int id);
      return read_ids_open.exists(id) && read_ids_open[id] != 0;
    endfunction

    function bit write_open(int id);
      return write_ids_open.exists(id) && write_ids_open[id] != 0;
    endfunction

    // A stray R beat pair or B; the ID is picked when the response goes out
    function mnd_mem_inject inject_stray(bit write, stray_e choice = STRAY_IDLE,
                                         int slice = -1, int id = -1);
      mnd_mem_inject record = new(write ? INJECT_STRAY_WRITE : INJECT_STRAY_READ, choice, slice);
      if (choice == STRAY_GIVEN) record.id = id;
      if (write) b_inject.push_back(record);
      else r_inject.push_back(record);
      return record;
    endfunction

    // A second B for the ID of the next B that the block accepts
    function mnd_mem_inject inject_repeat_b();
      mnd_mem_inject record = new(INJECT_REPEAT_WRITE);
      repeat_inject.push_back(record);
      return record;
    endfunction

    // A third R beat for the ID of the next read that completes
    function mnd_mem_inject inject_extra_beat();
      mnd_mem_inject record = new(INJECT_EXTRA_BEAT);
      extra_inject.push_back(record);
      return record;
    endfunction

    // The next read of the line gets RLAST on its first beat and not on its
    // second (early), or on neither beat (missing)
    function mnd_mem_inject inject_last(line_addr_t line, bit early);
      mnd_mem_inject record = new(early ? INJECT_EARLY_LAST : INJECT_MISSING_LAST);
      record.line = line;
      last_inject[line] = record;
      return record;
    endfunction

    // The next read of the line is answered under an ID with nothing
    // outstanding, of the given slice if one is given, so the read itself
    // never gets its data
    function mnd_mem_inject inject_wrong_id(line_addr_t line, int slice = -1);
      mnd_mem_inject record = new(INJECT_WRONG_ID, STRAY_IDLE, slice);
      record.line = line;
      wrong_id_inject[line] = record;
      return record;
    endfunction

    function bit inject_idle();
      return r_inject.size() == 0 && b_inject.size() == 0 && repeat_inject.size() == 0 &&
          extra_inject.size() == 0 && last_inject.num() == 0 && wrong_id_inject.num() == 0;
    endfunction

    function line_data_t peek(line_addr_t line);
      if (lines.exists(line)) return lines[line];
      return initial_line(line);
    endfunction

    function void poke(line_addr_t line, line_data_t data);
      lines[line] = data;
    endfunction

    function void write_bytes(line_addr_t line, line_data_t data, line_be_t enables);
      line_data_t mask = be_to_bits(enables);
      lines[line] = (peek(line) & ~mask) | (data & mask);
    endfunction

    function bit idle();
      return outstanding_reads == 0 && outstanding_writes == 0;
    endfunction

    function void clear_errors();
      read_error.delete();
      write_error.delete();
    endfunction
  endclass

  // Handles shared by the BFM modules and the tests; each module fetches its
  // own by index, so tests never name a generate block that a build lacks.
  mnd_axi_master_state masters[MAX_PORTS];
  mnd_mem_state memories[MAX_MEM_PORTS];

  function automatic mnd_axi_master_state get_master(int port);
    if (masters[port] == null) masters[port] = new(port);
    return masters[port];
  endfunction

  function automatic mnd_mem_state get_memory(int port);
    if (memories[port] == null) memories[port] = new(port);
    return memories[port];
  endfunction

  // ==========================================================================
  // Address footprint and traffic profiles
  // ==========================================================================

  // A footprint is a window of consecutive lines inside one 4 KiB page, repeated
  // at a number of tags one set-index period apart, so every tag maps to the
  // same sets and the sets overflow when there are more tags than ways.
  class mnd_traffic;
    addr_t             base                      = 40'h00_4000_0000;
    int unsigned       window_lines              = 32;
    int unsigned       tags                      = 192;
    int unsigned       num_sets                  = 512;
    int unsigned       sparse_percent            = 30;
    int unsigned       stash_percent             = 0;
    int unsigned       bulk_no_alloc_percent     = 20;
    int unsigned       recent_percent            = 20;
    int unsigned       recent_tags          [$];
    int unsigned       recent_offsets       [$];
    logic        [2:0] isp_part                  = 3'd2;
    logic        [2:0] npu_part                  = 3'd2;
    logic        [2:0] cpu_part                  = 3'd1;
    logic        [2:0] bulk_part                 = 3'd0;
    logic        [2:0] no_alloc_part             = 3'd3;

    function addr_t tag_base(int unsigned tag);
      return base + addr_t'(tag) * addr_t'(num_sets * LINE_BYTES);
    endfunction

    function addr_t random_line_addr();
      return random_start(LINE_BYTES, LINE_BYTES);
    endfunction

    // Random start for a burst of span bytes, kept inside the window.  Some
    // starts reuse a recent place, so requests meet on lines in flight.
    function addr_t random_start(int unsigned span, int unsigned align);
      int unsigned room = window_lines * LINE_BYTES - span;
      int unsigned tag;
      int unsigned offset;
      if (recent_tags.size() != 0 && $urandom_range(99) < recent_percent) begin
        int unsigned pick = $urandom_range(recent_tags.size() - 1);
        tag    = recent_tags[pick];
        offset = recent_offsets[pick] + $urandom_range(LINE_BYTES - 1);
        if (offset > room) offset = room;
      end else begin
        tag    = $urandom_range(tags - 1);
        offset = $urandom_range(room);
      end
      offset = (offset / align) * align;
      recent_tags.push_back(tag);
      recent_offsets.push_back(offset & ~(LINE_BYTES - 1));
      if (recent_tags.size() > 12) begin
        void'(recent_tags.pop_front());
        void'(recent_offsets.pop_front());
      end
      return tag_base(tag) + addr_t'(offset);
    endfunction

    function int unsigned max_lines();
      return window_lines;
    endfunction

    function mnd_axi_txn make(profile_e profile);
      mnd_axi_txn txn = new();
      txn.profile = profile;
      case (profile)
        PROFILE_ISP: begin
          int unsigned lines = $urandom_range(max_lines() < 8 ? max_lines() : 8, 1);
          txn.write = 1'b1;
          txn.id    = S_ID_W'($urandom_range(3));
          txn.size  = 3'd5;
          txn.burst = BURST_INCR;
          txn.len   = LEN_W'(lines * 2 - 1);
          txn.addr  = random_start(lines * LINE_BYTES, LINE_BYTES);
          txn.user  = {2'($urandom_range(3)), 1'b0, isp_part};
          if ($urandom_range(99) < stash_percent) txn.user[3] = 1'b1;
          txn.fill_write_data($urandom_range(99) < 5);
        end
        PROFILE_NPU: begin
          int unsigned lines = $urandom_range(max_lines() < 8 ? max_lines() : 8, 1);
          txn.write = 1'b0;
          txn.id    = S_ID_W'($urandom_range(7));
          txn.size  = 3'd5;
          txn.burst = BURST_INCR;
          txn.len   = LEN_W'(lines * 2 - 1);
          txn.addr  = random_start(lines * LINE_BYTES, LINE_BYTES);
          txn.user  = {3'b000, npu_part};
        end
        PROFILE_CPU: begin
          txn.user = {3'b000, cpu_part};
          txn.id   = S_ID_W'(8 + $urandom_range(7));
          case ($urandom_range(
              9
          ))
            0, 1, 2, 3, 4: begin
              txn.write = 1'b0;
              txn.size  = 3'd5;
              txn.len   = 8'd1;
              txn.addr  = random_line_addr();
            end
            5, 6: begin
              txn.write = 1'b1;
              txn.size  = 3'd5;
              txn.len   = 8'd1;
              txn.addr  = random_line_addr();
              txn.fill_write_data(1'b0);
            end
            default: begin
              txn.write = 1'b1;
              txn.size  = SIZE_W'($urandom_range(3));
              txn.len   = 8'd0;
              txn.addr  = random_start(1 << txn.size, 1 << txn.size);
              txn.fill_write_data(1'b0);
            end
          endcase
        end
        default: begin
          make_bulk(txn);
        end
      endcase
      return txn;
    endfunction

    // Every burst type, size, length and alignment, kept inside the window
    function void make_bulk(mnd_axi_txn txn);
      int unsigned bytes;
      int unsigned beats;
      int unsigned room = window_lines * LINE_BYTES;
      txn.write = $urandom_range(1);
      txn.id = S_ID_W'(16 + $urandom_range(15));
      txn.size = SIZE_W'($urandom_range(5));
      bytes = 1 << txn.size;
      txn.user = {3'b000, ($urandom_range(99) < bulk_no_alloc_percent) ? no_alloc_part : bulk_part};
      case ($urandom_range(
          5
      ))
        0: begin
          txn.burst = BURST_FIXED;
          beats     = $urandom_range(8, 1);
          txn.addr  = random_start(LINE_BYTES, 1);
          txn.addr  = txn.addr + addr_t'($urandom_range(LINE_BYTES - bytes));
        end
        1: begin
          int unsigned choice = $urandom_range(3);
          txn.burst = BURST_WRAP;
          beats     = 2 << choice;
          while (beats * bytes > room) beats = beats / 2;
          if (beats < 2) begin
            beats     = 1;
            txn.burst = BURST_INCR;
          end
          txn.addr = random_start(beats * bytes, bytes);
        end
        default: begin
          int unsigned max_beats = room / bytes;
          txn.burst = BURST_INCR;
          if (max_beats > 32) max_beats = 32;
          beats    = $urandom_range(max_beats, 1);
          txn.addr = random_start(beats * bytes, 1);
        end
      endcase
      txn.len = LEN_W'(beats - 1);
      if (txn.write) txn.fill_write_data($urandom_range(99) < sparse_percent);
    endfunction
  endclass

  // ==========================================================================
  // Statistics
  // ==========================================================================

  // Value at the given per-mille rank of a sample set, nearest-rank method
  function automatic int percentile(int samples[$], int per_mille);
    int sorted[$];
    int rank;
    if (samples.size() == 0) return -1;
    sorted = samples;
    sorted.sort();
    rank = (sorted.size() * per_mille + 999) / 1000;
    if (rank < 1) rank = 1;
    return sorted[rank-1];
  endfunction

  function automatic int max_of(int samples[$]);
    int result = -1;
    foreach (samples[i]) if (samples[i] > result) result = samples[i];
    return result;
  endfunction
endpackage
