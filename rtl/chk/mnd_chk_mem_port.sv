// ============================================================================
// mnd_chk_mem_port.sv : AXI4 master rules of a memory port
// ============================================================================

module mnd_chk_mem_port
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES  = DEF_SLICES,
    parameter int unsigned NUM_MSHRS   = DEF_MSHRS,
    parameter int unsigned WRITE_SLOTS = DEF_WSLOTS
) (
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
    input logic r_last,
    input logic b_held,
    input logic b_taken,

    // Outstanding flags and the error report
    input logic         [NUM_SLICES-1:0][  NUM_MSHRS-1:0] read_open,
    input logic         [NUM_SLICES-1:0][  NUM_MSHRS-1:0] read_second,
    input logic         [NUM_SLICES-1:0][WRITE_SLOTS-1:0] write_open,
    input mnd_mem_err_t                                   err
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
  // Reference flags over the whole ID space. A response is taken only for an
  // outstanding ID, and LAST follows the beat count, never RLAST.
  logic [IDS-1:0] read_open_q;
  logic [IDS-1:0] read_second_q;
  logic [IDS-1:0] write_open_q;
  logic           write_beat_q;

  logic           ar_fire;
  logic           aw_fire;
  logic           w_fire;
  logic           r_fire;
  logic           b_fire;
  logic           r_known;
  logic           r_second;
  logic           b_known;
  logic           r_error;
  logic           b_error;

  assign ar_fire  = m_arvalid & m_arready;
  assign aw_fire  = m_awvalid & m_awready;
  assign w_fire   = m_wvalid & m_wready;
  assign r_fire   = m_rvalid & m_rready;
  assign b_fire   = m_bvalid & m_bready;
  assign r_known  = read_open_q[m_rid];
  assign r_second = read_second_q[m_rid];
  assign b_known  = write_open_q[m_bid];
  assign r_error  = r_fire & (~r_known | (m_rlast != r_second));
  assign b_error  = b_fire & ~b_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q   <= '0;
      read_second_q <= '0;
      write_open_q  <= '0;
      write_beat_q  <= 1'b0;
    end else begin
      if (r_fire && r_known) begin
        read_second_q[m_rid] <= ~r_second;
        read_open_q[m_rid]   <= ~r_second;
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

  // What the next cycle must show for the response taken in this one
  logic               r_fire_q;
  logic               r_known_q;
  logic               r_second_q;
  logic               b_fire_q;
  logic               b_known_q;
  logic               r_error_q;
  logic               b_error_q;
  logic [SLICE_W-1:0] r_slice_q;
  logic [SLICE_W-1:0] b_slice_q;

  always_ff @(posedge clk) begin
    r_fire_q   <= rst_n & r_fire;
    r_known_q  <= r_known;
    r_second_q <= r_second;
    b_fire_q   <= rst_n & b_fire;
    b_known_q  <= b_known;
    r_error_q  <= rst_n & r_error;
    b_error_q  <= rst_n & b_error;
    r_slice_q  <= m_rid[M_ID_W-1-:SLICE_W];
    b_slice_q  <= m_bid[M_ID_W-1-:SLICE_W];
  end

  // Flags of the port against the reference, and flags that rose since the
  // last cycle without an address accepted for them
  logic [NUM_SLICES-1:0][  NUM_MSHRS-1:0] read_open_last_q;
  logic [NUM_SLICES-1:0][WRITE_SLOTS-1:0] write_open_last_q;
  logic [NUM_SLICES-1:0][  NUM_MSHRS-1:0] read_started_q;
  logic [NUM_SLICES-1:0][WRITE_SLOTS-1:0] write_started_q;
  logic                                   flags_equal;
  logic                                   flags_rose_alone;

  always_ff @(posedge clk) begin
    read_open_last_q  <= read_open;
    write_open_last_q <= write_open;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        read_started_q[slice][entry] <= ar_fire && m_arid == M_ID_W'((slice << MEM_ID_W) + entry);
      end
      for (int unsigned slot = 0; slot < WRITE_SLOTS; slot++) begin
        write_started_q[slice][slot] <= aw_fire && m_awid == M_ID_W'((slice << MEM_ID_W) + slot);
      end
    end
  end

  always_comb begin
    flags_equal      = 1'b1;
    flags_rose_alone = 1'b0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        if (read_open[slice][entry] != read_open_q[(slice<<MEM_ID_W)+entry] ||
            read_second[slice][entry] != read_second_q[(slice<<MEM_ID_W)+entry]) begin
          flags_equal = 1'b0;
        end
        if (read_open[slice][entry] && !read_open_last_q[slice][entry] &&
            !read_started_q[slice][entry]) begin
          flags_rose_alone = 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < WRITE_SLOTS; slot++) begin
        if (write_open[slice][slot] != write_open_q[(slice<<MEM_ID_W)+slot]) begin
          flags_equal = 1'b0;
        end
        if (write_open[slice][slot] && !write_open_last_q[slice][slot] &&
            !write_started_q[slice][slot]) begin
          flags_rose_alone = 1'b1;
        end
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

  a_read_id_form :
  assert property (@(posedge clk) disable iff (reset)
      m_arvalid |-> m_arid[MEM_ID_W-1:MSHR_W] == '0 &&
      int'(m_arid[M_ID_W-1-:SLICE_W]) < NUM_SLICES && int'(m_arid[MSHR_W-1:0]) < NUM_MSHRS)
  else $error("read ID %h outside the slices and MSHRs", m_arid);

  a_write_id_form :
  assert property (@(posedge clk) disable iff (reset)
      m_awvalid |-> int'(m_awid[M_ID_W-1-:SLICE_W]) < NUM_SLICES &&
      int'(m_awid[WSLOT_W-1:0]) < WRITE_SLOTS)
  else $error("write ID %h outside the slices and write slots", m_awid);

  a_read_id_unique :
  assert property (@(posedge clk) disable iff (reset) ar_fire |-> !read_open_q[m_arid])
  else $error("read ID %h reused while outstanding", m_arid);

  a_write_id_unique :
  assert property (@(posedge clk) disable iff (reset) aw_fire |-> !write_open_q[m_awid])
  else $error("write ID %h reused while outstanding", m_awid);

  a_write_last :
  assert property (@(posedge clk) disable iff (reset) w_fire |-> m_wlast == write_beat_q)
  else $error("WLAST %b on the wrong beat", m_wlast);

  a_flags_match :
  assert property (@(posedge clk) disable iff (reset) flags_equal)
  else $error("outstanding flags differ from the addresses accepted and responses taken");

  a_flag_set_by_address :
  assert property (@(posedge clk) disable iff (reset) !flags_rose_alone)
  else $error("outstanding flag set without an address accepted for it");

  a_read_passed_outstanding :
  assert property (@(posedge clk) disable iff (reset) r_fire_q |-> r_held == r_known_q)
  else $error("read beat passed %b for an ID outstanding %b", r_held, r_known_q);

  a_read_last_counted :
  assert property (@(posedge clk) disable iff (reset)
      r_fire_q && r_known_q |-> r_last == r_second_q)
  else $error("LAST %b passed on, the beat count gives %b", r_last, r_second_q);

  a_write_passed_outstanding :
  assert property (@(posedge clk) disable iff (reset) b_fire_q |-> b_held == b_known_q)
  else $error("write response passed %b for an ID outstanding %b", b_held, b_known_q);

  a_error_reported :
  assert property (@(posedge clk) disable iff (reset)
      err.valid == (r_error_q | b_error_q) && err.several == (r_error_q & b_error_q))
  else $error("error report %b, expected %b", err.valid, r_error_q | b_error_q);

  a_error_slice :
  assert property (@(posedge clk) disable iff (reset)
      err.valid |-> err.slice == (r_error_q ? r_slice_q : b_slice_q))
  else $error("error report names slice %0d", err.slice);

  c_read_dropped :
  cover property (@(posedge clk) disable iff (reset) r_fire && !r_known);

  c_read_last_differs :
  cover property (@(posedge clk) disable iff (reset) r_fire && r_known && m_rlast != r_second);

  c_write_dropped :
  cover property (@(posedge clk) disable iff (reset) b_fire && !b_known);

endmodule
