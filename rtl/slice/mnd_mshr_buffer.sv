// ============================================================================
// mnd_mshr_buffer.sv : MSHR line buffer and fill beat storage
// ============================================================================

module mnd_mshr_buffer
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Write data from S5
    input logic                     write_valid,
    input logic                     write_fresh,
    input logic       [INDEX_W-1:0] write_entry,
    input mnd_wdata_t               write_data,

    // Memory read beats
    input logic               fill_valid,
    input logic [INDEX_W-1:0] fill_entry,
    input logic               fill_beat,
    input logic [ DATA_W-1:0] fill_data,

    // Shared read port, data one cycle after the read
    input  logic                     read_valid,
    output logic                     read_ready,
    input  logic       [INDEX_W-1:0] read_entry,
    output logic       [ LINE_W-1:0] read_fill,
    output mnd_wdata_t               read_merge
);

  localparam int unsigned ROW_W = $bits(mnd_wdata_t);

  // ==========================================================================
  // Merge of written bytes
  // ==========================================================================
  function automatic mnd_wdata_t merge_bytes(input mnd_wdata_t base, input mnd_wdata_t update);
    mnd_wdata_t result;
    for (int unsigned byte_index = 0; byte_index < LINE_BE_W; byte_index++) begin
      result.data[byte_index*8+:8] = update.be[byte_index] ? update.data[byte_index*8+:8] :
          base.data[byte_index*8+:8];
    end
    result.be = base.be | update.be;
    return result;
  endfunction

  // ==========================================================================
  // Line buffer read port
  // ==========================================================================
  // A merge into an existing row reads the row in S5 and writes the merged row
  // one cycle later. That read has the port, so other readers wait a cycle.
  logic                     modify_read;
  logic                     buffer_ren;
  logic       [INDEX_W-1:0] buffer_raddr;
  logic       [  ROW_W-1:0] buffer_rdata;
  logic                     buffer_wen;
  logic       [INDEX_W-1:0] buffer_waddr;
  mnd_wdata_t               buffer_wdata;

  assign modify_read  = write_valid & ~write_fresh;
  assign read_ready   = ~modify_read;
  assign buffer_ren   = modify_read | read_valid;
  assign buffer_raddr = modify_read ? write_entry : read_entry;

  mnd_ram_1r1w #(
      .DEPTH(NUM_MSHRS),
      .WIDTH(ROW_W)
  ) u_line_buffer (
      .clk  (clk),
      .ren  (buffer_ren),
      .raddr(buffer_raddr),
      .rdata(buffer_rdata),
      .wen  (buffer_wen),
      .waddr(buffer_waddr),
      .wdata(buffer_wdata)
  );

  // Read-during-write forwarding
  // The RAM returns the old row when a row is read in the cycle it is written,
  // so the written row is kept for one cycle and replaces the RAM output.
  logic       forward_q;
  mnd_wdata_t forward_row_q;
  mnd_wdata_t buffer_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= buffer_ren & buffer_wen & (buffer_raddr == buffer_waddr);
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_wen) begin
      forward_row_q <= buffer_wdata;
    end
  end

  assign buffer_row = forward_q ? forward_row_q : mnd_wdata_t'(buffer_rdata);
  assign read_merge = buffer_row;

  // ==========================================================================
  // Read-modify-write of merged writes
  // ==========================================================================
  logic                     modify_valid_q;
  logic                     modify_fresh_q;
  logic       [INDEX_W-1:0] modify_entry_q;
  mnd_wdata_t               modify_data_q;
  mnd_wdata_t               modify_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      modify_valid_q <= 1'b0;
    end else begin
      modify_valid_q <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      modify_fresh_q <= write_fresh;
      modify_entry_q <= write_entry;
      modify_data_q  <= write_data;
    end
  end

  // A fresh row starts from zero so that unwritten bytes never carry unknowns.
  assign modify_base  = modify_fresh_q ? '0 : buffer_row;
  assign buffer_wen   = modify_valid_q;
  assign buffer_waddr = modify_entry_q;
  assign buffer_wdata = merge_bytes(modify_base, modify_data_q);

  // ==========================================================================
  // Fill beat banks
  // ==========================================================================
  for (genvar beat = 0; beat < BEATS; beat++) begin : g_bank
    logic bank_wen;

    assign bank_wen = fill_valid & (fill_beat == beat[0]);

    mnd_ram_1r1w #(
        .DEPTH(NUM_MSHRS),
        .WIDTH(DATA_W)
    ) u_fill_bank (
        .clk  (clk),
        .ren  (read_valid & read_ready),
        .raddr(read_entry),
        .rdata(read_fill[beat*DATA_W+:DATA_W]),
        .wen  (bank_wen),
        .waddr(fill_entry),
        .wdata(fill_data)
    );
  end

endmodule
