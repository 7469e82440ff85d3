// ============================================================================
// mnd_chk_formal_order.sv : per-line memory order of one slice
// ============================================================================

module mnd_chk_formal_order
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Requests from the MSHR file, in the order it makes them
    input logic                   fill_req_valid,
    input logic [    INDEX_W-1:0] fill_req_entry,
    input logic [LINE_ADDR_W-1:0] fill_req_line,
    input logic                   victim_req_valid,
    input logic [    INDEX_W-1:0] victim_req_entry,
    input logic [LINE_ADDR_W-1:0] victim_req_line,
    input logic                   xfer_valid,
    input logic                   xfer_ready,
    input logic [    INDEX_W-1:0] xfer_entry,
    input logic [LINE_ADDR_W-1:0] xfer_line,

    // Slice memory channels
    input logic                   ar_valid,
    input logic                   ar_ready,
    input logic [     MSHR_W-1:0] ar_id,
    input logic [LINE_ADDR_W-1:0] ar_line,
    input logic                   aw_valid,
    input logic                   aw_ready,
    input logic [     MSHR_W-1:0] aw_id,
    input logic [LINE_ADDR_W-1:0] aw_line,
    input logic                   b_valid,
    input logic                   b_ready,
    input logic [     MSHR_W-1:0] b_id,

    // Write reservation per slot, released on the write response
    input logic [NUM_MSHRS-1:0] write_busy
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  // ==========================================================================
  // Requests and the earlier writes each one waits for
  // ==========================================================================
  logic                                  xfer_fire;
  logic [NUM_MSHRS-1:0]                  acked;
  logic [NUM_MSHRS-1:0]                  acked_q;
  logic [NUM_MSHRS-1:0]                  write_busy_q;
  logic [NUM_MSHRS-1:0]                  read_owed_q;
  logic [NUM_MSHRS-1:0][LINE_ADDR_W-1:0] read_line_q;
  logic [NUM_MSHRS-1:0][  NUM_MSHRS-1:0] read_wait_q;
  logic [NUM_MSHRS-1:0]                  write_open_q;
  logic [NUM_MSHRS-1:0]                  write_sent_q;
  logic [NUM_MSHRS-1:0][LINE_ADDR_W-1:0] write_line_q;
  logic [NUM_MSHRS-1:0][  NUM_MSHRS-1:0] write_wait_q;
  logic [NUM_MSHRS-1:0]                  fill_earlier;
  logic [NUM_MSHRS-1:0]                  victim_earlier;
  logic [NUM_MSHRS-1:0]                  xfer_earlier;

  assign xfer_fire = xfer_valid & xfer_ready;
  assign acked = (b_valid && b_ready) ? (NUM_MSHRS'(1) << INDEX_W'(b_id)) : '0;

  for (genvar slot = 0; slot < NUM_MSHRS; slot++) begin : g_earlier
    assign fill_earlier[slot] = write_open_q[slot] & ~acked[slot] &
        (write_line_q[slot] == fill_req_line);
    assign victim_earlier[slot] = write_open_q[slot] & ~acked[slot] &
        (write_line_q[slot] == victim_req_line);
    assign xfer_earlier[slot] = write_open_q[slot] & ~acked[slot] &
        (write_line_q[slot] == xfer_line);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owed_q  <= '0;
      acked_q      <= '0;
      write_busy_q <= '0;
      read_wait_q  <= '0;
      write_open_q <= '0;
      write_sent_q <= '0;
      write_wait_q <= '0;
    end else begin
      acked_q      <= acked;
      write_busy_q <= write_busy;
      for (int slot = 0; slot < NUM_MSHRS; slot++) begin
        read_wait_q[slot]  <= read_wait_q[slot] & ~acked;
        write_wait_q[slot] <= write_wait_q[slot] & ~acked;
        if (acked[slot]) begin
          write_open_q[slot] <= 1'b0;
        end
        if (ar_valid && ar_ready && INDEX_W'(ar_id) == INDEX_W'(slot)) begin
          read_owed_q[slot] <= 1'b0;
        end
        if (aw_valid && aw_ready && INDEX_W'(aw_id) == INDEX_W'(slot)) begin
          write_sent_q[slot] <= 1'b1;
        end
      end

      if (fill_req_valid) begin
        read_owed_q[fill_req_entry] <= 1'b1;
        read_wait_q[fill_req_entry] <= fill_earlier;
      end
      if (victim_req_valid) begin
        write_open_q[victim_req_entry] <= 1'b1;
        write_sent_q[victim_req_entry] <= 1'b0;
        write_wait_q[victim_req_entry] <= victim_earlier;
      end
      if (xfer_fire) begin
        write_open_q[xfer_entry] <= 1'b1;
        write_sent_q[xfer_entry] <= 1'b0;
        write_wait_q[xfer_entry] <= xfer_earlier;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_req_valid) begin
      read_line_q[fill_req_entry] <= fill_req_line;
    end
    if (victim_req_valid) begin
      write_line_q[victim_req_entry] <= victim_req_line;
    end
    if (xfer_fire) begin
      write_line_q[xfer_entry] <= xfer_line;
    end
  end

  // ==========================================================================
  // Order rules
  // ==========================================================================
  a_read_after_writes :
  assert property (@(posedge clk) disable iff (reset) ar_valid |-> read_wait_q[INDEX_W'(ar_id)] == '0)
  else $error("fill read of line %h issued before an earlier write of it was answered", ar_line);

  a_write_after_writes :
  assert property (@(posedge clk) disable iff (reset)
      aw_valid |-> write_wait_q[INDEX_W'(aw_id)] == '0)
  else $error("write of line %h issued before an earlier write of it was answered", aw_line);

  a_read_requested :
  assert property (@(posedge clk) disable iff (reset)
      ar_valid |-> read_owed_q[INDEX_W'(ar_id)] && read_line_q[INDEX_W'(ar_id)] == ar_line)
  else $error("fill read of line %h from slot %0d was not requested", ar_line, ar_id);

  a_write_requested :
  assert property (@(posedge clk) disable iff (reset)
      aw_valid |-> write_open_q[INDEX_W'(aw_id)] && !write_sent_q[INDEX_W'(aw_id)] &&
                   write_line_q[INDEX_W'(aw_id)] == aw_line)
  else $error("write of line %h from slot %0d was not requested", aw_line, aw_id);

  a_busy_until_response :
  assert property (@(posedge clk) disable iff (reset) (write_busy_q & ~write_busy & ~acked_q) == '0)
  else $error("write slot released without its response");

  a_busy_while_open :
  assert property (@(posedge clk) disable iff (reset) (write_open_q & ~write_busy) == '0)
  else $error("write slot not held while its write is open");

  a_response_owed :
  assert property (@(posedge clk) disable iff (reset)
      b_valid && b_ready |-> write_open_q[INDEX_W'(b_id)] && write_sent_q[INDEX_W'(b_id)])
  else $error("write response for slot %0d with no write outstanding", b_id);

endmodule
