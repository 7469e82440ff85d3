// ============================================================================
// mnd_chk_mem_port.sv : AXI4 master rules of a memory port
// ============================================================================

module mnd_chk_mem_port
  import mnd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ M_ID_W-1:0] m_awid,
    input logic [ ADDR_W-1:0] m_awaddr,
    input logic [  LEN_W-1:0] m_awlen,
    input logic [ SIZE_W-1:0] m_awsize,
    input logic [BURST_W-1:0] m_awburst,
    input logic [        3:0] m_awcache,
    input logic               m_awvalid,
    input logic               m_awready,
    input logic [ DATA_W-1:0] m_wdata,
    input logic [ STRB_W-1:0] m_wstrb,
    input logic               m_wlast,
    input logic               m_wvalid,
    input logic               m_wready,
    input logic [ M_ID_W-1:0] m_bid,
    input logic               m_bvalid,
    input logic               m_bready,
    input logic [ M_ID_W-1:0] m_arid,
    input logic [ ADDR_W-1:0] m_araddr,
    input logic [  LEN_W-1:0] m_arlen,
    input logic [ SIZE_W-1:0] m_arsize,
    input logic [BURST_W-1:0] m_arburst,
    input logic [        3:0] m_arcache,
    input logic               m_arvalid,
    input logic               m_arready,
    input logic [ M_ID_W-1:0] m_rid,
    input logic               m_rlast,
    input logic               m_rvalid,
    input logic               m_rready,

    // Response registers toward the crossbar
    input logic r_held,
    input logic r_taken,
    input logic b_held,
    input logic b_taken
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  localparam int unsigned IDS = 1 << M_ID_W;
  localparam int unsigned AR_W = M_ID_W + ADDR_W + LEN_W + SIZE_W + BURST_W + 4;
  localparam int unsigned AW_W = AR_W;
  localparam int unsigned W_W = DATA_W + STRB_W + 1;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  mnd_chk_valid_ready #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_arvalid),
      .ready  (m_arready),
      .payload({m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arcache})
  );

  mnd_chk_valid_ready #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_awvalid),
      .ready  (m_awready),
      .payload({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awcache})
  );

  mnd_chk_valid_ready #(
      .WIDTH(W_W)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_wvalid),
      .ready  (m_wready),
      .payload({m_wdata, m_wstrb, m_wlast})
  );

  // ==========================================================================
  // Outstanding IDs
  // ==========================================================================
  logic [IDS-1:0] read_open_q;
  logic [IDS-1:0] read_second_q;
  logic [IDS-1:0] write_open_q;
  logic           write_beat_q;

  logic           ar_fire;
  logic           aw_fire;
  logic           w_fire;
  logic           r_fire;
  logic           b_fire;

  assign ar_fire = m_arvalid & m_arready;
  assign aw_fire = m_awvalid & m_awready;
  assign w_fire  = m_wvalid & m_wready;
  assign r_fire  = m_rvalid & m_rready;
  assign b_fire  = m_bvalid & m_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q   <= '0;
      read_second_q <= '0;
      write_open_q  <= '0;
      write_beat_q  <= 1'b0;
    end else begin
      if (r_fire) begin
        read_second_q[m_rid] <= ~m_rlast;
        if (m_rlast) begin
          read_open_q[m_rid] <= 1'b0;
        end
      end
      if (ar_fire) begin
        read_open_q[m_arid]   <= 1'b1;
        read_second_q[m_arid] <= 1'b0;
      end
      if (b_fire) begin
        write_open_q[m_bid] <= 1'b0;
      end
      if (aw_fire) begin
        write_open_q[m_awid] <= 1'b1;
      end
      if (w_fire) begin
        write_beat_q <= ~m_wlast;
      end
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_arvalid && !m_awvalid && !m_wvalid)
  else $error("memory port drives a valid in reset");

  a_rready_cause :
  assert property (@(posedge clk) disable iff (reset) rst_n && !m_rready |-> r_held && !r_taken)
  else $error("RREADY low while the read data register is free");

  a_bready_cause :
  assert property (@(posedge clk) disable iff (reset) rst_n && !m_bready |-> b_held && !b_taken)
  else $error("BREADY low while the write response register is free");

  a_line_read :
  assert property (@(posedge clk) disable iff (reset)
      m_arvalid |-> m_arlen == LEN_W'(BEATS - 1) && m_arsize == SIZE_W'($clog2(
      STRB_W
  )) && m_arburst == BURST_INCR && m_araddr[LINE_OFFSET_W-1:0] == '0 && m_arcache == 4'b0011)
  else $error("read address %h is not one whole line", m_araddr);

  a_line_write :
  assert property (@(posedge clk) disable iff (reset)
      m_awvalid |-> m_awlen == LEN_W'(BEATS - 1) && m_awsize == SIZE_W'($clog2(
      STRB_W
  )) && m_awburst == BURST_INCR && m_awaddr[LINE_OFFSET_W-1:0] == '0 && m_awcache == 4'b0011)
  else $error("write address %h is not one whole line", m_awaddr);

  a_read_id_unique :
  assert property (@(posedge clk) disable iff (reset) ar_fire |-> !read_open_q[m_arid])
  else $error("read ID %h reused while outstanding", m_arid);

  a_write_id_unique :
  assert property (@(posedge clk) disable iff (reset) aw_fire |-> !write_open_q[m_awid])
  else $error("write ID %h reused while outstanding", m_awid);

  a_read_data_expected :
  assert property (@(posedge clk) disable iff (reset) r_fire |-> read_open_q[m_rid])
  else $error("read data for ID %h with no read outstanding", m_rid);

  a_read_last :
  assert property (@(posedge clk) disable iff (reset) r_fire |-> m_rlast == read_second_q[m_rid])
  else $error("RLAST %b on the wrong beat of ID %h", m_rlast, m_rid);

  a_write_response_expected :
  assert property (@(posedge clk) disable iff (reset) b_fire |-> write_open_q[m_bid])
  else $error("write response for ID %h with no write outstanding", m_bid);

  a_write_last :
  assert property (@(posedge clk) disable iff (reset) w_fire |-> m_wlast == write_beat_q)
  else $error("WLAST %b on the wrong beat", m_wlast);

endmodule
