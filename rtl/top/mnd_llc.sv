// ============================================================================
// mnd_llc.sv : last-level cache top with flat AXI4 and APB4 ports
// ============================================================================

module mnd_llc
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = DEF_PORTS,
    parameter int unsigned NUM_SLICES    = DEF_SLICES,
    parameter int unsigned NUM_MEM_PORTS = DEF_MEM_PORTS,
    parameter int unsigned NUM_SETS      = DEF_SETS,
    parameter int unsigned NUM_WAYS      = DEF_WAYS,
    parameter int unsigned NUM_MSHRS     = DEF_MSHRS
) (
    input logic clk,
    input logic rst_n,

    // Requester write address
    input logic [NUM_PORTS-1:0][S_ID_W-1:0] s_awid,
    input logic [NUM_PORTS-1:0][ADDR_W-1:0] s_awaddr,
    input logic [NUM_PORTS-1:0][LEN_W-1:0] s_awlen,
    input logic [NUM_PORTS-1:0][SIZE_W-1:0] s_awsize,
    input logic [NUM_PORTS-1:0][BURST_W-1:0] s_awburst,
    input logic [NUM_PORTS-1:0] s_awlock,
    input logic [NUM_PORTS-1:0][3:0] s_awcache,
    input logic [NUM_PORTS-1:0][2:0] s_awprot,
    input logic [NUM_PORTS-1:0][QOS_W-1:0] s_awqos,
    input logic [NUM_PORTS-1:0][USER_W-1:0] s_awuser,
    input logic [NUM_PORTS-1:0] s_awvalid,
    output logic [NUM_PORTS-1:0] s_awready,

    // Requester write data
    input logic [NUM_PORTS-1:0][DATA_W-1:0] s_wdata,
    input logic [NUM_PORTS-1:0][STRB_W-1:0] s_wstrb,
    input logic [NUM_PORTS-1:0] s_wlast,
    input logic [NUM_PORTS-1:0] s_wvalid,
    output logic [NUM_PORTS-1:0] s_wready,

    // Requester write response
    output logic [NUM_PORTS-1:0][S_ID_W-1:0] s_bid,
    output logic [NUM_PORTS-1:0][1:0] s_bresp,
    output logic [NUM_PORTS-1:0] s_bvalid,
    input logic [NUM_PORTS-1:0] s_bready,

    // Requester read address
    input logic [NUM_PORTS-1:0][S_ID_W-1:0] s_arid,
    input logic [NUM_PORTS-1:0][ADDR_W-1:0] s_araddr,
    input logic [NUM_PORTS-1:0][LEN_W-1:0] s_arlen,
    input logic [NUM_PORTS-1:0][SIZE_W-1:0] s_arsize,
    input logic [NUM_PORTS-1:0][BURST_W-1:0] s_arburst,
    input logic [NUM_PORTS-1:0] s_arlock,
    input logic [NUM_PORTS-1:0][3:0] s_arcache,
    input logic [NUM_PORTS-1:0][2:0] s_arprot,
    input logic [NUM_PORTS-1:0][QOS_W-1:0] s_arqos,
    input logic [NUM_PORTS-1:0][USER_W-1:0] s_aruser,
    input logic [NUM_PORTS-1:0] s_arvalid,
    output logic [NUM_PORTS-1:0] s_arready,

    // Requester read data
    output logic [NUM_PORTS-1:0][S_ID_W-1:0] s_rid,
    output logic [NUM_PORTS-1:0][DATA_W-1:0] s_rdata,
    output logic [NUM_PORTS-1:0][1:0] s_rresp,
    output logic [NUM_PORTS-1:0] s_rlast,
    output logic [NUM_PORTS-1:0] s_rvalid,
    input logic [NUM_PORTS-1:0] s_rready,

    // Memory write address
    output logic [NUM_MEM_PORTS-1:0][M_ID_W-1:0] m_awid,
    output logic [NUM_MEM_PORTS-1:0][ADDR_W-1:0] m_awaddr,
    output logic [NUM_MEM_PORTS-1:0][LEN_W-1:0] m_awlen,
    output logic [NUM_MEM_PORTS-1:0][SIZE_W-1:0] m_awsize,
    output logic [NUM_MEM_PORTS-1:0][BURST_W-1:0] m_awburst,
    output logic [NUM_MEM_PORTS-1:0] m_awlock,
    output logic [NUM_MEM_PORTS-1:0][3:0] m_awcache,
    output logic [NUM_MEM_PORTS-1:0][2:0] m_awprot,
    output logic [NUM_MEM_PORTS-1:0][QOS_W-1:0] m_awqos,
    output logic [NUM_MEM_PORTS-1:0] m_awvalid,
    input logic [NUM_MEM_PORTS-1:0] m_awready,

    // Memory write data
    output logic [NUM_MEM_PORTS-1:0][DATA_W-1:0] m_wdata,
    output logic [NUM_MEM_PORTS-1:0][STRB_W-1:0] m_wstrb,
    output logic [NUM_MEM_PORTS-1:0] m_wlast,
    output logic [NUM_MEM_PORTS-1:0] m_wvalid,
    input logic [NUM_MEM_PORTS-1:0] m_wready,

    // Memory write response
    input logic [NUM_MEM_PORTS-1:0][M_ID_W-1:0] m_bid,
    input logic [NUM_MEM_PORTS-1:0][1:0] m_bresp,
    input logic [NUM_MEM_PORTS-1:0] m_bvalid,
    output logic [NUM_MEM_PORTS-1:0] m_bready,

    // Memory read address
    output logic [NUM_MEM_PORTS-1:0][M_ID_W-1:0] m_arid,
    output logic [NUM_MEM_PORTS-1:0][ADDR_W-1:0] m_araddr,
    output logic [NUM_MEM_PORTS-1:0][LEN_W-1:0] m_arlen,
    output logic [NUM_MEM_PORTS-1:0][SIZE_W-1:0] m_arsize,
    output logic [NUM_MEM_PORTS-1:0][BURST_W-1:0] m_arburst,
    output logic [NUM_MEM_PORTS-1:0] m_arlock,
    output logic [NUM_MEM_PORTS-1:0][3:0] m_arcache,
    output logic [NUM_MEM_PORTS-1:0][2:0] m_arprot,
    output logic [NUM_MEM_PORTS-1:0][QOS_W-1:0] m_arqos,
    output logic [NUM_MEM_PORTS-1:0] m_arvalid,
    input logic [NUM_MEM_PORTS-1:0] m_arready,

    // Memory read data
    input logic [NUM_MEM_PORTS-1:0][M_ID_W-1:0] m_rid,
    input logic [NUM_MEM_PORTS-1:0][DATA_W-1:0] m_rdata,
    input logic [NUM_MEM_PORTS-1:0][1:0] m_rresp,
    input logic [NUM_MEM_PORTS-1:0] m_rlast,
    input logic [NUM_MEM_PORTS-1:0] m_rvalid,
    output logic [NUM_MEM_PORTS-1:0] m_rready,

    // APB4 configuration
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  // ==========================================================================
  // Unit interconnect
  // ==========================================================================

  mnd_cfg_if cfg ();
  mnd_req_if port_req[NUM_PORTS*NUM_CLASSES] ();
  mnd_rdata_if port_rdata[NUM_PORTS] ();
  mnd_wack_if port_wack[NUM_PORTS] ();
  mnd_slice_req_if slice_req[NUM_SLICES] ();
  mnd_rdata_if slice_rdata[NUM_SLICES*NUM_PORTS] ();
  mnd_wack_if slice_wack[NUM_SLICES*NUM_PORTS] ();
  mnd_mem_if slice_mem[NUM_SLICES] ();
  mnd_mem_if port_mem[NUM_MEM_PORTS] ();
  mnd_evt_if slice_evt[NUM_SLICES] ();
  mnd_maint_if slice_maint[NUM_SLICES] ();

  logic [NUM_PORTS-1:0] old_gen_busy;

  // Prefetch path
  mnd_req_if port_pf_req[NUM_PORTS] ();
  logic        [NUM_PORTS-1:0][1:0] port_pf_gen_busy;
  logic        [          1:0]      router_pf_gen_busy;
  mnd_pf_evt_t [NUM_PORTS-1:0]      router_pf_issue;
  mnd_pf_evt_t [NUM_PORTS-1:0]      router_pf_drop;

  // ==========================================================================
  // Reset tree
  // ==========================================================================
  // rst_n is registered once here and once more per unit; each slice makes
  // the second stage itself, one copy per large unit. Every register of the
  // block therefore takes the reset at the same edge, two cycles after rst_n.
  localparam int unsigned RESET_UNITS = NUM_PORTS + NUM_MEM_PORTS + 4;
  localparam int unsigned RESET_ROUTER = NUM_PORTS + NUM_MEM_PORTS;
  localparam int unsigned RESET_XBAR = RESET_ROUTER + 1;
  localparam int unsigned RESET_REGFILE = RESET_ROUTER + 2;
  localparam int unsigned RESET_MAINT = RESET_ROUTER + 3;

  logic                   rst_top_n;
  logic [RESET_UNITS-1:0] rst_unit_n;

  mnd_reset_stage u_reset_top (
      .clk     (clk),
      .rst_in_n(rst_n),
      .rst_n   (rst_top_n)
  );

  mnd_reset_stage #(
      .COPIES(RESET_UNITS)
  ) u_reset_unit (
      .clk     (clk),
      .rst_in_n(rst_top_n),
      .rst_n   (rst_unit_n)
  );

  // The ports stay closed from the first edge that samples rst_n low until
  // the units hold their reset state, because the units take the reset two
  // edges late. Ready outputs also follow rst_n itself, so they are low in
  // the cycle in which rst_n falls.
  logic ports_open_q;
  logic ports_open;

  always_ff @(posedge clk) begin
    ports_open_q <= rst_n & rst_top_n;
  end

  assign ports_open = rst_n & ports_open_q;

  // ==========================================================================
  // Port gates
  // ==========================================================================
  logic [    NUM_PORTS-1:0] unit_awready;
  logic [    NUM_PORTS-1:0] unit_wready;
  logic [    NUM_PORTS-1:0] unit_bvalid;
  logic [    NUM_PORTS-1:0] unit_arready;
  logic [    NUM_PORTS-1:0] unit_rvalid;
  logic [NUM_MEM_PORTS-1:0] unit_m_awvalid;
  logic [NUM_MEM_PORTS-1:0] unit_m_wvalid;
  logic [NUM_MEM_PORTS-1:0] unit_m_bready;
  logic [NUM_MEM_PORTS-1:0] unit_m_arvalid;
  logic [NUM_MEM_PORTS-1:0] unit_m_rready;
  logic                     unit_pready;
  logic                     unit_irq;

  assign s_awready = unit_awready & {NUM_PORTS{ports_open}};
  assign s_wready  = unit_wready & {NUM_PORTS{ports_open}};
  assign s_bvalid  = unit_bvalid & {NUM_PORTS{ports_open}};
  assign s_arready = unit_arready & {NUM_PORTS{ports_open}};
  assign s_rvalid  = unit_rvalid & {NUM_PORTS{ports_open}};
  assign m_awvalid = unit_m_awvalid & {NUM_MEM_PORTS{ports_open}};
  assign m_wvalid  = unit_m_wvalid & {NUM_MEM_PORTS{ports_open}};
  assign m_bready  = unit_m_bready & {NUM_MEM_PORTS{ports_open}};
  assign m_arvalid = unit_m_arvalid & {NUM_MEM_PORTS{ports_open}};
  assign m_rready  = unit_m_rready & {NUM_MEM_PORTS{ports_open}};
  assign pready    = unit_pready & ports_open;
  assign irq       = unit_irq & ports_open;

  // ==========================================================================
  // Port adapters
  // ==========================================================================

  for (genvar port = 0; port < NUM_PORTS; port++) begin : port_gen
    mnd_port_adapter #(
        .PORT_INDEX(port)
    ) u_port_adapter (
        .clk         (clk),
        .rst_n       (rst_unit_n[port]),
        .cfg         (cfg),
        .s_awid      (s_awid[port]),
        .s_awaddr    (s_awaddr[port]),
        .s_awlen     (s_awlen[port]),
        .s_awsize    (s_awsize[port]),
        .s_awburst   (s_awburst[port]),
        .s_awlock    (s_awlock[port]),
        .s_awcache   (s_awcache[port]),
        .s_awprot    (s_awprot[port]),
        .s_awqos     (s_awqos[port]),
        .s_awuser    (s_awuser[port]),
        .s_awvalid   (s_awvalid[port]),
        .s_awready   (unit_awready[port]),
        .s_wdata     (s_wdata[port]),
        .s_wstrb     (s_wstrb[port]),
        .s_wlast     (s_wlast[port]),
        .s_wvalid    (s_wvalid[port]),
        .s_wready    (unit_wready[port]),
        .s_bid       (s_bid[port]),
        .s_bresp     (s_bresp[port]),
        .s_bvalid    (unit_bvalid[port]),
        .s_bready    (s_bready[port]),
        .s_arid      (s_arid[port]),
        .s_araddr    (s_araddr[port]),
        .s_arlen     (s_arlen[port]),
        .s_arsize    (s_arsize[port]),
        .s_arburst   (s_arburst[port]),
        .s_arlock    (s_arlock[port]),
        .s_arcache   (s_arcache[port]),
        .s_arprot    (s_arprot[port]),
        .s_arqos     (s_arqos[port]),
        .s_aruser    (s_aruser[port]),
        .s_arvalid   (s_arvalid[port]),
        .s_arready   (unit_arready[port]),
        .s_rid       (s_rid[port]),
        .s_rdata     (s_rdata[port]),
        .s_rresp     (s_rresp[port]),
        .s_rlast     (s_rlast[port]),
        .s_rvalid    (unit_rvalid[port]),
        .s_rready    (s_rready[port]),
        .req         (port_req[port*NUM_CLASSES+:NUM_CLASSES]),
        .rdata       (port_rdata[port]),
        .wack        (port_wack[port]),
        .old_gen_busy(old_gen_busy[port]),
        .pf_req      (port_pf_req[port]),
        .pf_gen_busy (port_pf_gen_busy[port])
    );
  end

  // ==========================================================================
  // Slice router
  // ==========================================================================

  mnd_slice_router #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_slice_router (
      .clk        (clk),
      .rst_n      (rst_unit_n[RESET_ROUTER]),
      .cfg        (cfg),
      .port_req   (port_req),
      .slice_req  (slice_req),
      .slice_rdata(slice_rdata),
      .slice_wack (slice_wack),
      .port_rdata (port_rdata),
      .port_wack  (port_wack),
      .port_pf_req(port_pf_req),
      .pf_issue   (router_pf_issue),
      .pf_drop    (router_pf_drop),
      .pf_gen_busy(router_pf_gen_busy)
  );

  // ==========================================================================
  // Slices
  // ==========================================================================

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : slice_gen
    mnd_slice #(
        .NUM_SETS   (NUM_SETS),
        .NUM_WAYS   (NUM_WAYS),
        .NUM_MSHRS  (NUM_MSHRS),
        .NUM_PORTS  (NUM_PORTS),
        .SLICE_INDEX(slice)
    ) u_slice (
        .clk       (clk),
        .rst_top_n (rst_top_n),
        .slice_req (slice_req[slice]),
        .port_rdata(slice_rdata[slice*NUM_PORTS+:NUM_PORTS]),
        .port_wack (slice_wack[slice*NUM_PORTS+:NUM_PORTS]),
        .mem       (slice_mem[slice]),
        .cfg       (cfg),
        .evt       (slice_evt[slice]),
        .maint     (slice_maint[slice])
    );
  end

  // ==========================================================================
  // Memory crossbar and memory ports
  // ==========================================================================

  mnd_mem_xbar #(
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS)
  ) u_mem_xbar (
      .clk      (clk),
      .rst_n    (rst_unit_n[RESET_XBAR]),
      .slice_mem(slice_mem),
      .port_mem (port_mem)
  );

  mnd_mem_err_t [NUM_MEM_PORTS-1:0] mem_err;

  for (genvar mem_port = 0; mem_port < NUM_MEM_PORTS; mem_port++) begin : mem_port_gen
    mnd_mem_port #(
        .NUM_SLICES(NUM_SLICES),
        .NUM_MSHRS (NUM_MSHRS)
    ) u_mem_port (
        .clk      (clk),
        .rst_n    (rst_unit_n[NUM_PORTS+mem_port]),
        .mem      (port_mem[mem_port]),
        .err      (mem_err[mem_port]),
        .m_awid   (m_awid[mem_port]),
        .m_awaddr (m_awaddr[mem_port]),
        .m_awlen  (m_awlen[mem_port]),
        .m_awsize (m_awsize[mem_port]),
        .m_awburst(m_awburst[mem_port]),
        .m_awlock (m_awlock[mem_port]),
        .m_awcache(m_awcache[mem_port]),
        .m_awprot (m_awprot[mem_port]),
        .m_awqos  (m_awqos[mem_port]),
        .m_awvalid(unit_m_awvalid[mem_port]),
        .m_awready(m_awready[mem_port]),
        .m_wdata  (m_wdata[mem_port]),
        .m_wstrb  (m_wstrb[mem_port]),
        .m_wlast  (m_wlast[mem_port]),
        .m_wvalid (unit_m_wvalid[mem_port]),
        .m_wready (m_wready[mem_port]),
        .m_bid    (m_bid[mem_port]),
        .m_bresp  (m_bresp[mem_port]),
        .m_bvalid (m_bvalid[mem_port]),
        .m_bready (unit_m_bready[mem_port]),
        .m_arid   (m_arid[mem_port]),
        .m_araddr (m_araddr[mem_port]),
        .m_arlen  (m_arlen[mem_port]),
        .m_arsize (m_arsize[mem_port]),
        .m_arburst(m_arburst[mem_port]),
        .m_arlock (m_arlock[mem_port]),
        .m_arcache(m_arcache[mem_port]),
        .m_arprot (m_arprot[mem_port]),
        .m_arqos  (m_arqos[mem_port]),
        .m_arvalid(unit_m_arvalid[mem_port]),
        .m_arready(m_arready[mem_port]),
        .m_rid    (m_rid[mem_port]),
        .m_rdata  (m_rdata[mem_port]),
        .m_rresp  (m_rresp[mem_port]),
        .m_rlast  (m_rlast[mem_port]),
        .m_rvalid (m_rvalid[mem_port]),
        .m_rready (unit_m_rready[mem_port])
    );
  end

  // ==========================================================================
  // Register file
  // ==========================================================================

  mnd_count_evt_t [NUM_SLICES-1:0]                                      count_evt;
  mnd_err_evt_t   [NUM_SLICES-1:0]                                      err_evt;
  mnd_err_sum_t   [NUM_SLICES-1:0]                                      err_sum;
  logic           [NUM_SLICES-1:0][POISON_ENTRIES-1:0]                  poison_valid;
  logic           [NUM_SLICES-1:0][POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line;
  logic           [NUM_SLICES-1:0]                                      slice_init_done;
  logic           [NUM_SLICES-1:0]                                      slice_poison_full;
  mnd_pf_evt_t    [NUM_SLICES-1:0]                                      slice_pf;
  mnd_pf_evt_t    [NUM_SLICES-1:0]                                      slice_pf_timeout;
  logic           [NUM_SLICES-1:0][               1:0]                  slice_pf_gen_busy;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : evt_gen
    assign count_evt[slice]         = slice_evt[slice].count;
    assign err_evt[slice]           = slice_evt[slice].err;
    assign err_sum[slice]           = slice_evt[slice].err_sum;
    assign poison_valid[slice]      = slice_evt[slice].poison_valid;
    assign poison_line[slice]       = slice_evt[slice].poison_line;
    assign slice_init_done[slice]   = slice_evt[slice].init_done;
    assign slice_poison_full[slice] = slice_evt[slice].poison_full;
    assign slice_pf[slice]          = slice_evt[slice].pf;
    assign slice_pf_timeout[slice]  = slice_evt[slice].pf_timeout;
    assign slice_pf_gen_busy[slice] = slice_evt[slice].pf_gen_busy;
  end

  // ==========================================================================
  // Maintenance engine
  // ==========================================================================

  logic                           maint_start;
  mnd_maint_cmd_t                 maint_cmd;
  logic           [  SLICE_W-1:0] maint_slice;
  logic                           maint_busy;
  logic                           maint_done;
  logic                           remap_clean_start;
  logic           [ADDR_W-12-1:0] remap_old_base;
  logic           [ADDR_W-12-1:0] remap_old_limit;
  logic                           remap_old_enable;
  logic           [ADDR_W-12-1:0] remap_new_base;
  logic           [ADDR_W-12-1:0] remap_new_limit;
  logic                           remap_new_enable;
  logic                           remap_clean_done;

  mnd_maint_engine #(
      .NUM_SLICES(NUM_SLICES)
  ) u_maint_engine (
      .clk              (clk),
      .rst_n            (rst_unit_n[RESET_MAINT]),
      .maint_start      (maint_start),
      .maint_cmd        (maint_cmd),
      .maint_slice      (maint_slice),
      .maint_busy       (maint_busy),
      .maint_done       (maint_done),
      .remap_clean_start(remap_clean_start),
      .remap_old_base   (remap_old_base),
      .remap_old_limit  (remap_old_limit),
      .remap_old_enable (remap_old_enable),
      .remap_new_base   (remap_new_base),
      .remap_new_limit  (remap_new_limit),
      .remap_new_enable (remap_new_enable),
      .remap_clean_done (remap_clean_done),
      .walker           (slice_maint)
  );

  mnd_regfile #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS),
      .NUM_SETS     (NUM_SETS),
      .NUM_WAYS     (NUM_WAYS),
      .NUM_MSHRS    (NUM_MSHRS)
  ) u_regfile (
      .clk               (clk),
      .rst_n             (rst_unit_n[RESET_REGFILE]),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (unit_pready),
      .pslverr           (pslverr),
      .cfg               (cfg),
      .count_evt         (count_evt),
      .err_evt           (err_evt),
      .err_sum           (err_sum),
      .slice_init_done   (slice_init_done),
      .slice_poison_full (slice_poison_full),
      .poison_valid      (poison_valid),
      .poison_line       (poison_line),
      .mem_err           (mem_err),
      .old_gen_busy      (old_gen_busy),
      .port_pf_gen_busy  (port_pf_gen_busy),
      .router_pf_gen_busy(router_pf_gen_busy),
      .router_pf_issue   (router_pf_issue),
      .router_pf_drop    (router_pf_drop),
      .slice_pf          (slice_pf),
      .slice_pf_timeout  (slice_pf_timeout),
      .slice_pf_gen_busy (slice_pf_gen_busy),
      .maint_start       (maint_start),
      .maint_cmd         (maint_cmd),
      .maint_slice       (maint_slice),
      .maint_busy        (maint_busy),
      .maint_done        (maint_done),
      .remap_clean_start (remap_clean_start),
      .remap_old_base    (remap_old_base),
      .remap_old_limit   (remap_old_limit),
      .remap_old_enable  (remap_old_enable),
      .remap_new_base    (remap_new_base),
      .remap_new_limit   (remap_new_limit),
      .remap_new_enable  (remap_new_enable),
      .remap_clean_done  (remap_clean_done),
      .irq               (unit_irq)
  );

endmodule
