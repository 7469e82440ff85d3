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
  int unsigned                ready_percent = 80;
  int unsigned                response_percent = 80;
  int unsigned                min_latency = 5;
  int unsigned                max_latency = 40;
  bit                         hold_writes = 1'b0;

  // Faults put on the memory's side of the pins, set by the testbench. An
  // injected R beat or B is shown in place of the model's, which waits
  // behind it. flip_percent inverts RLAST on that share of the model's beats.
  bit                         inject_r = 1'b0;
  logic         [ M_ID_W-1:0] inject_rid = '0;
  logic         [ DATA_W-1:0] inject_rdata = '0;
  logic                       inject_rlast = 1'b0;
  bit                         inject_b = 1'b0;
  logic         [ M_ID_W-1:0] inject_bid = '0;
  int unsigned                flip_percent = 0;
  logic                       flip_q;
  mnd_mem_err_t               err;

  logic         [ M_ID_W-1:0] awid;
  logic         [ ADDR_W-1:0] awaddr;
  logic         [  LEN_W-1:0] awlen;
  logic         [ SIZE_W-1:0] awsize;
  logic         [BURST_W-1:0] awburst;
  logic                       awlock;
  logic         [        3:0] awcache;
  logic         [        2:0] awprot;
  logic         [  QOS_W-1:0] awqos;
  logic                       awvalid;
  logic                       awready;
  logic         [ DATA_W-1:0] wdata;
  logic         [ STRB_W-1:0] wstrb;
  logic                       wlast;
  logic                       wvalid;
  logic                       wready;
  logic         [ M_ID_W-1:0] bid;
  logic         [        1:0] bresp;
  logic                       bvalid;
  logic                       bready;
  logic         [ M_ID_W-1:0] dram_bid;
  logic         [        1:0] dram_bresp;
  logic                       dram_bvalid;
  logic                       dram_bready;
  logic         [ M_ID_W-1:0] arid;
  logic         [ ADDR_W-1:0] araddr;
  logic         [  LEN_W-1:0] arlen;
  logic         [ SIZE_W-1:0] arsize;
  logic         [BURST_W-1:0] arburst;
  logic                       arlock;
  logic         [        3:0] arcache;
  logic         [        2:0] arprot;
  logic         [  QOS_W-1:0] arqos;
  logic                       arvalid;
  logic                       arready;
  logic         [ M_ID_W-1:0] rid;
  logic         [ DATA_W-1:0] rdata;
  logic         [        1:0] rresp;
  logic                       rlast;
  logic                       rvalid;
  logic                       rready;
  logic         [ M_ID_W-1:0] dram_rid;
  logic         [ DATA_W-1:0] dram_rdata;
  logic         [        1:0] dram_rresp;
  logic                       dram_rlast;
  logic                       dram_rvalid;
  logic                       dram_rready;

  // A flip is drawn only while no beat is shown or one is taken, so RLAST
  // holds while a beat waits.
  always @(posedge clk) begin
    if (!rst_n) begin
      flip_q <= 1'b0;
    end else if (!rvalid || rready) begin
      flip_q <= ($urandom_range(99) < flip_percent);
    end
  end

  assign rvalid      = inject_r | dram_rvalid;
  assign rid         = inject_r ? inject_rid : dram_rid;
  assign rdata       = inject_r ? inject_rdata : dram_rdata;
  assign rresp       = inject_r ? 2'b00 : dram_rresp;
  assign rlast       = inject_r ? inject_rlast : dram_rlast ^ flip_q;
  assign dram_rready = rready & ~inject_r;
  assign bvalid      = inject_b | dram_bvalid;
  assign bid         = inject_b ? inject_bid : dram_bid;
  assign bresp       = inject_b ? 2'b00 : dram_bresp;
  assign dram_bready = bready & ~inject_b;

  mnd_mem_port u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .mem      (mem),
      .err      (err),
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
      .bid             (dram_bid),
      .bresp           (dram_bresp),
      .bvalid          (dram_bvalid),
      .bready          (dram_bready),
      .arid            (arid),
      .araddr          (araddr),
      .arlen           (arlen),
      .arsize          (arsize),
      .arburst         (arburst),
      .arvalid         (arvalid),
      .arready         (arready),
      .rid             (dram_rid),
      .rdata           (dram_rdata),
      .rresp           (dram_rresp),
      .rlast           (dram_rlast),
      .rvalid          (dram_rvalid),
      .rready          (dram_rready)
  );

endmodule
