// ============================================================================
// mnd_port_adapter.sv : AXI4 requester port to line requests
// ============================================================================

module mnd_port_adapter
  import mnd_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic           clk,
    input logic           rst_n,
          mnd_cfg_if.unit cfg,

    // AXI AW channel
    input  logic [ S_ID_W-1:0] s_awid,
    input  logic [ ADDR_W-1:0] s_awaddr,
    input  logic [  LEN_W-1:0] s_awlen,
    input  logic [ SIZE_W-1:0] s_awsize,
    input  logic [BURST_W-1:0] s_awburst,
    input  logic               s_awlock,
    input  logic [        3:0] s_awcache,
    input  logic [        2:0] s_awprot,
    input  logic [  QOS_W-1:0] s_awqos,
    input  logic [ USER_W-1:0] s_awuser,
    input  logic               s_awvalid,
    output logic               s_awready,

    // AXI W channel
    input  logic [DATA_W-1:0] s_wdata,
    input  logic [STRB_W-1:0] s_wstrb,
    input  logic              s_wlast,
    input  logic              s_wvalid,
    output logic              s_wready,

    // AXI B channel
    output logic [S_ID_W-1:0] s_bid,
    output logic [       1:0] s_bresp,
    output logic              s_bvalid,
    input  logic              s_bready,

    // AXI AR channel
    input  logic [ S_ID_W-1:0] s_arid,
    input  logic [ ADDR_W-1:0] s_araddr,
    input  logic [  LEN_W-1:0] s_arlen,
    input  logic [ SIZE_W-1:0] s_arsize,
    input  logic [BURST_W-1:0] s_arburst,
    input  logic               s_arlock,
    input  logic [        3:0] s_arcache,
    input  logic [        2:0] s_arprot,
    input  logic [  QOS_W-1:0] s_arqos,
    input  logic [ USER_W-1:0] s_aruser,
    input  logic               s_arvalid,
    output logic               s_arready,

    // AXI R channel
    output logic [S_ID_W-1:0] s_rid,
    output logic [DATA_W-1:0] s_rdata,
    output logic [       1:0] s_rresp,
    output logic              s_rlast,
    output logic              s_rvalid,
    input  logic              s_rready,

    // Line requests to the router, one per latency class
    mnd_req_if.src req[NUM_CLASSES],

    // Prefetches to the router
    mnd_req_if.src pf_req,

    // Responses from the router
    mnd_rdata_if.dst rdata,
    mnd_wack_if.dst  wack,

    output logic       old_gen_busy,
    output logic [1:0] pf_gen_busy
);

  // ==========================================================================
  // Read side
  // ==========================================================================
  logic     [NUM_CLASSES-1:0] rd_valid;
  logic     [NUM_CLASSES-1:0] rd_ready;
  mnd_req_t                   rd_req          [NUM_CLASSES];
  logic                       rd_old_gen_busy;
  logic                       train_valid;
  mnd_req_t                   train_req;

  mnd_pa_read #(
      .PORT_INDEX(PORT_INDEX)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .s_arid      (s_arid),
      .s_araddr    (s_araddr),
      .s_arlen     (s_arlen),
      .s_arsize    (s_arsize),
      .s_arburst   (s_arburst),
      .s_arqos     (s_arqos),
      .s_arpart    (s_aruser[PART_ID_W-1:0]),
      .s_arvalid   (s_arvalid),
      .s_arready   (s_arready),
      .s_rid       (s_rid),
      .s_rdata     (s_rdata),
      .s_rresp     (s_rresp),
      .s_rlast     (s_rlast),
      .s_rvalid    (s_rvalid),
      .s_rready    (s_rready),
      .line_valid  (rd_valid),
      .line_ready  (rd_ready),
      .line_req    (rd_req),
      .train_valid (train_valid),
      .train_req   (train_req),
      .rsp_valid   (rdata.valid),
      .rsp_ready   (rdata.ready),
      .rsp_beat    (rdata.beat),
      .old_gen_busy(rd_old_gen_busy)
  );

  // ==========================================================================
  // Stream prefetcher
  // ==========================================================================
  mnd_pa_stream #(
      .PORT_INDEX(PORT_INDEX)
  ) u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .train_valid(train_valid),
      .train_req  (train_req),
      .pf_req     (pf_req),
      .pf_gen_busy(pf_gen_busy)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================
  logic       [NUM_CLASSES-1:0] wr_valid;
  logic       [NUM_CLASSES-1:0] wr_ready;
  mnd_req_t                     wr_req          [NUM_CLASSES];
  mnd_wdata_t                   wr_wdata        [NUM_CLASSES];
  logic                         wr_old_gen_busy;

  mnd_pa_write #(
      .PORT_INDEX(PORT_INDEX)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .s_awid      (s_awid),
      .s_awaddr    (s_awaddr),
      .s_awlen     (s_awlen),
      .s_awsize    (s_awsize),
      .s_awburst   (s_awburst),
      .s_awqos     (s_awqos),
      .s_awuser    (s_awuser),
      .s_awvalid   (s_awvalid),
      .s_awready   (s_awready),
      .s_wdata     (s_wdata),
      .s_wstrb     (s_wstrb),
      .s_wvalid    (s_wvalid),
      .s_wready    (s_wready),
      .s_bid       (s_bid),
      .s_bresp     (s_bresp),
      .s_bvalid    (s_bvalid),
      .s_bready    (s_bready),
      .line_valid  (wr_valid),
      .line_ready  (wr_ready),
      .line_req    (wr_req),
      .line_wdata  (wr_wdata),
      .ack_valid   (wack.valid),
      .ack_ready   (wack.ready),
      .ack         (wack.ack),
      .old_gen_busy(wr_old_gen_busy)
  );

  assign old_gen_busy = rd_old_gen_busy | wr_old_gen_busy;

  // ==========================================================================
  // Read and write merge per class
  // ==========================================================================
  // Reads and writes of one class take turns. A choice offered and not taken
  // is held, so the request stays stable until the router accepts it.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic hold_q;
    logic hold_write_q;
    logic last_write_q;
    logic pick_write;

    always_comb begin
      if (hold_q) begin
        pick_write = hold_write_q;
      end else if (rd_valid[c] && wr_valid[c]) begin
        pick_write = ~last_write_q;
      end else begin
        pick_write = wr_valid[c];
      end
    end

    assign req[c].valid = rd_valid[c] | wr_valid[c];
    assign req[c].req   = pick_write ? wr_req[c] : rd_req[c];
    assign req[c].wdata = pick_write ? wr_wdata[c] : '0;
    assign rd_ready[c]  = req[c].ready & ~pick_write;
    assign wr_ready[c]  = req[c].ready & pick_write;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_q       <= 1'b0;
        hold_write_q <= 1'b0;
        last_write_q <= 1'b0;
      end else begin
        hold_q       <= req[c].valid & ~req[c].ready;
        hold_write_q <= pick_write;
        if (req[c].valid && req[c].ready) begin
          last_write_q <= pick_write;
        end
      end
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================
  // Locks are served as normal accesses, and cache and protection attributes
  // do not change how a line is handled. WLAST is implied by AWLEN.
  logic unused;
  assign unused = ^{
    s_awlock,
    s_awcache,
    s_awprot,
    s_arlock,
    s_arcache,
    s_arprot,
    s_aruser[USER_W-1:PART_ID_W],
    s_wlast
  };

endmodule
