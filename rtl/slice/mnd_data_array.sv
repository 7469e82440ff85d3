// ============================================================================
// mnd_data_array.sv : four data banks, hit and miss-path access
// ============================================================================

module mnd_data_array
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS          = DEF_SETS,
    parameter int unsigned NUM_WAYS          = DEF_WAYS,
    parameter int unsigned HIT_QUEUE_DEPTH   = 8,
    parameter int unsigned MISS_WAIT_LIMIT   = 8,
    parameter int unsigned SCRUB_QUEUE_DEPTH = 4,
    parameter int unsigned STORE_ROWS        = 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
           mnd_darray_if.array       darray,
           mnd_rdata_if.src          rdata,
           mnd_inject_if.src         scrub,
           mnd_inject_if.src         fixup,
    // One record per bank pair, for hit reads and read-modify-writes
    output mnd_err_evt_t       [1:0] err_evt
);

  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned WAY_BITS = $clog2(NUM_WAYS);
  localparam int unsigned ROWS = NUM_SETS * NUM_WAYS / 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned PAIRS = 2;
  localparam int unsigned CHECK_W = ECC_WORD_W - WORD_W;
  localparam int unsigned INFLIGHT_ENTRIES = 8;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_ENTRIES);
  localparam int unsigned WAIT_W = $clog2(MISS_WAIT_LIMIT + 1);
  localparam int unsigned WORD_BYTES = WORD_W / 8;

  if (NUM_WAYS < 2 || NUM_SETS < MIN_SETS || NUM_SETS > MAX_SETS) begin : g_bad_geometry
    $error("data array geometry out of range");
  end

  typedef enum logic [2:0] {
    BANK_IDLE        = 3'd0,
    BANK_HIT_READ    = 3'd1,
    BANK_HIT_WRITE   = 3'd2,
    BANK_MERGE_WRITE = 3'd3,
    BANK_FILL        = 3'd4,
    BANK_VICTIM      = 3'd5,
    BANK_REPLACE     = 3'd6
  } bank_op_e;

  // Operation on one bank pair; bank 0 of the pair holds beat 0
  typedef struct packed {
    bank_op_e                                          kind;
    logic [ROW_W-1:0]                                  row;
    logic [BEATS-1:0]                                  read_bank;
    logic [BEATS-1:0]                                  write_bank;
    logic [BEATS-1:0]                                  merge_bank;
    logic [BEATS-1:0][WORDS_PER_BEAT-1:0][WORD_W-1:0]  data;
    logic [BEATS-1:0][WORDS_PER_BEAT-1:0][CHECK_W-1:0] check;
    logic [BEATS-1:0][WORDS_PER_BEAT-1:0]              keep;
    logic [BEATS-1:0][STRB_W-1:0]                      be;
    logic [BEATS-1:0]                                  beats;
    logic                                              first_beat;
    logic [PORT_W-1:0]                                 port;
    logic [ROB_W-1:0]                                  tag;
    logic [INFLIGHT_W-1:0]                             inflight;
    logic [MSHR_W-1:0]                                 mshr;
    logic [LINE_ADDR_W-1:0]                            line;
    logic [PART_W-1:0]                                 part;
    logic [SET_W-1:0]                                  set;
    logic [WAY_W-1:0]                                  way;
    logic                                              dirty;
    logic                                              scrub;
    logic                                              poisoned;
  } bank_op_t;

  // Bank row {set >> 1, way}; set and way bits above the geometry are zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ROW_W-1:0] bank_row(input logic [SET_W-1:0] set,
                                                input logic [WAY_W-1:0] way);
    return ROW_W'((ROW_W'(set[SET_BITS-1:0]) >> 1) << WAY_BITS) | ROW_W'(way[WAY_BITS-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Hit queue
  // ==========================================================================
  // Hits arrive from S5 at most one per cycle and are never refused. Each
  // holds an in-flight entry until its array operation is done, so the queue
  // never holds more than the in-flight table. The store data, the last
  // field of an entry, waits beside the control fields in a FIFO with a RAM
  // body, because eight lines of it are too many bits for flops. Both FIFOs
  // take every push and pop together.
  localparam int unsigned HIT_DATA_W = $bits(mnd_wdata_t);
  localparam int unsigned HIT_CONTROL_W = $bits(mnd_darray_hit_t) - HIT_DATA_W;

  mnd_darray_hit_t                     hit_head;
  logic                                hit_head_valid;
  logic                                hit_queue_push;
  logic                                hit_queue_pop;
  logic                                hit_queue_empty;
  logic            [HIT_CONTROL_W-1:0] hit_head_control;
  logic            [   HIT_DATA_W-1:0] hit_head_data;
  mnd_darray_hit_t                     hit_candidate;
  logic                                hit_candidate_valid;
  logic                                hit_go;

  /* verilator lint_off PINCONNECTEMPTY */
  // The in-flight table bounds the queue, so the push side needs no ready.
  mnd_fifo #(
      .WIDTH(HIT_CONTROL_W),
      .DEPTH(HIT_QUEUE_DEPTH)
  ) u_hit_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hit_queue_push),
      .push_ready(),
      .push_data (darray.hit[HIT_DATA_W+:HIT_CONTROL_W]),
      .pop_valid (hit_head_valid),
      .pop_ready (hit_queue_pop),
      .pop_data  (hit_head_control),
      .count     (),
      .empty     (hit_queue_empty),
      .full      ()
  );

  mnd_ram_fifo #(
      .WIDTH(HIT_DATA_W),
      .DEPTH(HIT_QUEUE_DEPTH)
  ) u_hit_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hit_queue_push),
      .push_ready(),
      .push_data (darray.hit[HIT_DATA_W-1:0]),
      .pop_valid (),
      .pop_ready (hit_queue_pop),
      .pop_data  (hit_head_data),
      .count     (),
      .empty     (),
      .full      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Queue head
  assign hit_head            = {hit_head_control, hit_head_data};

  // Empty-queue bypass
  assign hit_candidate_valid = hit_head_valid | darray.hit_valid;
  assign hit_candidate       = hit_head_valid ? hit_head : darray.hit;
  assign hit_queue_pop       = hit_head_valid & hit_go;
  assign hit_queue_push      = darray.hit_valid & ~(hit_queue_empty & hit_go);

  // ==========================================================================
  // Pair arbitration
  // ==========================================================================
  // A merge write owns its pair in the cycle after its read returns. Hits go
  // before miss-path operations unless the miss operation has waited past
  // MISS_WAIT_LIMIT cycles. A two-beat hit read holds the beat output for two
  // cycles, so the next hit read waits one cycle. A victim read and a fill
  // write on different pairs issue together. On one pair the victim read goes
  // first, unless the fill has waited past the limit.
  bank_op_t              iss_q        [PAIRS];
  bank_op_e              iss_kind_q   [PAIRS];
  bank_op_e              ret_kind_q   [PAIRS];
  bank_op_t              ret_q        [PAIRS];
  bank_op_t              iss_next     [PAIRS];
  bank_op_t              merge_op     [PAIRS];
  logic     [ PAIRS-1:0] merge_due;
  logic                  read_block_q;
  logic     [WAIT_W-1:0] fill_wait_q;
  logic     [WAIT_W-1:0] vread_wait_q;
  logic                  fill_urgent;
  logic                  vread_urgent;
  logic                  hit_pair;
  logic                  fill_pair;
  logic                  vread_pair;
  logic                  fill_free;
  logic                  vread_free;
  logic                  fill_go;
  logic                  vread_go;

  for (genvar p = 0; p < PAIRS; p++) begin : g_merge_due
    assign merge_due[p] = ((ret_kind_q[p] == BANK_HIT_WRITE) | (ret_kind_q[p] == BANK_REPLACE)) &
        |ret_q[p].merge_bank;
  end

  // A replace and a miss-path victim read leave through the one victim
  // register, so they never issue in the same cycle, even on different pairs.
  logic victim_clash;
  logic fill_blocked;
  logic vread_blocked;

  assign hit_pair = hit_candidate.set[0];
  assign fill_pair = darray.miss.set[0];
  assign vread_pair = darray.vread.set[0];
  assign fill_urgent = (fill_wait_q >= WAIT_W'(MISS_WAIT_LIMIT));
  assign vread_urgent = (vread_wait_q >= WAIT_W'(MISS_WAIT_LIMIT));
  assign victim_clash = hit_candidate.replace;
  assign fill_blocked = darray.miss_valid & fill_urgent & (fill_pair == hit_pair) &
      ~merge_due[fill_pair];
  assign vread_blocked = darray.vread_valid & vread_urgent &
      ((vread_pair == hit_pair) | victim_clash) & ~merge_due[vread_pair];

  // A store that checks a clean line keeps its bytes in a store row until
  // it is known not to refetch, so it waits while every row is taken
  logic hit_checked;
  logic store_row_free;

  assign hit_go = hit_candidate_valid & ~merge_due[hit_pair] &
      (hit_candidate.write | ~read_block_q) & ~fill_blocked & ~vread_blocked &
      (~hit_checked | store_row_free);

  assign fill_free = darray.miss_valid & ~merge_due[fill_pair] &
      ~(hit_go & (hit_pair == fill_pair));
  assign vread_free = darray.vread_valid & ~merge_due[vread_pair] &
      ~(hit_go & ((hit_pair == vread_pair) | victim_clash));

  assign vread_go = vread_free &
      ~(fill_free & (fill_pair == vread_pair) & fill_urgent & ~vread_urgent);
  assign fill_go = fill_free & ~(vread_go & (fill_pair == vread_pair));

  assign darray.miss_ready = fill_go;
  assign darray.vread_ready = vread_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_wait_q  <= '0;
      vread_wait_q <= '0;
      read_block_q <= 1'b0;
    end else begin
      if (darray.miss_valid && !fill_go) begin
        if (!fill_urgent) begin
          fill_wait_q <= fill_wait_q + 1'b1;
        end
      end else begin
        fill_wait_q <= '0;
      end
      if (darray.vread_valid && !vread_go) begin
        if (!vread_urgent) begin
          vread_wait_q <= vread_wait_q + 1'b1;
        end
      end else begin
        vread_wait_q <= '0;
      end
      read_block_q <= hit_go & ~hit_candidate.write & (&hit_candidate.beats);
    end
  end

  // ==========================================================================
  // Operation build
  // ==========================================================================
  bank_op_t hit_op;
  bank_op_t fill_op;
  bank_op_t vread_op;

  always_comb begin
    hit_op            = '0;
    hit_op.row        = bank_row(hit_candidate.set, hit_candidate.way);
    hit_op.beats      = hit_candidate.beats;
    hit_op.first_beat = hit_candidate.first_beat;
    hit_op.port       = hit_candidate.port;
    hit_op.tag        = hit_candidate.tag;
    hit_op.inflight   = hit_candidate.inflight;
    hit_op.line       = hit_candidate.line;
    hit_op.part       = hit_candidate.part;
    hit_op.set        = hit_candidate.set;
    hit_op.way        = hit_candidate.way;
    hit_op.dirty      = hit_candidate.dirty;
    hit_op.scrub      = hit_candidate.scrub;
    hit_op.poisoned   = hit_candidate.poisoned;
    hit_op.mshr       = hit_candidate.mshr;
    if (hit_candidate.replace) begin
      // Dirty victim out to the write-back unit, then the new line over it
      hit_op.kind       = BANK_REPLACE;
      hit_op.be         = hit_candidate.wdata.be;
      hit_op.data       = hit_candidate.wdata.data;
      hit_op.read_bank  = '1;
      hit_op.merge_bank = '1;
    end else if (hit_candidate.scrub) begin
      // Read, correct and write back both beats with no bytes of its own
      hit_op.kind       = BANK_HIT_WRITE;
      hit_op.read_bank  = '1;
      hit_op.merge_bank = '1;
    end else if (hit_candidate.write) begin
      // A store to a clean line also reads the beats it leaves alone, so an
      // uncorrectable word there is refetched before the store makes the
      // line dirty
      hit_op.kind = BANK_HIT_WRITE;
      hit_op.be   = hit_candidate.wdata.be;
      hit_op.data = hit_candidate.wdata.data;
      for (int b = 0; b < BEATS; b++) begin
        hit_op.write_bank[b] = &hit_op.be[b];
        hit_op.read_bank[b]  = ~&hit_op.be[b] & (|hit_op.be[b] | ~hit_candidate.dirty);
        hit_op.merge_bank[b] = |hit_op.be[b] & ~&hit_op.be[b];
      end
    end else begin
      hit_op.kind      = BANK_HIT_READ;
      hit_op.read_bank = '1;
    end
  end

  always_comb begin
    fill_op            = '0;
    fill_op.kind       = BANK_FILL;
    fill_op.row        = bank_row(darray.miss.set, darray.miss.way);
    fill_op.mshr       = darray.miss.mshr;
    fill_op.set        = darray.miss.set;
    fill_op.way        = darray.miss.way;
    fill_op.write_bank = '1;
    fill_op.data       = darray.miss.data;
  end

  always_comb begin
    vread_op           = '0;
    vread_op.kind      = BANK_VICTIM;
    vread_op.row       = bank_row(darray.vread.set, darray.vread.way);
    vread_op.mshr      = darray.vread.mshr;
    vread_op.set       = darray.vread.set;
    vread_op.way       = darray.vread.way;
    vread_op.read_bank = '1;
  end

  assign hit_checked = hit_candidate.write & ~hit_candidate.scrub & ~hit_candidate.replace &
      ~hit_candidate.dirty & |hit_op.read_bank;

  for (genvar p = 0; p < PAIRS; p++) begin : g_issue
    always_comb begin
      if (merge_due[p]) begin
        iss_next[p] = merge_op[p];
      end else if (hit_go && hit_pair == 1'(p)) begin
        iss_next[p] = hit_op;
      end else if (vread_go && vread_pair == 1'(p)) begin
        iss_next[p] = vread_op;
      end else if (fill_go && fill_pair == 1'(p)) begin
        iss_next[p] = fill_op;
      end else begin
        iss_next[p] = '0;
      end
    end

    // Only the kinds are reset; the payload follows them
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        iss_kind_q[p] <= BANK_IDLE;
        ret_kind_q[p] <= BANK_IDLE;
      end else begin
        iss_kind_q[p] <= iss_next[p].kind;
        ret_kind_q[p] <= iss_kind_q[p];
      end
    end

    always_ff @(posedge clk) begin
      iss_q[p] <= iss_next[p];
      ret_q[p] <= iss_q[p];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  logic [PAIRS-1:0][BEATS-1:0][WORDS_PER_BEAT-1:0][ WORD_W-1:0] read_raw;
  logic [PAIRS-1:0][BEATS-1:0][WORDS_PER_BEAT-1:0][CHECK_W-1:0] read_check;
  logic [PAIRS-1:0][BEATS-1:0][WORDS_PER_BEAT-1:0][ WORD_W-1:0] read_corrected;
  logic [PAIRS-1:0][BEATS-1:0][WORDS_PER_BEAT-1:0]              read_single;
  logic [PAIRS-1:0][BEATS-1:0][WORDS_PER_BEAT-1:0]              read_double;

  logic [PAIRS-1:0][BEATS-1:0]                                  bank_enable;
  logic [PAIRS-1:0][BEATS-1:0]                                  bank_write;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    for (genvar b = 0; b < BEATS; b++) begin : g_bank
      assign bank_enable[p][b] = (iss_kind_q[p] != BANK_IDLE) &
          (iss_q[p].read_bank[b] | iss_q[p].write_bank[b]);
      assign bank_write[p][b] = (iss_kind_q[p] != BANK_IDLE) & iss_q[p].write_bank[b];

      mnd_data_bank #(
          .ROWS(ROWS)
      ) u_bank (
          .clk           (clk),
          .en            (bank_enable[p][b]),
          .we            (bank_write[p][b]),
          .row           (iss_q[p].row),
          .write_data    (iss_q[p].data[b]),
          .write_check   (iss_q[p].check[b]),
          .write_keep    (iss_q[p].keep[b]),
          .read_raw      (read_raw[p][b]),
          .read_check    (read_check[p][b]),
          .read_corrected(read_corrected[p][b]),
          .read_single   (read_single[p][b]),
          .read_double   (read_double[p][b])
      );
    end
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  logic [PAIRS-1:0][BEATS-1:0] beat_corrected;
  logic [PAIRS-1:0][BEATS-1:0] beat_uncorrectable;

  // A clean line with an uncorrectable word is not answered or merged here.
  // A read whose requested beats hold the word, or a store whose read beats
  // do, becomes a refetch from memory, and its in-flight entry stays taken
  // until the refetch fix-up passes S5.
  logic [PAIRS-1:0]            read_refetch;
  logic [PAIRS-1:0]            store_refetch;
  logic [PAIRS-1:0]            refetch;

  for (genvar p = 0; p < PAIRS; p++) begin : g_return
    // The return kind qualifies the read banks, because the payload has no
    // reset and a short reset does not flush it
    logic returning;

    assign returning = (ret_kind_q[p] != BANK_IDLE);

    for (genvar b = 0; b < BEATS; b++) begin : g_beat
      assign beat_corrected[p][b]     = returning & ret_q[p].read_bank[b] & |read_single[p][b];
      assign beat_uncorrectable[p][b] = returning & ret_q[p].read_bank[b] & |read_double[p][b];
    end

    assign read_refetch[p] = (ret_kind_q[p] == BANK_HIT_READ) & ~ret_q[p].dirty &
        ~ret_q[p].poisoned & |(beat_uncorrectable[p] & ret_q[p].beats);
    assign store_refetch[p] = (ret_kind_q[p] == BANK_HIT_WRITE) & ~ret_q[p].scrub &
        ~ret_q[p].dirty & |beat_uncorrectable[p];
    assign refetch[p] = read_refetch[p] | store_refetch[p];

    // Merge write: bytes of the store over the corrected beat. A word with an
    // uncorrectable error that the store does not fully cover is written back
    // as it was read, so the error stays visible. A store refetch writes
    // nothing, because the refetch's fill replaces the whole line.
    always_comb begin
      merge_op[p]            = ret_q[p];
      merge_op[p].kind       = store_refetch[p] ? BANK_IDLE : BANK_MERGE_WRITE;
      merge_op[p].read_bank  = '0;
      merge_op[p].write_bank = ret_q[p].merge_bank;
      merge_op[p].merge_bank = '0;
      for (int b = 0; b < BEATS; b++) begin
        for (int k = 0; k < WORDS_PER_BEAT; k++) begin
          for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
            merge_op[p].data[b][k][byte_index*8+:8] =
                ret_q[p].be[b][k*WORD_BYTES+byte_index] ?
                ret_q[p].data[b][k][byte_index*8+:8] :
                read_corrected[p][b][k][byte_index*8+:8];
          end
          merge_op[p].keep[b][k]  = read_double[p][b][k] &
              ~&ret_q[p].be[b][k*WORD_BYTES+:WORD_BYTES];
          merge_op[p].check[b][k] = read_check[p][b][k];
          if (merge_op[p].keep[b][k]) begin
            merge_op[p].data[b][k] = read_raw[p][b][k];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Beat output
  // ==========================================================================
  // Both beats are checked before the first one leaves. Reads are spaced by
  // the arbitration so that one line register suffices. A line wanted whole
  // leaves with the beat its first transfer needs.
  logic                               out_valid_q;
  logic      [ BEATS-1:0]             out_beats_q;
  logic                               out_first_q;
  logic      [ BEATS-1:0][DATA_W-1:0] out_data_q;
  mnd_resp_e                          out_resp_q;
  logic      [PORT_W-1:0]             out_port_q;
  logic      [ ROB_W-1:0]             out_tag_q;
  logic                               out_load;
  logic                               out_pair;
  logic                               out_send;
  logic                               out_beat;
  logic                               out_last;

  assign out_load = (ret_kind_q[0] == BANK_HIT_READ) | (ret_kind_q[1] == BANK_HIT_READ);
  assign out_pair = (ret_kind_q[1] == BANK_HIT_READ);
  assign out_beat = (&out_beats_q) ? out_first_q : out_beats_q[1];
  assign out_last = ~(out_beats_q[0] & out_beats_q[1]);
  assign out_send = out_valid_q & rdata.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_beats_q <= '0;
    end else if (out_load) begin
      out_valid_q <= |ret_q[out_pair].beats & ~read_refetch[out_pair];
      out_beats_q <= ret_q[out_pair].beats;
    end else if (out_send) begin
      out_valid_q <= ~out_last;
      out_beats_q <= out_beats_q & ~(out_beat ? 2'b10 : 2'b01);
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= read_corrected[out_pair];
      // A read hit of a line in the poison table answers SLVERR as a miss would
      out_resp_q <= (|(beat_uncorrectable[out_pair] & ret_q[out_pair].beats) ||
                     ret_q[out_pair].poisoned) ? RESP_SLVERR : RESP_OKAY;
      out_port_q <= ret_q[out_pair].port;
      out_tag_q <= ret_q[out_pair].tag;
      out_first_q <= ret_q[out_pair].first_beat;
    end
  end

  assign rdata.valid     = out_valid_q;
  assign rdata.beat.port = out_port_q;
  assign rdata.beat.tag  = out_tag_q;
  assign rdata.beat.beat = out_beat;
  assign rdata.beat.last = out_last;
  assign rdata.beat.resp = out_resp_q;
  assign rdata.beat.data = out_data_q[out_beat];

  // ==========================================================================
  // In-flight release
  // ==========================================================================
  // A read is done once its data is captured and a write once its last bank
  // write is issued. A store that reads only to check a beat it leaves alone
  // is done when that read returns without a refetch. Releases leave one per
  // cycle in round robin, because a fixed priority starved an entry behind a
  // stream of hits.
  logic [INFLIGHT_ENTRIES-1:0] done_pending_q;
  logic [INFLIGHT_ENTRIES-1:0] done_set;
  logic [INFLIGHT_ENTRIES-1:0] done_onehot;
  logic [      INFLIGHT_W-1:0] done_index;
  logic                        done_any;

  always_comb begin
    done_set = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (ret_kind_q[p] == BANK_HIT_READ && !read_refetch[p]) begin
        done_set[ret_q[p].inflight] = 1'b1;
      end
      if (ret_kind_q[p] == BANK_HIT_WRITE && !(|ret_q[p].merge_bank) && |ret_q[p].read_bank &&
          !store_refetch[p]) begin
        done_set[ret_q[p].inflight] = 1'b1;
      end
      if ((iss_kind_q[p] == BANK_HIT_WRITE && !(|iss_q[p].merge_bank) &&
           !(|iss_q[p].read_bank)) || iss_kind_q[p] == BANK_MERGE_WRITE) begin
        done_set[iss_q[p].inflight] = 1'b1;
      end
    end
  end

  mnd_rr_arb #(
      .N(INFLIGHT_ENTRIES)
  ) u_done (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_pending_q),
      .advance    (done_any),
      .grant      (done_onehot),
      .grant_index(done_index),
      .any        (done_any)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pending_q <= '0;
    end else begin
      done_pending_q <= (done_pending_q & ~done_onehot) | done_set;
    end
  end

  assign darray.done_valid    = done_any;
  assign darray.done_inflight = done_index;

  // ==========================================================================
  // Fill completion and victim output
  // ==========================================================================
  logic                     fill_done_q;
  logic        [MSHR_W-1:0] fill_done_mshr_q;
  logic                     victim_valid_q;
  mnd_victim_t              victim_q;
  logic                     victim_load;
  logic                     victim_pair;
  logic                     fill_issue;
  logic                     fill_issue_pair;

  assign fill_issue = (iss_kind_q[0] == BANK_FILL) | (iss_kind_q[1] == BANK_FILL);
  assign fill_issue_pair = (iss_kind_q[1] == BANK_FILL);
  assign victim_load = (ret_kind_q[0] inside {BANK_VICTIM, BANK_REPLACE}) |
      (ret_kind_q[1] inside {BANK_VICTIM, BANK_REPLACE});
  assign victim_pair = (ret_kind_q[1] inside {BANK_VICTIM, BANK_REPLACE});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_done_q    <= 1'b0;
      victim_valid_q <= 1'b0;
    end else begin
      fill_done_q    <= fill_issue;
      victim_valid_q <= victim_load;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_issue) begin
      fill_done_mshr_q <= iss_q[fill_issue_pair].mshr;
    end
    if (victim_load) begin
      victim_q.mshr          <= ret_q[victim_pair].mshr;
      victim_q.data          <= read_corrected[victim_pair];
      victim_q.corrected     <= |beat_corrected[victim_pair];
      victim_q.uncorrectable <= |beat_uncorrectable[victim_pair];
    end
  end

  assign darray.fill_done      = fill_done_q;
  assign darray.fill_done_mshr = fill_done_mshr_q;
  assign darray.victim_valid   = victim_valid_q;
  assign darray.victim         = victim_q;

  // ==========================================================================
  // Store rows
  // ==========================================================================
  logic [PAIRS-1:0]                 store_checked;
  logic [PAIRS-1:0][INFLIGHT_W-1:0] store_checked_inflight;

  for (genvar p = 0; p < PAIRS; p++) begin : g_store_checked
    assign store_checked[p] = (ret_kind_q[p] == BANK_HIT_WRITE) & ~ret_q[p].scrub &
        ~ret_q[p].dirty & |ret_q[p].read_bank & ~store_refetch[p];
    assign store_checked_inflight[p] = ret_q[p].inflight;
  end

  mnd_darray_store_rows #(
      .STORE_ROWS(STORE_ROWS),
      .INFLIGHT_W(INFLIGHT_W),
      .PAIRS     (PAIRS)
  ) u_store_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .take            (hit_go & hit_checked),
      .take_inflight   (hit_candidate.inflight),
      .take_bytes      (hit_candidate.wdata),
      .row_free        (store_row_free),
      .checked         (store_checked),
      .checked_inflight(store_checked_inflight),
      .release_valid   (darray.store_release_valid),
      .release_index   (darray.store_release_index),
      .lookup_index    (darray.store_index),
      .lookup_bytes    (darray.store_bytes)
  );

  // ==========================================================================
  // Scrub requests and refetch fix-ups
  // ==========================================================================
  // Only one hit returns in a cycle, so at most one pair asks for a refetch
  logic refetch_pair;

  assign refetch_pair = refetch[1];

  mnd_darray_requests #(
      .SCRUB_QUEUE_DEPTH(SCRUB_QUEUE_DEPTH),
      .INFLIGHT_ENTRIES (INFLIGHT_ENTRIES),
      .INFLIGHT_W       (INFLIGHT_W)
  ) u_requests (
      .clk             (clk),
      .rst_n           (rst_n),
      .scrub           (scrub),
      .fixup           (fixup),
      .scrub_wanted    (out_load & |beat_corrected[out_pair] & ~read_refetch[out_pair]),
      .line_load       (out_load),
      .line            (ret_q[out_pair].line),
      .set             (ret_q[out_pair].set),
      .way             (ret_q[out_pair].way),
      .part            (ret_q[out_pair].part),
      .refetch         (|refetch),
      .refetch_store   (store_refetch[refetch_pair]),
      .refetch_line    (ret_q[refetch_pair].line),
      .refetch_set     (ret_q[refetch_pair].set),
      .refetch_way     (ret_q[refetch_pair].way),
      .refetch_part    (ret_q[refetch_pair].part),
      .refetch_inflight(ret_q[refetch_pair].inflight)
  );

  // ==========================================================================
  // Error events
  // ==========================================================================
  logic [PAIRS-1:0][      BEATS-1:0] error_merge_bank;
  logic [PAIRS-1:0]                  error_hit_write;
  logic [PAIRS-1:0]                  error_victim;
  logic [PAIRS-1:0]                  error_scrub;
  logic [PAIRS-1:0]                  error_dirty;
  logic [PAIRS-1:0][     PART_W-1:0] error_part;
  logic [PAIRS-1:0][LINE_ADDR_W-1:0] error_line;
  logic [PAIRS-1:0][      SET_W-1:0] error_set;
  logic [PAIRS-1:0][      WAY_W-1:0] error_way;

  for (genvar p = 0; p < PAIRS; p++) begin : g_error_site
    assign error_merge_bank[p] = ret_q[p].merge_bank;
    assign error_hit_write[p]  = (ret_kind_q[p] == BANK_HIT_WRITE);
    assign error_victim[p]     = (ret_kind_q[p] inside {BANK_VICTIM, BANK_REPLACE});
    assign error_scrub[p]      = ret_q[p].scrub;
    assign error_dirty[p]      = ret_q[p].dirty;
    assign error_part[p]       = ret_q[p].part;
    assign error_line[p]       = ret_q[p].line;
    assign error_set[p]        = ret_q[p].set;
    assign error_way[p]        = ret_q[p].way;
  end

  mnd_darray_errors #(
      .PAIRS(PAIRS)
  ) u_errors (
      .clk               (clk),
      .rst_n             (rst_n),
      .beat_corrected    (beat_corrected),
      .beat_uncorrectable(beat_uncorrectable),
      .merge_bank        (error_merge_bank),
      .hit_write         (error_hit_write),
      .victim            (error_victim),
      .scrub             (error_scrub),
      .dirty             (error_dirty),
      .part              (error_part),
      .line              (error_line),
      .set               (error_set),
      .way               (error_way),
      .err_evt           (err_evt)
  );

endmodule
