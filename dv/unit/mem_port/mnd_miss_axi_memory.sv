// ============================================================================
// mnd_miss_axi_memory.sv : memory port with its AXI memory model
// ============================================================================

module mnd_miss_axi_memory
  import mnd_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0,
    parameter int unsigned MEM_BITS   = 0
) (
    input logic clk,
    input logic rst_n,

    mnd_mem_if.slave mem
);

  // Behaviour, set by the testbench
  int unsigned               ready_percent = 80;
  int unsigned               response_percent = 80;
  int unsigned               min_latency = 5;
  int unsigned               max_latency = 40;
  bit                        hold_writes = 1'b0;

  logic        [ M_ID_W-1:0] awid;
  logic        [ ADDR_W-1:0] awaddr;
  logic        [  LEN_W-1:0] awlen;
  logic        [ SIZE_W-1:0] awsize;
  logic        [BURST_W-1:0] awburst;
  logic                      awlock;
  logic        [        3:0] awcache;
  logic        [        2:0] awprot;
  logic        [  QOS_W-1:0] awqos;
  logic                      awvalid;
  logic                      awready;
  logic        [ DATA_W-1:0] wdata;
  logic        [ STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic        [ M_ID_W-1:0] bid;
  logic        [        1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic        [ M_ID_W-1:0] arid;
  logic        [ ADDR_W-1:0] araddr;
  logic        [  LEN_W-1:0] arlen;
  logic        [ SIZE_W-1:0] arsize;
  logic        [BURST_W-1:0] arburst;
  logic                      arlock;
  logic        [        3:0] arcache;
  logic        [        2:0] arprot;
  logic        [  QOS_W-1:0] arqos;
  logic                      arvalid;
  logic                      arready;
  logic        [ M_ID_W-1:0] rid;
  logic        [ DATA_W-1:0] rdata;
  logic        [        1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;

  mnd_mem_port u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .mem      (mem),
      .m_awid   (awid),
      .m_awaddr (awaddr),
      .m_awlen  (awlen),
      .m_awsize (awsize),
      .m_awburst(awburst),
      .m_awlock (awlock),
      .m_awcache(awcache),
      .m_awprot (awprot),
      .m_awqos  (awqos),
      .m_awvalid(awvalid),
      .m_awready(awready),
      .m_wdata  (wdata),
      .m_wstrb  (wstrb),
      .m_wlast  (wlast),
      .m_wvalid (wvalid),
      .m_wready (wready),
      .m_bid    (bid),
      .m_bresp  (bresp),
      .m_bvalid (bvalid),
      .m_bready (bready),
      .m_arid   (arid),
      .m_araddr (araddr),
      .m_arlen  (arlen),
      .m_arsize (arsize),
      .m_arburst(arburst),
      .m_arlock (arlock),
      .m_arcache(arcache),
      .m_arprot (arprot),
      .m_arqos  (arqos),
      .m_arvalid(arvalid),
      .m_arready(arready),
      .m_rid    (rid),
      .m_rdata  (rdata),
      .m_rresp  (rresp),
      .m_rlast  (rlast),
      .m_rvalid (rvalid),
      .m_rready (rready)
  );

  mnd_miss_dram #(
      .PORT_INDEX(PORT_INDEX),
      .MEM_BITS  (MEM_BITS)
  ) u_dram (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready_percent   (ready_percent),
      .response_percent(response_percent),
      .min_latency     (min_latency),
      .max_latency     (max_latency),
      .hold_writes     (hold_writes),
      .awid            (awid),
      .awaddr          (awaddr),
      .awlen           (awlen),
      .awsize          (awsize),
      .awburst         (awburst),
      .awvalid         (awvalid),
      .awready         (awready),
      .wdata           (wdata),
      .wstrb           (wstrb),
      .wlast           (wlast),
      .wvalid          (wvalid),
      .wready          (wready),
      .bid             (bid),
      .bresp           (bresp),
      .bvalid          (bvalid),
      .bready          (bready),
      .arid            (arid),
      .araddr          (araddr),
      .arlen           (arlen),
      .arsize          (arsize),
      .arburst         (arburst),
      .arvalid         (arvalid),
      .arready         (arready),
      .rid             (rid),
      .rdata           (rdata),
      .rresp           (rresp),
      .rlast           (rlast),
      .rvalid          (rvalid),
      .rready          (rready)
  );

endmodule
