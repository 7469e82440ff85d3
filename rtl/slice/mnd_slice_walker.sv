// ============================================================================
// mnd_slice_walker.sv : per-slice maintenance walk over the sets
// ============================================================================

module mnd_slice_walker
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS   = DEF_SETS,
    parameter int unsigned NUM_MSHRS  = DEF_MSHRS,
    // Walk operations between offer and S5, re-injections included
    parameter int unsigned WALK_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    mnd_maint_if.walker maint,
    mnd_inject_if.src   inject,
    mnd_walk_if.walker  walk
);

  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned COUNT_W = SET_BITS + 1;
  localparam int unsigned TOKEN_W = $clog2(WALK_DEPTH + 1);
  localparam int unsigned REVISIT_W = SET_W + WAY_W;

  if (NUM_SETS > MAX_SETS || NUM_SETS < MIN_SETS || WALK_DEPTH < 1) begin : g_bad_parameters
    $error("walker parameters out of range");
  end

  typedef enum logic [2:0] {
    WALK_IDLE  = 3'd0,
    WALK_SETUP = 3'd1,
    WALK_START = 3'd2,
    WALK_RUN   = 3'd3,
    WALK_DRAIN = 3'd4
  } walk_state_e;

  walk_state_e                      state_q;
  mnd_maint_cmd_t                   cmd_q;
  logic           [   SET_BITS-1:0] cursor_q;
  logic           [    COUNT_W-1:0] remaining_q;
  logic           [    TOKEN_W-1:0] tokens_q;
  logic           [  NUM_MSHRS-1:0] pending_q;
  logic                             done_q;

  // ==========================================================================
  // Sets to visit
  // ==========================================================================
  // A range shorter than NUM_SETS lines visits only its own sets, starting at
  // the set of its base and wrapping at the top. The subtract and the order
  // compare run in the setup cycle from the command register, and the count
  // is formed from their registers in the start cycle.
  logic           [LINE_ADDR_W-1:0] span;
  logic           [LINE_ADDR_W-1:0] span_q;
  logic                             range_empty_q;
  logic                             range_whole;
  logic           [    COUNT_W-1:0] setup_count;
  logic           [   SET_BITS-1:0] setup_first;

  // limit - base with a prefix carry tree of log2 steps, whose carry out
  // also gives limit >= base. Written as the operators, the subtract and
  // the compare were built as chains as long as the line address.
  function automatic logic [LINE_ADDR_W:0] difference(input logic [LINE_ADDR_W-1:0] a,
                                                      input logic [LINE_ADDR_W-1:0] b);
    logic [LINE_ADDR_W-1:0] passes;
    logic [LINE_ADDR_W-1:0] makes;
    logic [LINE_ADDR_W-1:0] group_passes;
    logic [LINE_ADDR_W-1:0] carry;
    passes       = a ^ ~b;
    makes        = a & ~b;
    // The carry into bit 0 is the one of the two's complement
    makes[0]     = makes[0] | passes[0];
    group_passes = passes;
    for (int distance = 1; distance < LINE_ADDR_W; distance = distance * 2) begin
      for (int high = LINE_ADDR_W - 1; high >= distance; high--) begin
        makes[high]        = makes[high] | (group_passes[high] & makes[high-distance]);
        group_passes[high] = group_passes[high] & group_passes[high-distance];
      end
    end
    carry = {makes[LINE_ADDR_W-2:0], 1'b1};
    return {makes[LINE_ADDR_W-1], passes ^ carry};
  endfunction

  logic not_empty;

  assign {not_empty, span} = difference(cmd_q.limit, cmd_q.base);

  always_ff @(posedge clk) begin
    if (state_q == WALK_SETUP) begin
      span_q        <= span;
      range_empty_q <= ~not_empty;
    end
  end

  assign range_whole = span_q >= LINE_ADDR_W'(NUM_SETS - 1);

  always_comb begin
    setup_first = '0;
    setup_count = COUNT_W'(NUM_SETS);
    case (cmd_q.kind)
      MAINT_BY_RANGE: begin
        if (range_empty_q) begin
          setup_count = '0;
        end else if (!range_whole) begin
          setup_first = cmd_q.base[SET_BITS-1:0];
          setup_count = COUNT_W'(span_q[SET_BITS-1:0]) + 1'b1;
        end
      end
      MAINT_BY_SET_WAY: begin
        setup_first = cmd_q.set[SET_BITS-1:0];
        setup_count = (32'(cmd_q.set) < NUM_SETS) ? COUNT_W'(1) : '0;
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Sets to visit again
  // ==========================================================================
  // A visit writes back one dirty line, so a set with more selected dirty
  // lines comes back with the way after the one written back. Every token
  // covers at most one entry, so the queue never fills.
  logic                 revisit_push;
  logic                 revisit_pop;
  logic                 revisit_valid;
  logic [REVISIT_W-1:0] revisit_data;
  logic [    SET_W-1:0] revisit_set;
  logic [    WAY_W-1:0] revisit_way;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the head of the queue is used.
  mnd_fifo #(
      .WIDTH(REVISIT_W),
      .DEPTH(WALK_DEPTH)
  ) u_revisit (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(revisit_push),
      .push_ready(),
      .push_data ({walk.result_set, walk.result_next_way}),
      .pop_valid (revisit_valid),
      .pop_ready (revisit_pop),
      .pop_data  (revisit_data),
      .count     (),
      .empty     (),
      .full      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {revisit_set, revisit_way} = revisit_data;
  assign revisit_push = walk.result_valid & walk.result_again;

  // ==========================================================================
  // Offer to the scheduler
  // ==========================================================================
  logic        offer_valid_q;
  mnd_inject_t offer_q;
  logic        offer_free;
  logic        load_revisit;
  logic        load_new;
  logic        token_take;
  logic        token_give;

  assign offer_free = ~offer_valid_q | inject.ready;
  assign load_revisit = (state_q == WALK_RUN) & offer_free & revisit_valid;
  assign load_new     = (state_q == WALK_RUN) & offer_free & ~revisit_valid &
      (remaining_q != '0) & (tokens_q < TOKEN_W'(WALK_DEPTH));
  assign revisit_pop = load_revisit;
  assign token_take = load_new;
  assign token_give = walk.result_valid & ~walk.result_again;

  function automatic mnd_inject_t walk_op(
      input mnd_maint_op_e maint_op, input logic [PART_W-1:0] part, input logic [SET_W-1:0] set,
      input logic [WAY_W-1:0] first_way);
    mnd_inject_t op;
    op          = '0;
    op.op       = OP_MAINT;
    op.maint_op = maint_op;
    op.line     = LINE_ADDR_W'(set);
    op.set      = set;
    op.way      = first_way;
    op.part     = part;
    return op;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (load_revisit || load_new) begin
      offer_valid_q <= 1'b1;
    end else if (inject.ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_revisit) begin
      offer_q <= walk_op(cmd_q.op, cmd_q.part, revisit_set, revisit_way);
    end else if (load_new) begin
      offer_q <= walk_op(cmd_q.op, cmd_q.part, SET_W'(cursor_q), '0);
    end
  end

  assign inject.valid = offer_valid_q;
  assign inject.op    = offer_q;

  // ==========================================================================
  // Walk sequence
  // ==========================================================================
  // The walk ends once every operation has left S5, every MSHR that was in
  // use at that point has freed and every memory write held then has its
  // response. That covers the walk's own write-backs and every memory write
  // of a selected line queued before the walk.
  assign walk.write_snapshot = (state_q == WALK_RUN) && (remaining_q == '0) && (tokens_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= WALK_IDLE;
      cursor_q    <= '0;
      remaining_q <= '0;
      tokens_q    <= '0;
      pending_q   <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q   <= 1'b0;
      tokens_q <= tokens_q + TOKEN_W'(token_take) - TOKEN_W'(token_give);

      case (state_q)
        WALK_IDLE: begin
          if (maint.valid) begin
            state_q <= WALK_SETUP;
          end
        end
        WALK_SETUP: begin
          state_q <= WALK_START;
        end
        WALK_START: begin
          cursor_q    <= setup_first;
          remaining_q <= setup_count;
          state_q     <= WALK_RUN;
        end
        WALK_RUN: begin
          if (load_new) begin
            cursor_q    <= cursor_q + 1'b1;
            remaining_q <= remaining_q - 1'b1;
          end
          if (remaining_q == '0 && tokens_q == '0) begin
            pending_q <= walk.mshr_busy;
            state_q   <= WALK_DRAIN;
          end
        end
        WALK_DRAIN: begin
          pending_q <= pending_q & walk.mshr_busy;
          if ((pending_q & walk.mshr_busy) == '0 && !walk.write_pending) begin
            done_q  <= 1'b1;
            state_q <= WALK_IDLE;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (state_q == WALK_IDLE && maint.valid) begin
      cmd_q <= maint.cmd;
    end
  end

  assign maint.ready = (state_q == WALK_IDLE);
  assign maint.done = done_q;
  assign walk.sel = mnd_maint_sel_t'{
          kind: cmd_q.kind,
          base: cmd_q.base,
          limit: cmd_q.limit,
          part: cmd_q.part,
          way: cmd_q.way
      };

endmodule
