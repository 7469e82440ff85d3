// ============================================================================
// mnd_tag_store.sv : tag and state row arrays with SECDED
// ============================================================================

module mnd_tag_store
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SETS = DEF_SETS,
    parameter int unsigned NUM_WAYS = DEF_WAYS
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // S1 row read
    input  logic                      read_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Set fields are sized for the largest build; bits above log2(NUM_SETS)
    // are zero.
    input  logic       [   SET_W-1:0] read_set,
    /* verilator lint_on UNUSEDSIGNAL */
    // S2 rows, corrected
    output mnd_tag_t   [NUM_WAYS-1:0] read_tags,
    output mnd_state_t [NUM_WAYS-1:0] read_states,
    output logic       [NUM_WAYS-1:0] tag_corrected,
    output logic       [NUM_WAYS-1:0] tag_uncorrectable,
    output logic       [NUM_WAYS-1:0] state_corrected,
    output logic       [NUM_WAYS-1:0] state_uncorrectable,
    // S5 row write
    input  logic                      write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [   SET_W-1:0] write_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mnd_tag_t   [NUM_WAYS-1:0] write_tags,
    input  mnd_state_t [NUM_WAYS-1:0] write_states,
    // Initialization sweep finished
    output logic                      init_done
);

  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam int unsigned TAG_ROW_W = NUM_WAYS * TAG_ENTRY_W;
  localparam int unsigned STATE_ROW_W = NUM_WAYS * STATE_ENTRY_W;

  if (mnd_secded_pkg::check_width(
          TAG_DATA_W
      ) != TAG_CHECK_W || mnd_secded_pkg::check_width(
          STATE_DATA_W
      ) != STATE_CHECK_W) begin : g_code_mismatch
    $error("tag or state check width disagrees with the SECDED code");
  end

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================
  // Every row is written invalid once after reset, one set per cycle. The
  // all-zero entry is a valid codeword, so the sweep writes zeros.
  logic [SET_BITS-1:0] sweep_set_q;
  logic                sweep_done_q;
  logic                sweeping;

  assign sweeping = ~sweep_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_set_q  <= '0;
      sweep_done_q <= 1'b0;
    end else if (sweeping) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == SET_BITS'(NUM_SETS - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  assign init_done = sweep_done_q;

  // ==========================================================================
  // Encode
  // ==========================================================================
  // The sweep clears the encoded entries rather than the data ahead of the
  // encoder, which keeps the widely loaded sweep flag off the check-bit trees.
  // Both give the same row, because zero data encodes to zero check bits.
  logic       [  TAG_ROW_W-1:0] tag_row_wdata;
  logic       [STATE_ROW_W-1:0] state_row_wdata;
  mnd_tag_t   [   NUM_WAYS-1:0] encode_tags;
  mnd_state_t [   NUM_WAYS-1:0] encode_states;
  logic                         row_write;
  logic       [   SET_BITS-1:0] row_write_set;

  assign encode_tags   = sweeping ? '0 : write_tags;
  assign encode_states = sweeping ? '0 : write_states;
  assign row_write     = sweeping | write_valid;
  assign row_write_set = sweeping ? sweep_set_q : write_set[SET_BITS-1:0];

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_encode
    logic [  TAG_CHECK_W-1:0] tag_check;
    logic [STATE_CHECK_W-1:0] state_check;

    mnd_secded_enc #(
        .DATA_W(TAG_DATA_W)
    ) u_tag_enc (
        .data (write_tags[w]),
        .check(tag_check)
    );

    mnd_secded_enc #(
        .DATA_W(STATE_DATA_W)
    ) u_state_enc (
        .data (write_states[w]),
        .check(state_check)
    );

    assign tag_row_wdata[w*TAG_ENTRY_W+:TAG_ENTRY_W] = sweeping ? '0 : {tag_check, write_tags[w]};
    assign state_row_wdata[w*STATE_ENTRY_W+:STATE_ENTRY_W] =
        sweeping ? '0 : {state_check, write_states[w]};
  end

  // ==========================================================================
  // Row arrays
  // ==========================================================================
  logic [  TAG_ROW_W-1:0] tag_row_rdata;
  logic [STATE_ROW_W-1:0] state_row_rdata;

  mnd_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_rows (
      .clk  (clk),
      .ren  (read_valid),
      .raddr(read_set[SET_BITS-1:0]),
      .rdata(tag_row_rdata),
      .wen  (row_write),
      .waddr(row_write_set),
      .wdata(tag_row_wdata)
  );

  mnd_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(STATE_ROW_W)
  ) u_state_rows (
      .clk  (clk),
      .ren  (read_valid),
      .raddr(read_set[SET_BITS-1:0]),
      .rdata(state_row_rdata),
      .wen  (row_write),
      .waddr(row_write_set),
      .wdata(state_row_wdata)
  );

  // ==========================================================================
  // Same-cycle write forwarding
  // ==========================================================================
  // The arrays return the old row when a set is read in the cycle it is
  // written, so the written row is kept for one cycle and replaces the read.
  // The sets are compared after the edge, because the read set arrives late
  // through the scheduler's bypass and already drives every macro address.
  logic                      read_valid_q;
  logic                      row_write_q;
  logic       [SET_BITS-1:0] read_set_q;
  logic       [SET_BITS-1:0] written_set_q;
  logic                      collide;
  mnd_tag_t   [NUM_WAYS-1:0] written_tags_q;
  mnd_state_t [NUM_WAYS-1:0] written_states_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      row_write_q  <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
      row_write_q  <= row_write;
    end
  end

  always_ff @(posedge clk) begin
    read_set_q <= read_set[SET_BITS-1:0];
    if (row_write) begin
      written_set_q    <= row_write_set;
      written_tags_q   <= encode_tags;
      written_states_q <= encode_states;
    end
  end

  assign collide = read_valid_q & row_write_q & (read_set_q == written_set_q);

  // ==========================================================================
  // Check and correct
  // ==========================================================================
  // An uncorrectable tag or state entry reads as an invalid way with a
  // cleared state, so the next row write of the set repairs it. The line is
  // lost, dirty or not, because a valid tag with unknown pending or dirty
  // state could serve stale data.
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_decode
    logic       [   TAG_DATA_W-1:0] tag_data;
    logic       [  TAG_CHECK_W-1:0] tag_check;
    logic       [   TAG_DATA_W-1:0] tag_fixed;
    logic                           tag_single;
    logic                           tag_double;
    mnd_tag_t                       tag_entry;

    logic       [ STATE_DATA_W-1:0] state_data;
    logic       [STATE_CHECK_W-1:0] state_check;
    logic       [ STATE_DATA_W-1:0] state_fixed;
    logic                           state_single;
    logic                           state_double;
    mnd_state_t                     state_entry;

    assign {tag_check, tag_data}     = tag_row_rdata[w*TAG_ENTRY_W+:TAG_ENTRY_W];
    assign {state_check, state_data} = state_row_rdata[w*STATE_ENTRY_W+:STATE_ENTRY_W];

    /* verilator lint_off PINCONNECTEMPTY */
    // The error flags carry all that the pipeline needs of the syndromes.
    mnd_secded_dec #(
        .DATA_W(TAG_DATA_W)
    ) u_tag_dec (
        .data        (tag_data),
        .check       (tag_check),
        .corrected   (tag_fixed),
        .single_error(tag_single),
        .double_error(tag_double),
        .syndrome    ()
    );

    mnd_secded_dec #(
        .DATA_W(STATE_DATA_W)
    ) u_state_dec (
        .data        (state_data),
        .check       (state_check),
        .corrected   (state_fixed),
        .single_error(state_single),
        .double_error(state_double),
        .syndrome    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_comb begin
      tag_entry = mnd_tag_t'(tag_fixed);
      if (tag_double || state_double) begin
        tag_entry.valid = 1'b0;
        tag_entry.dirty = 1'b0;
      end
    end

    always_comb begin
      state_entry = mnd_state_t'(state_fixed);
      if (state_double) begin
        state_entry      = '0;
        state_entry.rrpv = '1;
      end
    end

    assign read_tags[w]           = collide ? written_tags_q[w] : tag_entry;
    assign read_states[w]         = collide ? written_states_q[w] : state_entry;
    assign tag_corrected[w]       = ~collide & tag_single;
    assign tag_uncorrectable[w]   = ~collide & tag_double;
    assign state_corrected[w]     = ~collide & state_single;
    assign state_uncorrectable[w] = ~collide & state_double;
  end

endmodule
