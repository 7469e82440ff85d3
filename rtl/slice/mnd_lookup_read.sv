// ============================================================================
// mnd_lookup_read.sv : lookup S1 to S3, row read and compare
// ============================================================================

module mnd_lookup_read
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_SETS = DEF_SETS,
    parameter  int unsigned NUM_WAYS = DEF_WAYS,
    parameter  int unsigned SLOT_W   = 6,
    localparam int unsigned SET_BITS = $clog2(NUM_SETS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           mnd_sched_pipe_if.pipe                   sched,
           mnd_cfg_if.unit                          cfg,
           mnd_walk_if.pipe                         walk,
    // S5 row write
    input  logic                                    s5_valid,
    input  logic                  [      SET_W-1:0] s5_set,
    input  mnd_tag_t              [   NUM_WAYS-1:0] s5_tags,
    input  mnd_state_t            [   NUM_WAYS-1:0] s5_states,
    // S5 writes the set of the op now in S3
    input  logic                                    s3_forward_q,
    // S2 set, for the forward flag of S3
    output logic                  [      SET_W-1:0] s2_set,
    // S3 op and its compare
    output logic                                    s3_valid,
    output logic                  [     SLOT_W-1:0] s3_slot,
    output mnd_op_e                                 s3_op,
    output mnd_req_t                                s3_req,
    output mnd_inject_t                             s3_inject,
    output logic                  [LINE_ADDR_W-1:0] s3_line,
    output logic                  [      SET_W-1:0] s3_set,
    output mnd_tag_t              [   NUM_WAYS-1:0] s3_tags,
    output mnd_state_t            [   NUM_WAYS-1:0] s3_states,
    output logic                  [   NUM_WAYS-1:0] s3_match,
    output logic                  [   NUM_WAYS-1:0] s3_maint_sel,
    output logic                  [   NUM_WAYS-1:0] s3_own_sel,
    output logic                                    s3_cap_room,
    output logic                                    s3_cap_room_held,
    // S2 found an error in the row, and no S5 write has replaced it since
    output logic                                    s3_row_error,
    // Generation of a prefetch in the S2 registers
    output logic                  [            1:0] s2_pf_gen,
    output mnd_err_evt_t                            err_evt,
    output logic                                    init_done
);

  localparam int unsigned WAY_INDEX_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1;

  // Row compare of one operation against a row
  function automatic logic [NUM_WAYS-1:0] row_match(input mnd_tag_t [NUM_WAYS-1:0] row,
                                                    input logic [TAG_W-1:0] tag);
    logic [NUM_WAYS-1:0] hits;
    for (int w = 0; w < NUM_WAYS; w++) begin
      hits[w] = row[w].valid & (row[w].tag == tag);
    end
    return hits;
  endfunction

  // ==========================================================================
  // S1 issue
  // ==========================================================================
  logic                   s1_valid;
  logic                   s1_request;
  logic [LINE_ADDR_W-1:0] s1_line;
  logic [      SET_W-1:0] s1_set;

  // The scheduler selects the set apart from the record, so the tag-row
  // address takes one mux after its bypass choice.
  assign s1_valid = sched.issue_valid;
  assign s1_request = (sched.issue_op == OP_READ) | (sched.issue_op == OP_WRITE) |
      (sched.issue_op == OP_PREFETCH);
  assign s1_line = s1_request ? sched.issue_req.line : sched.issue_inject.line;
  assign s1_set = line_set(LINE_ADDR_W'(sched.issue_set), SET_BITS);

  // ==========================================================================
  // Tag store
  // ==========================================================================
  mnd_tag_t   [NUM_WAYS-1:0] store_tags;
  mnd_state_t [NUM_WAYS-1:0] store_states;
  logic       [NUM_WAYS-1:0] tag_corrected;
  logic       [NUM_WAYS-1:0] tag_uncorrectable;
  logic       [NUM_WAYS-1:0] state_corrected;
  logic       [NUM_WAYS-1:0] state_uncorrectable;

  mnd_tag_store #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_tag_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .read_valid         (s1_valid),
      .read_set           (s1_set),
      .read_tags          (store_tags),
      .read_states        (store_states),
      .tag_corrected      (tag_corrected),
      .tag_uncorrectable  (tag_uncorrectable),
      .state_corrected    (state_corrected),
      .state_uncorrectable(state_uncorrectable),
      .write_valid        (s5_valid),
      .write_set          (s5_set),
      .write_tags         (s5_tags),
      .write_states       (s5_states),
      .init_done          (init_done)
  );

  assign sched.init_done = init_done;

  // ==========================================================================
  // S2 check and correct
  // ==========================================================================
  logic                          s2_valid;
  logic        [     SLOT_W-1:0] s2_slot;
  mnd_op_e                       s2_op;
  mnd_req_t                      s2_req;
  mnd_inject_t                   s2_inject;
  logic        [LINE_ADDR_W-1:0] s2_line;
  logic                          s2_forward;
  mnd_tag_t    [   NUM_WAYS-1:0] s2_tags;
  mnd_state_t  [   NUM_WAYS-1:0] s2_states;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_slot   <= sched.issue_slot;
    s2_op     <= sched.issue_op;
    s2_req    <= sched.issue_req;
    s2_inject <= sched.issue_inject;
    s2_line   <= s1_line;
    s2_set    <= s1_set;
  end

  assign s2_pf_gen[0] = s2_valid & (s2_op == OP_PREFETCH) & ~s2_req.stamp.gen;
  assign s2_pf_gen[1] = s2_valid & (s2_op == OP_PREFETCH) & s2_req.stamp.gen;

  assign s2_forward = s5_valid & (s5_set == s2_set);
  assign s2_tags    = s2_forward ? s5_tags : store_tags;
  assign s2_states  = s2_forward ? s5_states : store_states;

  // Tag and state errors
  logic [   NUM_WAYS-1:0] s2_corrected;
  logic [   NUM_WAYS-1:0] s2_uncorrectable;
  logic [WAY_INDEX_W-1:0] s2_error_index;
  logic                   s2_error;

  assign s2_corrected = {NUM_WAYS{s2_valid & ~s2_forward}} & (tag_corrected | state_corrected);
  assign s2_uncorrectable = {NUM_WAYS{s2_valid & ~s2_forward}} &
      (tag_uncorrectable | state_uncorrectable);

  /* verilator lint_off PINCONNECTEMPTY */
  // The lowest way with an error is logged.
  mnd_prio_enc #(
      .N(NUM_WAYS)
  ) u_error_way (
      .bits  (s2_corrected | s2_uncorrectable),
      .onehot(),
      .index (s2_error_index),
      .valid (s2_error)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_evt <= '0;
    end else begin
      err_evt.valid <= s2_error;
      err_evt.kind <= |s2_uncorrectable ? ERR_TAG_UNCORR : ERR_TAG_CORR;
      err_evt.part  <= ((s2_op == OP_READ) || (s2_op == OP_WRITE) || (s2_op == OP_PREFETCH)) ? s2_req.stamp.part :
          s2_inject.part;
      err_evt.line <= s2_line;
      err_evt.set <= s2_set;
      err_evt.way <= WAY_W'(s2_error_index);
    end
  end

  // ==========================================================================
  // S3 compare
  // ==========================================================================
  mnd_tag_t   [NUM_WAYS-1:0] s3_tags_q;
  mnd_state_t [NUM_WAYS-1:0] s3_states_q;
  logic                      s3_row_error_q;
  logic                      s3_forward;
  logic                      s3_request;
  logic                      s3_prefetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid       <= 1'b0;
      s3_row_error_q <= 1'b0;
    end else begin
      s3_valid       <= s2_valid;
      s3_row_error_q <= s2_error;
    end
  end

  always_ff @(posedge clk) begin
    s3_slot     <= s2_slot;
    s3_op       <= s2_op;
    s3_req      <= s2_req;
    s3_inject   <= s2_inject;
    s3_line     <= s2_line;
    s3_set      <= s2_set;
    s3_tags_q   <= s2_tags;
    s3_states_q <= s2_states;
  end

  assign s3_forward = s3_forward_q;
  assign s3_tags    = s3_forward ? s5_tags : s3_tags_q;
  assign s3_states  = s3_forward ? s5_states : s3_states_q;
  assign s3_match   = row_match(s3_tags, line_tag(s3_line, SET_BITS));

  // Any S5 write stores whole rows with fresh check bits, so a forwarded row
  // needs no repair
  assign s3_row_error = s3_row_error_q & ~s3_forward;
  assign s3_request = (s3_op == OP_READ) | (s3_op == OP_WRITE);
  assign s3_prefetch = (s3_op == OP_PREFETCH);

  // Walk selection of each way, and of the way this op would allocate. The
  // range compares run here so that S4 only selects.

  function automatic logic walk_in_range(input logic [LINE_ADDR_W-1:0] base,
                                         input logic [LINE_ADDR_W-1:0] limit,
                                         input logic [LINE_ADDR_W-1:0] line);
    return (line >= base) && (line <= limit);
  endfunction

  always_comb begin
    logic [LINE_ADDR_W-1:0] way_line;
    logic [     PART_W-1:0] own_part;
    own_part = s3_req.stamp.part;
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_line = (LINE_ADDR_W'(s3_tags[w].tag) << SET_BITS) | LINE_ADDR_W'(s3_set[SET_BITS-1:0]);
      case (walk.sel.kind)
        MAINT_BY_RANGE: begin
          s3_maint_sel[w] = walk_in_range(walk.sel.base, walk.sel.limit, way_line);
          s3_own_sel[w]   = walk_in_range(walk.sel.base, walk.sel.limit, s3_line);
        end
        MAINT_BY_PART: begin
          s3_maint_sel[w] = (s3_tags[w].owner == walk.sel.part);
          s3_own_sel[w]   = (own_part == walk.sel.part);
        end
        MAINT_BY_SET_WAY: begin
          s3_maint_sel[w] = (walk.sel.way == WAY_W'(w));
          s3_own_sel[w]   = (walk.sel.way == WAY_W'(w));
        end
        default: begin
          s3_maint_sel[w] = ~cfg.part_cfg[s3_tags[w].owner].way_mask[w];
          s3_own_sel[w]   = ~cfg.part_cfg[own_part].way_mask[w];
        end
      endcase
    end
  end

  // Protected lines of the requester's partition against its cap, on the
  // row this op compared. The cap is above 8 never.
  localparam int unsigned PROT_COUNT_W = $clog2(NUM_WAYS + 1);

  function automatic logic [PROT_COUNT_W-1:0] cap_of(input logic [PROT_CAP_W-1:0] prot_cap);
    return (32'(prot_cap) > MAX_PROT_CAP) ? PROT_COUNT_W'(MAX_PROT_CAP) : PROT_COUNT_W'(prot_cap);
  endfunction

  logic [    NUM_WAYS-1:0] s3_owned_protected_bits;
  logic [PROT_COUNT_W-1:0] s3_owned_protected;
  logic [PROT_COUNT_W-1:0] s3_cap;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_s3_owned_protected
    assign s3_owned_protected_bits[w] = s3_tags[w].valid & s3_states[w].prot &
        (s3_tags[w].owner == s3_req.stamp.part);
  end

  mnd_popcount #(
      .N(NUM_WAYS)
  ) u_s3_owned_protected (
      .bits (s3_owned_protected_bits),
      .count(s3_owned_protected)
  );

  assign s3_cap = cap_of(s3_req.stamp.cfg.prot_cap);
  assign s3_cap_room = (s3_owned_protected < s3_cap);
  assign s3_cap_room_held = (s3_owned_protected <= s3_cap);

  // Slot pool probe for the replay and park markers, and for the MSHR
  // waiters ahead of a request or maintenance visit
  assign sched.probe_valid = s3_valid & (s3_request | (s3_op == OP_MAINT) | s3_prefetch);
  assign sched.probe_slot = s3_slot;
  assign sched.probe_line = s3_line;
  assign sched.probe_write = s3_request & s3_req.write;
  assign sched.probe_prefetch = s3_prefetch;

endmodule
