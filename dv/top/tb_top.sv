// ============================================================================
// tb_top.sv : top-level testbench of the cache with reference model
// ============================================================================

module tb_top
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
  import mnd_ref_model_pkg::*;
#(
    parameter int NUM_PORTS     = DEF_PORTS,
    parameter int NUM_SLICES    = DEF_SLICES,
    parameter int NUM_MEM_PORTS = DEF_MEM_PORTS,
    parameter int NUM_SETS      = DEF_SETS,
    parameter int NUM_WAYS      = DEF_WAYS,
    parameter int NUM_MSHRS     = DEF_MSHRS
);

  timeunit 1ns; timeprecision 1ps;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  localparam realtime HALF_PERIOD = 1.302ns;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Top-level signals
  // ==========================================================================

  logic [    NUM_PORTS-1:0][ S_ID_W-1:0] s_awid;
  logic [    NUM_PORTS-1:0][ ADDR_W-1:0] s_awaddr;
  logic [    NUM_PORTS-1:0][  LEN_W-1:0] s_awlen;
  logic [    NUM_PORTS-1:0][ SIZE_W-1:0] s_awsize;
  logic [    NUM_PORTS-1:0][BURST_W-1:0] s_awburst;
  logic [    NUM_PORTS-1:0]              s_awlock;
  logic [    NUM_PORTS-1:0][        3:0] s_awcache;
  logic [    NUM_PORTS-1:0][        2:0] s_awprot;
  logic [    NUM_PORTS-1:0][  QOS_W-1:0] s_awqos;
  logic [    NUM_PORTS-1:0][ USER_W-1:0] s_awuser;
  logic [    NUM_PORTS-1:0]              s_awvalid;
  logic [    NUM_PORTS-1:0]              s_awready;
  logic [    NUM_PORTS-1:0][ DATA_W-1:0] s_wdata;
  logic [    NUM_PORTS-1:0][ STRB_W-1:0] s_wstrb;
  logic [    NUM_PORTS-1:0]              s_wlast;
  logic [    NUM_PORTS-1:0]              s_wvalid;
  logic [    NUM_PORTS-1:0]              s_wready;
  logic [    NUM_PORTS-1:0][ S_ID_W-1:0] s_bid;
  logic [    NUM_PORTS-1:0][        1:0] s_bresp;
  logic [    NUM_PORTS-1:0]              s_bvalid;
  logic [    NUM_PORTS-1:0]              s_bready;
  logic [    NUM_PORTS-1:0][ S_ID_W-1:0] s_arid;
  logic [    NUM_PORTS-1:0][ ADDR_W-1:0] s_araddr;
  logic [    NUM_PORTS-1:0][  LEN_W-1:0] s_arlen;
  logic [    NUM_PORTS-1:0][ SIZE_W-1:0] s_arsize;
  logic [    NUM_PORTS-1:0][BURST_W-1:0] s_arburst;
  logic [    NUM_PORTS-1:0]              s_arlock;
  logic [    NUM_PORTS-1:0][        3:0] s_arcache;
  logic [    NUM_PORTS-1:0][        2:0] s_arprot;
  logic [    NUM_PORTS-1:0][  QOS_W-1:0] s_arqos;
  logic [    NUM_PORTS-1:0][ USER_W-1:0] s_aruser;
  logic [    NUM_PORTS-1:0]              s_arvalid;
  logic [    NUM_PORTS-1:0]              s_arready;
  logic [    NUM_PORTS-1:0][ S_ID_W-1:0] s_rid;
  logic [    NUM_PORTS-1:0][ DATA_W-1:0] s_rdata;
  logic [    NUM_PORTS-1:0][        1:0] s_rresp;
  logic [    NUM_PORTS-1:0]              s_rlast;
  logic [    NUM_PORTS-1:0]              s_rvalid;
  logic [    NUM_PORTS-1:0]              s_rready;

  logic [NUM_MEM_PORTS-1:0][ M_ID_W-1:0] m_awid;
  logic [NUM_MEM_PORTS-1:0][ ADDR_W-1:0] m_awaddr;
  logic [NUM_MEM_PORTS-1:0][  LEN_W-1:0] m_awlen;
  logic [NUM_MEM_PORTS-1:0][ SIZE_W-1:0] m_awsize;
  logic [NUM_MEM_PORTS-1:0][BURST_W-1:0] m_awburst;
  logic [NUM_MEM_PORTS-1:0]              m_awlock;
  logic [NUM_MEM_PORTS-1:0][        3:0] m_awcache;
  logic [NUM_MEM_PORTS-1:0][        2:0] m_awprot;
  logic [NUM_MEM_PORTS-1:0][  QOS_W-1:0] m_awqos;
  logic [NUM_MEM_PORTS-1:0]              m_awvalid;
  logic [NUM_MEM_PORTS-1:0]              m_awready;
  logic [NUM_MEM_PORTS-1:0][ DATA_W-1:0] m_wdata;
  logic [NUM_MEM_PORTS-1:0][ STRB_W-1:0] m_wstrb;
  logic [NUM_MEM_PORTS-1:0]              m_wlast;
  logic [NUM_MEM_PORTS-1:0]              m_wvalid;
  logic [NUM_MEM_PORTS-1:0]              m_wready;
  logic [NUM_MEM_PORTS-1:0][ M_ID_W-1:0] m_bid;
  logic [NUM_MEM_PORTS-1:0][        1:0] m_bresp;
  logic [NUM_MEM_PORTS-1:0]              m_bvalid;
  logic [NUM_MEM_PORTS-1:0]              m_bready;
  logic [NUM_MEM_PORTS-1:0][ M_ID_W-1:0] m_arid;
  logic [NUM_MEM_PORTS-1:0][ ADDR_W-1:0] m_araddr;
  logic [NUM_MEM_PORTS-1:0][  LEN_W-1:0] m_arlen;
  logic [NUM_MEM_PORTS-1:0][ SIZE_W-1:0] m_arsize;
  logic [NUM_MEM_PORTS-1:0][BURST_W-1:0] m_arburst;
  logic [NUM_MEM_PORTS-1:0]              m_arlock;
  logic [NUM_MEM_PORTS-1:0][        3:0] m_arcache;
  logic [NUM_MEM_PORTS-1:0][        2:0] m_arprot;
  logic [NUM_MEM_PORTS-1:0][  QOS_W-1:0] m_arqos;
  logic [NUM_MEM_PORTS-1:0]              m_arvalid;
  logic [NUM_MEM_PORTS-1:0]              m_arready;
  logic [NUM_MEM_PORTS-1:0][ M_ID_W-1:0] m_rid;
  logic [NUM_MEM_PORTS-1:0][ DATA_W-1:0] m_rdata;
  logic [NUM_MEM_PORTS-1:0][        1:0] m_rresp;
  logic [NUM_MEM_PORTS-1:0]              m_rlast;
  logic [NUM_MEM_PORTS-1:0]              m_rvalid;
  logic [NUM_MEM_PORTS-1:0]              m_rready;

  logic [   APB_ADDR_W-1:0]              paddr;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic [   APB_DATA_W-1:0]              pwdata;
  logic [              3:0]              pstrb;
  logic [              2:0]              pprot;
  logic [   APB_DATA_W-1:0]              prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic                                  irq;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  // A netlist is built for one set of parameters and takes none, and its
  // ports carry the names of the signals below
`ifdef MND_NETLIST
  mnd_llc dut (.*);
`else
  mnd_llc #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS),
      .NUM_SETS     (NUM_SETS),
      .NUM_WAYS     (NUM_WAYS),
      .NUM_MSHRS    (NUM_MSHRS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_awid   (s_awid),
      .s_awaddr (s_awaddr),
      .s_awlen  (s_awlen),
      .s_awsize (s_awsize),
      .s_awburst(s_awburst),
      .s_awlock (s_awlock),
      .s_awcache(s_awcache),
      .s_awprot (s_awprot),
      .s_awqos  (s_awqos),
      .s_awuser (s_awuser),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_wdata  (s_wdata),
      .s_wstrb  (s_wstrb),
      .s_wlast  (s_wlast),
      .s_wvalid (s_wvalid),
      .s_wready (s_wready),
      .s_bid    (s_bid),
      .s_bresp  (s_bresp),
      .s_bvalid (s_bvalid),
      .s_bready (s_bready),
      .s_arid   (s_arid),
      .s_araddr (s_araddr),
      .s_arlen  (s_arlen),
      .s_arsize (s_arsize),
      .s_arburst(s_arburst),
      .s_arlock (s_arlock),
      .s_arcache(s_arcache),
      .s_arprot (s_arprot),
      .s_arqos  (s_arqos),
      .s_aruser (s_aruser),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_rid    (s_rid),
      .s_rdata  (s_rdata),
      .s_rresp  (s_rresp),
      .s_rlast  (s_rlast),
      .s_rvalid (s_rvalid),
      .s_rready (s_rready),
      .m_awid   (m_awid),
      .m_awaddr (m_awaddr),
      .m_awlen  (m_awlen),
      .m_awsize (m_awsize),
      .m_awburst(m_awburst),
      .m_awlock (m_awlock),
      .m_awcache(m_awcache),
      .m_awprot (m_awprot),
      .m_awqos  (m_awqos),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .m_wvalid (m_wvalid),
      .m_wready (m_wready),
      .m_bid    (m_bid),
      .m_bresp  (m_bresp),
      .m_bvalid (m_bvalid),
      .m_bready (m_bready),
      .m_arid   (m_arid),
      .m_araddr (m_araddr),
      .m_arlen  (m_arlen),
      .m_arsize (m_arsize),
      .m_arburst(m_arburst),
      .m_arlock (m_arlock),
      .m_arcache(m_arcache),
      .m_arprot (m_arprot),
      .m_arqos  (m_arqos),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_rid    (m_rid),
      .m_rdata  (m_rdata),
      .m_rresp  (m_rresp),
      .m_rlast  (m_rlast),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq)
  );
`endif

  // ==========================================================================
  // Requester and memory models
  // ==========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : port_gen
    mnd_axi_master_bfm #(
        .PORT_INDEX(p)
    ) u_master (
        .clk    (clk),
        .rst_n  (rst_n),
        .awid   (s_awid[p]),
        .awaddr (s_awaddr[p]),
        .awlen  (s_awlen[p]),
        .awsize (s_awsize[p]),
        .awburst(s_awburst[p]),
        .awlock (s_awlock[p]),
        .awcache(s_awcache[p]),
        .awprot (s_awprot[p]),
        .awqos  (s_awqos[p]),
        .awuser (s_awuser[p]),
        .awvalid(s_awvalid[p]),
        .awready(s_awready[p]),
        .wdata  (s_wdata[p]),
        .wstrb  (s_wstrb[p]),
        .wlast  (s_wlast[p]),
        .wvalid (s_wvalid[p]),
        .wready (s_wready[p]),
        .bid    (s_bid[p]),
        .bresp  (s_bresp[p]),
        .bvalid (s_bvalid[p]),
        .bready (s_bready[p]),
        .arid   (s_arid[p]),
        .araddr (s_araddr[p]),
        .arlen  (s_arlen[p]),
        .arsize (s_arsize[p]),
        .arburst(s_arburst[p]),
        .arlock (s_arlock[p]),
        .arcache(s_arcache[p]),
        .arprot (s_arprot[p]),
        .arqos  (s_arqos[p]),
        .aruser (s_aruser[p]),
        .arvalid(s_arvalid[p]),
        .arready(s_arready[p]),
        .rid    (s_rid[p]),
        .rdata  (s_rdata[p]),
        .rresp  (s_rresp[p]),
        .rlast  (s_rlast[p]),
        .rvalid (s_rvalid[p]),
        .rready (s_rready[p])
    );
  end

  for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : memory_gen
    mnd_axi_mem_model #(
        .PORT_INDEX   (m),
        .NUM_MEM_PORTS(NUM_MEM_PORTS),
        .ID_W         (M_ID_W),
        .STRICT       (1'b1)
    ) u_memory (
        .clk    (clk),
        .rst_n  (rst_n),
        .awid   (m_awid[m]),
        .awaddr (m_awaddr[m]),
        .awlen  (m_awlen[m]),
        .awsize (m_awsize[m]),
        .awburst(m_awburst[m]),
        .awlock (m_awlock[m]),
        .awcache(m_awcache[m]),
        .awprot (m_awprot[m]),
        .awqos  (m_awqos[m]),
        .awvalid(m_awvalid[m]),
        .awready(m_awready[m]),
        .wdata  (m_wdata[m]),
        .wstrb  (m_wstrb[m]),
        .wlast  (m_wlast[m]),
        .wvalid (m_wvalid[m]),
        .wready (m_wready[m]),
        .bid    (m_bid[m]),
        .bresp  (m_bresp[m]),
        .bvalid (m_bvalid[m]),
        .bready (m_bready[m]),
        .arid   (m_arid[m]),
        .araddr (m_araddr[m]),
        .arlen  (m_arlen[m]),
        .arsize (m_arsize[m]),
        .arburst(m_arburst[m]),
        .arlock (m_arlock[m]),
        .arcache(m_arcache[m]),
        .arprot (m_arprot[m]),
        .arqos  (m_arqos[m]),
        .arvalid(m_arvalid[m]),
        .arready(m_arready[m]),
        .rid    (m_rid[m]),
        .rdata  (m_rdata[m]),
        .rresp  (m_rresp[m]),
        .rlast  (m_rlast[m]),
        .rvalid (m_rvalid[m]),
        .rready (m_rready[m])
    );
  end

  mnd_apb_master_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // Beats the memory models make up, which the reference model skips, and
  // the injected responses for the cover points
  logic mem_r_stray      [NUM_MEM_PORTS];
  int   mem_r_injected   [NUM_MEM_PORTS];
  int   mem_b_injected   [NUM_MEM_PORTS];
  logic         mem_resp_report[NUM_MEM_PORTS];
  mnd_mem_err_t mem_err_tap    [NUM_MEM_PORTS];

  for (genvar m = 0; m < NUM_MEM_PORTS; m++) begin : inject_tap_gen
    assign mem_r_stray[m]     = memory_gen[m].u_memory.r_unowned;
    assign mem_r_injected[m]  = memory_gen[m].u_memory.r_inject_accepted;
    assign mem_b_injected[m]  = memory_gen[m].u_memory.b_inject_accepted;
    assign mem_resp_report[m] = mem_err_tap[m].valid;
`ifdef MND_NETLIST
    assign mem_err_tap[m]     = '0;
`else
    assign mem_err_tap[m]     = dut.mem_err[m];
`endif
  end

  // ==========================================================================
  // Serialization taps
  // ==========================================================================

  logic     ser_valid[NUM_SLICES];
  mnd_ser_t ser_rec  [NUM_SLICES];

  // A netlist has no serialization record, so the model then orders line
  // requests at the ports
  for (genvar s = 0; s < NUM_SLICES; s++) begin : ser_gen
`ifdef MND_NETLIST
    assign ser_valid[s] = 1'b0;
    assign ser_rec[s]   = '0;
`else
    assign ser_valid[s] = dut.slice_gen[s].u_slice.ser.valid;
    assign ser_rec[s]   = dut.slice_gen[s].u_slice.ser.rec;
`endif
  end

  // Life of read-miss MSHRs, summed by the MSHR checker of each slice
  longint unsigned read_life_sum  [NUM_SLICES];
  longint unsigned read_life_count[NUM_SLICES];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : life_gen
`ifdef MND_NETLIST
    assign read_life_sum[s]   = 0;
    assign read_life_count[s] = 0;
`else
    assign read_life_sum[s]   = dut.slice_gen[s].u_slice.u_chk_mshr.read_life_sum_q;
    assign read_life_count[s] = dut.slice_gen[s].u_slice.u_chk_mshr.read_life_count_q;
`endif
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic           request_valid[NUM_SLICES];
  mnd_req_t       request      [NUM_SLICES];
  logic           request_prefetch[NUM_SLICES];
  logic           decide_valid [NUM_SLICES];
  logic           decide_replay[NUM_SLICES];
  logic           decide_park  [NUM_SLICES];
  logic           decide_mshr  [NUM_SLICES];
  mnd_count_evt_t count_event  [NUM_SLICES];
  mnd_err_evt_t   error_event  [NUM_SLICES];
  mnd_err_sum_t   error_summary[NUM_SLICES];
  mnd_pf_evt_t    pf_event     [NUM_SLICES];
  mnd_pf_evt_t    pf_timeout   [NUM_SLICES];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : cover_tap_gen
`ifdef MND_NETLIST
    assign request_valid[s] = 1'b0;
    assign request[s]       = '0;
    assign request_prefetch[s] = 1'b0;
    assign decide_valid[s]  = 1'b0;
    assign decide_replay[s] = 1'b0;
    assign decide_park[s]   = 1'b0;
    assign decide_mshr[s]   = 1'b0;
    assign count_event[s]   = '0;
    assign error_event[s]   = '0;
    assign error_summary[s] = '0;
    assign pf_event[s]      = '0;
    assign pf_timeout[s]    = '0;
`else
    assign request_valid[s] = dut.slice_req[s].valid;
    assign request[s]       = dut.slice_req[s].req;
    assign request_prefetch[s] = dut.slice_req[s].prefetch;
    assign decide_valid[s]  = dut.slice_gen[s].u_slice.sched_pipe.decide_valid;
    assign decide_replay[s] = dut.slice_gen[s].u_slice.sched_pipe.decide_replay;
    assign decide_park[s]   = dut.slice_gen[s].u_slice.sched_pipe.decide_park;
    assign decide_mshr[s]   = dut.slice_gen[s].u_slice.sched_pipe.decide_park_mshr;
    assign count_event[s]   = dut.slice_evt[s].count;
    assign error_event[s]   = dut.slice_evt[s].err;
    assign error_summary[s] = dut.slice_evt[s].err_sum;
    assign pf_event[s]      = dut.slice_evt[s].pf;
    assign pf_timeout[s]    = dut.slice_evt[s].pf_timeout;
`endif
  end

  // Issues and drops of each port's prefetches in the router
  mnd_pf_evt_t router_pf_issue[NUM_PORTS];
  mnd_pf_evt_t router_pf_drop [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : router_tap_gen
`ifdef MND_NETLIST
    assign router_pf_issue[p] = '0;
    assign router_pf_drop[p]  = '0;
`else
    assign router_pf_issue[p] = dut.router_pf_issue[p];
    assign router_pf_drop[p]  = dut.router_pf_drop[p];
`endif
  end

  // Cover points and their checks start once the block's own reset has
  // ended.  After a short pulse its registers still hold old or random values
  // for RESET_STAGES edges after rst_n rises.
  logic block_active;

  tb_cover #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS)
  ) u_cover (
      .clk          (clk),
      .rst_n        (block_active),
      .arvalid      (s_arvalid),
      .arready      (s_arready),
      .arburst      (s_arburst),
      .awvalid      (s_awvalid),
      .awready      (s_awready),
      .awburst      (s_awburst),
      .rvalid       (s_rvalid),
      .rready       (s_rready),
      .rresp        (s_rresp),
      .apb_write    (psel && penable && pready && pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .ser_valid    (ser_valid),
      .ser_rec      (ser_rec),
      .request_valid(request_valid),
      .request      (request),
      .decide_valid (decide_valid),
      .decide_replay(decide_replay),
      .decide_park  (decide_park),
      .decide_mshr  (decide_mshr),
      .count_event  (count_event),
      .error_event  (error_event),
      .error_summary(error_summary),
      .pf_event     (pf_event),
      .pf_timeout   (pf_timeout),
      .router_drop  (router_pf_drop),
      .r_injected   (mem_r_injected),
      .b_injected   (mem_b_injected),
      .mem_resp     (mem_resp_report)
  );

  // ==========================================================================
  // Reference model and monitors
  // ==========================================================================

  mnd_ref_model model;
  int unsigned  latency_max_configured;
  longint       last_activity;
  longint       last_record = 0;
  bit           monitors_on;

  initial begin
    model = new(NUM_PORTS, NUM_SLICES, NUM_MEM_PORTS, NUM_SETS);
    monitors_on = 1'b1;
    last_activity = 0;
`ifdef MND_NETLIST
    model.order_at_ports = 1'b1;
`endif
  end

  // Serialization first, then the AXI channels in address, data, response
  // order, so a W beat sampled with its own AW finds it.
  always @(posedge clk) begin
    if (rst_n && monitors_on) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (ser_valid[s] === 1'b1) begin
          model.ser(s, ser_rec[s], cycle);
          last_activity = cycle;
          last_record   = cycle;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_arvalid[p] && s_arready[p] === 1'b1) begin
          model.ar_accept(p, s_arid[p], s_araddr[p], int'(s_arlen[p]), int'(s_arsize[p]),
                          int'(s_arburst[p]), s_aruser[p], s_arqos[p], cycle);
        end
        if (s_awvalid[p] && s_awready[p] === 1'b1) begin
          model.aw_accept(p, s_awid[p], s_awaddr[p], int'(s_awlen[p]), int'(s_awsize[p]),
                          int'(s_awburst[p]), s_awuser[p], s_awqos[p], cycle);
        end
        if (s_wvalid[p] && s_wready[p] === 1'b1) begin
          model.w_beat(p, s_wdata[p], s_wstrb[p], s_wlast[p], cycle);
        end
        if (s_rvalid[p] === 1'b1 && s_rready[p]) begin
          model.r_beat(p, s_rid[p], s_rdata[p], mnd_resp_e'(s_rresp[p]), s_rlast[p], cycle);
          last_activity = cycle;
        end
        if (s_bvalid[p] === 1'b1 && s_bready[p]) begin
          model.b_resp(p, s_bid[p], mnd_resp_e'(s_bresp[p]), cycle);
          last_activity = cycle;
        end
        if (s_rvalid[p] === 1'b1 && !s_rready[p]) model.backpressure[p]++;
        if (s_bvalid[p] === 1'b1 && !s_bready[p]) model.backpressure[p]++;
      end
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (m_rvalid[m] === 1'b1 && m_rready[m] === 1'b1 && !mem_r_stray[m]) begin
          model.memory_read_beat(m, m_rid[m], mnd_resp_e'(m_rresp[m]), cycle);
        end
        if (m_arvalid[m] === 1'b1 && m_arready[m]) begin
          model.memory_read(m, m_arid[m], line_of(m_araddr[m]));
        end
      end
      if (cycle % 64 == 0) model.check_progress(cycle);
      if (model.open_count() == 0) last_activity = cycle;
    end
  end

  // A hang shows as no serialization record and no response for a whole
  // request bound while transactions are open
  always @(posedge clk) begin
    if (rst_n && monitors_on && cycle - last_activity > model.bound + model.extra_bound) begin
      tb_error($sformatf(
               "no progress for %0d cycles with %0d transactions open",
               cycle - last_activity,
               model.open_count()
               ));
      model.report_open(16);
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        $display("  memory port %0d: %0d reads and %0d writes outstanding, stall=%0b", m,
                 get_memory(m).outstanding_reads, get_memory(m).outstanding_writes, get_memory(m
                 ).stall);
      end
      $display("TEST FAILED: hang");
      $finish;
    end
  end

  // ==========================================================================
  // Register snoop
  // ==========================================================================

  // The line model takes partition settings, PART_EN and epoch boundaries
  // from the APB writes the block accepted, in the cycle of their access
  // phase, so no test has to repeat them to the model
  int unsigned register_image[int unsigned];

  function automatic int unsigned merge_register(int unsigned address, int unsigned reset_value,
                                                 int unsigned data, logic [3:0] strobes);
    int unsigned value = register_image.exists(address) ? register_image[address] : reset_value;
    for (int b = 0; b < 4; b++) if (strobes[b]) value[b*8+:8] = data[b*8+:8];
    register_image[address] = value;
    return value;
  endfunction

  function automatic void snoop_register_write(int unsigned address, int unsigned data,
                                               logic [3:0] strobes);
    int unsigned part_base = regs("MND_PART_BASE");
    int unsigned part_stride = regs("MND_PART_STRIDE");
    if (address == regs("MND_CTRL")) begin
      int unsigned value = merge_register(address, 0, data, strobes);
      bit enable = (value & regs("MND_CTRL_PART_EN")) != 0;
      if (enable != model.lines.part_en) model.lines.write_part_en(enable, cycle);
    end else if (address == regs("MND_EPOCH_ADVANCE")) begin
      if (strobes[0] && data[7:0] != 0) model.lines.epoch_boundary(data[7:0], cycle);
    end else if (address == regs("MND_COMMIT")) begin
      if (strobes[0]) model.lines.write_commit(data[7:0]);
    end else if (address >= part_base && address < part_base + NUM_PARTS * part_stride) begin
      int part = int'((address - part_base) / part_stride);
      int unsigned offset = (address - part_base) % part_stride;
      if (offset == regs("MND_PART_WAY_MASK")) begin
        model.lines.write_way_mask(part, merge_register(address, regs("MND_PART_WAY_MASK_RESET"),
                                                        data, strobes));
      end else if (offset == regs("MND_PART_POLICY")) begin
        model.lines.write_policy(part, merge_register(address, regs("MND_PART_POLICY_RESET"),
                                                      data, strobes));
      end else if (offset == regs("MND_PART_EPOCH_TIMER")) begin
        model.lines.write_epoch_timer(part, merge_register(address, 0, data, strobes));
      end else if (offset == regs("MND_PART_PREFETCH")) begin
        model.lines.write_prefetch(part, merge_register(address, regs("MND_PART_PREFETCH_RESET"),
                                                        data, strobes));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      register_image.delete();
    end else if (psel && penable && pwrite && pready === 1'b1 && pslverr === 1'b0) begin
      snoop_register_write(int'(paddr), pwdata, pstrb);
      model.maint.unknown_visits.delete();
    end
  end


  // ==========================================================================
  // Reset behaviour at the ports
  // ==========================================================================

  // Port rules are checked every cycle, so each rule prints its first
  // violation and counts the rest, which finish_test reports
  string       rule_names [$];
  int unsigned rule_counts[string];

  function automatic void rule_error(string rule, string text);
    if (!rule_counts.exists(rule)) begin
      rule_counts[rule] = 0;
      rule_names.push_back(rule);
      tb_error(text);
    end else begin
      error_count++;
    end
    rule_counts[rule]++;
  endfunction

  // While rst_n is low no port is ready.  From the first edge that samples it
  // low, no response, memory request, memory RREADY or BREADY, or irq is high.
  // The block leaves reset RESET_STAGES edges after rst_n does, so after a
  // pulse of one cycle the first edge that samples rst_n high is still in
  // reset and is checked the same way.  Out of reset a memory port may lower
  // RREADY or BREADY while another memory port delivers to the same slice.
  // Which slice a held beat is for is not visible at the ports, so only the
  // bound of NUM_MEM_PORTS - 1 cycles in a row is checked.
  localparam int unsigned RESET_STAGES = 2;

  int unsigned low_edges = 0;
  int unsigned high_edges = 0;
  int unsigned rready_low_run[NUM_MEM_PORTS];
  int unsigned bready_low_run[NUM_MEM_PORTS];
  int unsigned ready_low_longest = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      low_edges  <= low_edges + 1;
      high_edges <= 0;
    end else begin
      low_edges  <= 0;
      high_edges <= high_edges + 1;
    end
  end

  logic in_reset;
  logic ready_barred;

  assign ready_barred = (!rst_n && cycle > 1) || (rst_n && high_edges == 0 && cycle > 1);
  assign in_reset     = (!rst_n && low_edges != 0) || (rst_n && high_edges == 0 && cycle > 1);
  assign block_active = rst_n && high_edges >= RESET_STAGES;

  always @(posedge clk) begin
    if (ready_barred) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_arready[p] !== 1'b0 || s_awready[p] !== 1'b0 || s_wready[p] !== 1'b0) begin
          rule_error("ready in reset", $sformatf(
                     "port %0d: ARREADY=%b AWREADY=%b WREADY=%b in reset at cycle %0d",
                     p,
                     s_arready[p],
                     s_awready[p],
                     s_wready[p],
                     cycle
                     ));
        end
      end
      if (pready !== 1'b0)
        rule_error("PREADY in reset", $sformatf("PREADY=%b in reset at cycle %0d", pready, cycle));
    end
    if (in_reset) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_rvalid[p] !== 1'b0 || s_bvalid[p] !== 1'b0) begin
          rule_error("valid in reset", $sformatf(
                     "port %0d: RVALID=%b BVALID=%b in reset at cycle %0d",
                     p,
                     s_rvalid[p],
                     s_bvalid[p],
                     cycle
                     ));
        end
      end
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (m_arvalid[m] !== 1'b0 || m_awvalid[m] !== 1'b0 || m_wvalid[m] !== 1'b0 ||
            m_rready[m] !== 1'b0 || m_bready[m] !== 1'b0) begin
          rule_error("memory port in reset", $sformatf(
                     "memory port %0d: ARVALID=%b AWVALID=%b WVALID=%b RREADY=%b BREADY=%b in reset at cycle %0d",
                     m,
                     m_arvalid[m],
                     m_awvalid[m],
                     m_wvalid[m],
                     m_rready[m],
                     m_bready[m],
                     cycle
                     ));
        end
      end
      if (irq !== 1'b0)
        rule_error("irq in reset", $sformatf("irq=%b in reset at cycle %0d", irq, cycle));
    end
    // Out of reset every handshake output is known, because a requester or
    // memory would see an X as either value
    if (rst_n && high_edges != 0) begin
      if ($isunknown({s_arready, s_awready, s_wready, s_rvalid, s_bvalid})) begin
        rule_error("unknown requester handshake", $sformatf(
                   "requester ports: unknown ARREADY=%b AWREADY=%b WREADY=%b RVALID=%b BVALID=%b at cycle %0d",
                   s_arready,
                   s_awready,
                   s_wready,
                   s_rvalid,
                   s_bvalid,
                   cycle
                   ));
      end
      if ($isunknown(
              {m_arvalid, m_awvalid, m_wvalid, m_rready, m_bready, pready, pslverr, irq}
          )) begin
        rule_error("unknown memory or APB output", $sformatf(
                   "unknown memory ARVALID=%b AWVALID=%b WVALID=%b RREADY=%b BREADY=%b, PREADY=%b, PSLVERR=%b or irq=%b at cycle %0d",
                   m_arvalid,
                   m_awvalid,
                   m_wvalid,
                   m_rready,
                   m_bready,
                   pready,
                   pslverr,
                   irq,
                   cycle
                   ));
      end
    end
    if (rst_n && high_edges >= RESET_STAGES) begin
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        if (m_rready[m] !== 1'b1) rready_low_run[m]++;
        else rready_low_run[m] = 0;
        if (m_bready[m] !== 1'b1) bready_low_run[m]++;
        else bready_low_run[m] = 0;
        if (rready_low_run[m] > ready_low_longest) ready_low_longest = rready_low_run[m];
        if (bready_low_run[m] > ready_low_longest) ready_low_longest = bready_low_run[m];
        if (rready_low_run[m] > NUM_MEM_PORTS - 1 || bready_low_run[m] > NUM_MEM_PORTS - 1) begin
          rule_error("memory RREADY or BREADY low too long", $sformatf(
                     "memory port %0d: RREADY low for %0d and BREADY low for %0d cycles in a row at cycle %0d, at most %0d allowed",
                     m,
                     rready_low_run[m],
                     bready_low_run[m],
                     cycle,
                     NUM_MEM_PORTS - 1
                     ));
        end
      end
    end else begin
      for (int m = 0; m < NUM_MEM_PORTS; m++) begin
        rready_low_run[m] = 0;
        bready_low_run[m] = 0;
      end
    end
  end

  // First request accepted after each reset, for the initialization checks
  longint reset_release_cycle = -1;
  longint first_accept_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_accept_cycle  <= -1;
      reset_release_cycle <= cycle + 1;
    end else if (first_accept_cycle < 0 && ((s_arvalid & s_arready) != '0 ||
                                            (s_awvalid & s_awready) != '0)) begin
      first_accept_cycle <= cycle;
    end
  end

  // ==========================================================================
  // Register header values
  // ==========================================================================

  import mnd_regs_pkg::*;

  function automatic int unsigned regs(string name);
    /*verilator no_inline_task*/
    int known;
    int unsigned value = mnd_reg_value(name, known);
    if (known == 0) $fatal(1, "register header has no %s", name);
    return value;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // A build can hold one group of tests (define MND_TESTS_BASE, _MAINT,
  // _STASH, _ECC, _ECC_RACE, _RACE or _PREFETCH), and a build without such a define
  // holds them all. Each task that waits is copied into every caller by Verilator, so a
  // build of all tests becomes a function too large to compile. Tasks that no
  // test of the build calls are left out of it. MND_TESTS_COVERAGE holds only
  // the tests of the coverage runs and is defined alone.
`ifndef MND_TESTS_COVERAGE
`ifndef MND_TESTS_BASE
`ifndef MND_TESTS_MAINT
`ifndef MND_TESTS_STASH
`ifndef MND_TESTS_ECC
`ifndef MND_TESTS_ECC_RACE
`ifndef MND_TESTS_RACE
`ifndef MND_TESTS_PREFETCH
`define MND_TESTS_BASE
`define MND_TESTS_MAINT
`define MND_TESTS_STASH
`define MND_TESTS_ECC
`define MND_TESTS_ECC_RACE
`define MND_TESTS_RACE
`define MND_TESTS_PREFETCH
`endif
`endif
`endif
`endif
`endif
`endif
`endif
`endif

  `include "tests/mnd_test_common.svh"
  `include "tests/mnd_test_random.svh"
  `include "tests/mnd_test_directed.svh"
  `include "tests/mnd_test_errors.svh"
  `include "tests/mnd_test_reset.svh"
  `include "tests/mnd_test_apb.svh"
  `include "tests/mnd_test_prefetch_perf.svh"
  `include "tests/mnd_test_latency.svh"
  `include "tests/mnd_test_classes.svh"
  `include "tests/mnd_test_remap.svh"
  `include "tests/mnd_test_maint.svh"
  `include "tests/mnd_test_maint_walks.svh"
  `include "tests/mnd_test_maint_clean.svh"
  `include "tests/mnd_test_walk.svh"
  `include "tests/mnd_test_stash.svh"
  `include "tests/mnd_test_isolation.svh"
  `include "tests/mnd_test_ecc_inject.svh"
  `include "tests/mnd_test_ecc.svh"
  `include "tests/mnd_test_ecc_race.svh"
  `include "tests/mnd_test_ecc_counts.svh"
  `include "tests/mnd_test_ecc_mshr.svh"
  `include "tests/mnd_test_mem_resp.svh"
  `include "tests/mnd_test_port_order.svh"
  `include "tests/mnd_test_alloc.svh"
  `include "tests/mnd_test_alloc_corner.svh"
  `include "tests/mnd_test_race.svh"
  `include "tests/mnd_test_race_walk.svh"
  `include "tests/mnd_test_bypass.svh"

  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    configure_from_plusargs();
    if (test_name == "powerup_short_reset") power_up_reset();
    else apply_reset(16);
    $display("test %s: %0d ports, %0d slices, %0d memory ports, %0d sets, seed-driven stimulus",
             test_name, NUM_PORTS, NUM_SLICES, NUM_MEM_PORTS, NUM_SETS);
    case (test_name)
`ifdef MND_TESTS_COVERAGE
      "random":               test_random();
      "fill_error":           test_fill_error();
      "maint_drop":           test_maint_drop();
      "maint_clean":          test_maint_clean();
      "stash_cap":            test_stash_cap();
      "stress":               test_stress();
      "ecc_tag":              test_ecc_tag();
      "ecc_poison_full":      test_ecc_poison_full();
      "ecc_wb_error":         test_ecc_wb_error();
      "ecc_refetch_evict", "ecc_refetch_owner":
      test_ecc_refetch_owner(test_name == "ecc_refetch_owner");
      "ecc_mshr_fill":        test_ecc_mshr_fill();
      "mem_resp_stray":       test_mem_resp_stray();
      "mem_resp_last":        test_mem_resp_last();
      "mem_resp_reset":       test_mem_resp_reset();
      "pf_drops":             test_pf_drops();
      "pf_same_line":         test_pf_same_line();
`endif
`ifdef MND_TESTS_BASE
      "random":               test_random();
      "byte_merge":           test_byte_merge();
      "partial_store":        test_partial_store();
      "same_set":             test_same_set();
      "mshr_full":            test_mshr_full();
      "wb_order":             test_wb_order();
      "fill_error":           test_fill_error();
      "reset_traffic":        test_reset_traffic();
      "reset_first":          test_reset_first();
      "powerup_short_reset":  test_powerup_short_reset();
      "apb_regs":             test_apb_regs();
      "apb_secure":           test_apb_secure();
      "lat_unloaded":         test_lat_unloaded();
      "lat_loaded":           test_lat_loaded();
      "class_queues":         test_class_queues();
      "sched_wait":           test_sched_wait();
      "port_order":           test_port_order();
      "pf_stream":            test_pf_stream();
`endif
`ifdef MND_TESTS_MAINT
      "remap_hold":           test_remap_hold();
      "maint_clean_range":    test_maint_clean_range();
      "maint_drop":           test_maint_drop();
      "maint_busy_irq":       test_maint_busy_irq();
      "maint_clean":          test_maint_clean();
      "maint_walk_end":       test_maint_walk_end();
      "reset_maint":          test_reset_maint();
      "reclaim_mask":         test_reclaim_mask();
      "reclaim_part_en":      test_reclaim_part_en();
      "remap_dirty":          test_remap_dirty();
      "remap_disabled":       test_remap_disabled();
      "lat_maint":            test_lat_maint();
      "lat_loaded_miss":      test_lat_loaded_miss();
      "walk_clean":           test_walk_clean();
`endif
`ifdef MND_TESTS_STASH
      "stash_inflight":       test_stash_inflight();
      "stash_full_set":       test_stash_full_set();
      "stash_cap":            test_stash_cap();
      "stash_aging":          test_stash_aging();
      "stash_epoch":          test_stash_epoch();
      "stash_target":         test_stash_target();
      "stash_rate":           test_stash_rate();
      "isolation":            test_isolation();
      "stress":               test_stress();
      "stress_part_en_stamp": test_stress_part_en_stamp();
      "isolation_thrash":     test_isolation_thrash();
      "alloc_behind":         test_alloc_behind();
      "alloc_wb_held":        test_alloc_wb_held();
      "alloc_wb_order":       test_alloc_wb_order();
      "alloc_poison_victim":  test_alloc_poison_victim();
      "alloc_remap_b":        test_alloc_remap_b();
      "alloc_clean_stream":   test_alloc_clean_stream();
      "alloc_reset":          test_alloc_reset();
      "alloc_random":         test_alloc_random();
      "alloc_miss_rate":      test_alloc_miss_rate();
      "alloc_fill_error_walk": test_alloc_fill_error_walk();
      "alloc_victim_pairs":   test_alloc_victim_pairs();
      "alloc_slot_order":     test_alloc_slot_order();
      "refetch_mshr_starve":  test_refetch_mshr_starve();
      "ecc_clean_poison_read": test_ecc_clean_poison_read();
      "alloc_poison_clear":   test_alloc_poison_clear();
      "store_rows_burst":     test_store_rows_burst();
      "alloc_slot_budget":    test_alloc_slot_budget();
      "stash_rate_pairs":     test_stash_rate_pairs();
`endif
`ifdef MND_TESTS_ECC
      "ecc_inject_paths":     test_ecc_inject_paths();
      "ecc_dirty_victim":     test_ecc_dirty_victim();
      "ecc_clean_read":       test_ecc_clean_read();
      "ecc_clean_store":      test_ecc_clean_store();
      "ecc_dirty_read":       test_ecc_dirty_read();
      "ecc_single_stream":    test_ecc_single_stream();
      "ecc_scrub_race":       test_ecc_scrub_race();
      "ecc_multi_slice":      test_ecc_multi_slice();
      "ecc_tag":              test_ecc_tag();
      "ecc_poison_full":      test_ecc_poison_full();
      "ecc_wb_error":         test_ecc_wb_error();
      "ecc_victim_buffer":    test_ecc_victim_buffer();
      "remap_poison":         test_remap_poison();
      "remap_poison_clean":   test_remap_poison_clean();
      "mem_resp_stray":       test_mem_resp_stray();
      "mem_resp_last":        test_mem_resp_last();
      "mem_resp_reset":       test_mem_resp_reset();
`endif
`ifdef MND_TESTS_ECC_RACE
      "ecc_refetch_race":     test_ecc_refetch_race();
      "ecc_clean_store_race": test_ecc_clean_store_race();
      "ecc_refetch_evict", "ecc_refetch_owner":
      test_ecc_refetch_owner(test_name == "ecc_refetch_owner");
      "ecc_scrub_count":      test_ecc_scrub_count();
      "ecc_all_sources":      test_ecc_all_sources();
      "ecc_mshr_fill":        test_ecc_mshr_fill();
      "ecc_mshr_merge":       test_ecc_mshr_merge();
      "ecc_mshr_no_alloc":    test_ecc_mshr_no_alloc();
      "ecc_refetch_state":    test_ecc_refetch_state(1'b0);
      "ecc_refetch_stash_hint": test_ecc_refetch_state(1'b1);
`endif
`ifdef MND_TESTS_RACE
      "race_same_line":       test_race_same_line();
      "race_replay_alloc":    test_race_replay_alloc();
      "race_inflight":        test_race_inflight();
      "race_bypass_free":     test_race_bypass_free();
      "race_partial_fill":    test_race_partial_fill();
      "race_victim_pairs":    test_race_victim_pairs();
      "race_reset_fill":      test_race_reset_fill();
      "race_poison_clear":    test_race_poison_clear();
      "race_poison_victim":   test_race_poison_victim();
      "race_walk_hold":       test_race_walk_hold();
      "race_walk_drain":      test_race_walk_drain();
      "bypass_late":          test_bypass_late();
`endif
`ifdef MND_TESTS_PREFETCH
      "pf_random":            test_pf_random();
      "pf_same_line":         test_pf_same_line();
      "pf_fill_error":        test_pf_fill_error();
      "pf_poison":            test_pf_poison();
      "pf_protected":         test_pf_protected();
      "pf_mshr_full":         test_pf_mshr_full();
      "pf_timeout":           test_pf_timeout();
      "pf_commit_stream":     test_pf_commit();
      "pf_counters":          test_pf_counters();
      "pf_pacing":            test_pf_pacing();
      "pf_drops":             test_pf_drops();
      "pf_remap":             test_pf_remap();
`endif
      default:                $fatal(1, "unknown test %s in this build", test_name);
    endcase
    finish_test(test_name);
  end

  // ==========================================================================
  // Walk watchdogs
  // ==========================================================================

  // The blocks below come after the test's own process, so they leave the
  // seeds of every test's stimulus as they are

  // Walks and remaps are followed through the STATUS reads that wait for
  // them.  Each visit of a walk is served like a request, so a busy flag
  // read when neither a serialization record nor an APB write was seen for
  // a request bound means the operation has stopped.
  int unsigned status_address;
  int unsigned status_busy;

  initial begin
    status_address = regs("MND_STATUS");
    status_busy = regs("MND_STATUS_MAINT_BUSY") | regs("MND_STATUS_REMAP_BUSY") |
        regs("MND_STATUS_DRAIN_BUSY");
  end

  always @(posedge clk) begin
    if (!rst_n || (psel && penable && pwrite)) last_record = cycle;
    if (rst_n && monitors_on && psel && penable && !pwrite && pready === 1'b1 &&
        int'(paddr) == status_address && (prdata & status_busy) != 0 &&
        cycle - last_record > model.bound + model.extra_bound) begin
      tb_error($sformatf("STATUS %08h at cycle %0d, no serialization record for %0d cycles",
                         prdata, cycle, cycle - last_record));
      $display("TEST FAILED: a walk, remap or drain has stopped");
      $finish;
    end
  end

  // A walk that keeps visiting the same sets never lets its busy flag fall,
  // while its records keep the checks above quiet
  always @(posedge clk) begin
    if (model.maint.runaway) begin
      model.maint.runaway = 1'b0;
      $display("TEST FAILED: a walk visits its sets over and over");
      $finish;
    end
  end

  `include "tests/mnd_test_stress.svh"
  `include "tests/mnd_test_ecc_refetch.svh"

  // STATUS reads tell the model when the prefetches of older generations
  // and the table of a remap are gone; the read shows its setup cycle
  always @(posedge clk) begin
    if (rst_n && psel && penable && !pwrite && pready === 1'b1 && pslverr === 1'b0 &&
        int'(paddr) == regs("MND_STATUS")) begin
      model.pf_status_read(cycle - 1, (prdata & regs("MND_STATUS_GEN")) != 0,
                           (prdata & regs("MND_STATUS_DRAIN_BUSY")) != 0,
                           (prdata & regs("MND_STATUS_REMAP_BUSY")) != 0);
    end
  end

  `include "tests/mnd_test_prefetch.svh"

  // ==========================================================================
  // Record trace
  // ==========================================================================

  // TRACE_SLICE and TRACE_SET print every record of one set from TRACE_FROM
  // on.  It comes after the test's own process, so it leaves the seeds of the
  // stimulus as they are.
  int     trace_slice = -1;
  int     trace_set = -1;
  int     trace_port = -1;
  int     trace_id = -1;
  longint trace_from = 0;

  initial begin
    void'($value$plusargs("TRACE_SLICE=%d", trace_slice));
    void'($value$plusargs("TRACE_SET=%d", trace_set));
    void'($value$plusargs("TRACE_PORT=%d", trace_port));
    void'($value$plusargs("TRACE_ID=%d", trace_id));
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (cycle >= trace_from && ser_valid[s] === 1'b1 &&
          ((s == trace_slice && model.set_of(ser_rec[s].line) == trace_set) ||
           (int'(ser_rec[s].port) == trace_port && int'(ser_rec[s].axi_id) == trace_id))) begin
        $display("trace %0d: slice %0d op %0d outcome %0d line %09h write %0b stash %0b port %0d id %0h part %0d way %0d",
                 cycle, s, ser_rec[s].op, ser_rec[s].outcome, ser_rec[s].line, ser_rec[s].write,
                 ser_rec[s].stash, ser_rec[s].port, ser_rec[s].axi_id, ser_rec[s].part,
                 ser_rec[s].way);
      end
    end
    if (trace_port >= 0 && cycle >= trace_from && s_awvalid[trace_port] &&
        s_awready[trace_port] === 1'b1 && int'(s_awid[trace_port]) == trace_id) begin
      $display("trace %0d: port %0d AW id %0h addr %010h len %0d", cycle, trace_port,
               s_awid[trace_port], s_awaddr[trace_port], s_awlen[trace_port]);
    end
    if (trace_port >= 0 && cycle >= trace_from && s_bvalid[trace_port] === 1'b1 &&
        s_bready[trace_port] && int'(s_bid[trace_port]) == trace_id) begin
      $display("trace %0d: port %0d B id %0h", cycle, trace_port, s_bid[trace_port]);
    end
  end

endmodule
