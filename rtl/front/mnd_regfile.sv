// ============================================================================
// mnd_regfile.sv : APB4 register file
// ============================================================================

module mnd_regfile
  import mnd_pkg::*;
  import mnd_reg_pkg::*;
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

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    // Only PPROT[1] matters: privilege and instruction accesses are served alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Settings to the units
    mnd_cfg_if.regfile cfg,

    // Slice events
    input mnd_count_evt_t [NUM_SLICES-1:0] count_evt,
    input mnd_err_evt_t   [NUM_SLICES-1:0] err_evt,
    input mnd_err_sum_t   [NUM_SLICES-1:0] err_sum,
    input logic           [NUM_SLICES-1:0] slice_init_done,
    input logic           [NUM_SLICES-1:0] slice_poison_full,

    // Poison table contents for readback
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0]                  poison_valid,
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line,

    // Memory port response errors
    input mnd_mem_err_t [NUM_MEM_PORTS-1:0] mem_err,

    // Admission generation drain
    input logic [NUM_PORTS-1:0] old_gen_busy,

    // Prefetches held per generation
    input logic [ NUM_PORTS-1:0][1:0] port_pf_gen_busy,
    input logic [           1:0]      router_pf_gen_busy,
    input logic [NUM_SLICES-1:0][1:0] slice_pf_gen_busy,

    // Prefetch counter events
    input mnd_pf_evt_t [ NUM_PORTS-1:0] router_pf_issue,
    input mnd_pf_evt_t [ NUM_PORTS-1:0] router_pf_drop,
    input mnd_pf_evt_t [NUM_SLICES-1:0] slice_pf,
    input mnd_pf_evt_t [NUM_SLICES-1:0] slice_pf_timeout,

    // Maintenance engine
    output logic                         maint_start,
    output mnd_maint_cmd_t               maint_cmd,
    output logic           [SLICE_W-1:0] maint_slice,
    input  logic                         maint_busy,
    input  logic                         maint_done,

    // Region remap sequence
    output logic                 remap_clean_start,
    output logic [ADDR_W-12-1:0] remap_old_base,
    output logic [ADDR_W-12-1:0] remap_old_limit,
    output logic                 remap_old_enable,
    output logic [ADDR_W-12-1:0] remap_new_base,
    output logic [ADDR_W-12-1:0] remap_new_limit,
    output logic                 remap_new_enable,
    input  logic                 remap_clean_done,

    output logic irq
);

  mnd_reg_write_if reg_write ();

  mnd_part_cfg_t   [  NUM_PARTS-1:0]                                  shadow;
  logic            [  NUM_PARTS-1:0][               31:0]             epoch_timer;
  logic            [  NUM_PORTS-1:0][QOS_MAP_ENTRIES-1:0][PART_W-1:0] qos_map;
  mnd_region_t     [NUM_REGIONS-1:0]                                  region_shadow;
  mnd_pf_cfg_t     [  NUM_PARTS-1:0]                                  pf_shadow;
  logic            [NUM_REGIONS-1:0]                                  pf_disable;

  logic                                                               init_done;
  logic                                                               accept;
  logic                                                               part_en;
  logic                                                               gen;
  logic            [  NUM_PARTS-1:0]                                  commit;
  mnd_part_cfg_t   [  NUM_PARTS-1:0]                                  active;
  mnd_pf_cfg_t     [  NUM_PARTS-1:0]                                  pf_active;
  logic            [  NUM_PARTS-1:0]                                  part_change;
  logic                                                               pf_drain_busy;
  logic            [  NUM_PARTS-1:0][        EPOCH_W-1:0]             epoch_count;
  logic            [  NUM_PARTS-1:0]                                  epoch_pulse;
  mnd_region_t     [NUM_REGIONS-1:0]                                  region_active;
  logic                                                               remap_busy;
  logic                                                               remap_refused;
  logic            [   REGION_W-1:0]                                  remap_region;
  mnd_maint_regs_t                                                    maint_regs;
  logic                                                               maint_done_irq;

  logic            [  COUNTER_W-1:0]                                  counter_read;
  logic            [  COUNTER_W-1:0]                                  pf_counter_read;
  mnd_err_evt_t                                                       errlog;
  logic            [    SLICE_W-1:0]                                  errlog_slice;
  logic                                                               errlog_overflow;
  logic            [      IRQ_W-1:0]                                  irq_status;
  logic            [      IRQ_W-1:0]                                  irq_enable;

  // ==========================================================================
  // APB access and settings storage
  // ==========================================================================

  mnd_reg_apb #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS),
      .NUM_SETS     (NUM_SETS),
      .NUM_WAYS     (NUM_WAYS),
      .NUM_MSHRS    (NUM_MSHRS)
  ) u_apb (
      .clk              (clk),
      .rst_n            (rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .reg_write        (reg_write),
      .shadow           (shadow),
      .epoch_timer      (epoch_timer),
      .qos_map          (qos_map),
      .region_shadow    (region_shadow),
      .pf_shadow        (pf_shadow),
      .pf_disable       (pf_disable),
      .init_done        (init_done),
      .part_en          (part_en),
      .gen              (gen),
      .commit           (commit),
      .active           (active),
      .pf_active        (pf_active),
      .epoch_count      (epoch_count),
      .region_active    (region_active),
      .remap_busy       (remap_busy),
      .remap_refused    (remap_refused),
      .remap_region     (remap_region),
      .maint_regs       (maint_regs),
      .maint_busy       (maint_busy),
      .old_gen_busy     (old_gen_busy),
      .pf_drain_busy    (pf_drain_busy),
      .counter_read     (counter_read),
      .pf_counter_read  (pf_counter_read),
      .errlog           (errlog),
      .errlog_slice     (errlog_slice),
      .errlog_overflow  (errlog_overflow),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .slice_poison_full(slice_poison_full),
      .poison_valid     (poison_valid),
      .poison_line      (poison_line)
  );

  // ==========================================================================
  // Epochs, generations, maintenance and remap
  // ==========================================================================

  mnd_reg_control #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_control (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_write         (reg_write),
      .shadow            (shadow),
      .pf_shadow         (pf_shadow),
      .epoch_timer       (epoch_timer),
      .region_shadow     (region_shadow),
      .init_done         (init_done),
      .accept            (accept),
      .part_en           (part_en),
      .gen               (gen),
      .commit            (commit),
      .active            (active),
      .pf_active         (pf_active),
      .epoch_count       (epoch_count),
      .epoch_pulse       (epoch_pulse),
      .part_change       (part_change),
      .region_active     (region_active),
      .remap_busy        (remap_busy),
      .remap_refused     (remap_refused),
      .remap_region      (remap_region),
      .maint_regs        (maint_regs),
      .slice_init_done   (slice_init_done),
      .old_gen_busy      (old_gen_busy),
      .port_pf_gen_busy  (port_pf_gen_busy),
      .router_pf_gen_busy(router_pf_gen_busy),
      .slice_pf_gen_busy (slice_pf_gen_busy),
      .pf_drain_busy     (pf_drain_busy),
      .maint_start       (maint_start),
      .maint_cmd         (maint_cmd),
      .maint_slice       (maint_slice),
      .maint_busy        (maint_busy),
      .maint_done        (maint_done),
      .maint_done_irq    (maint_done_irq),
      .remap_clean_start (remap_clean_start),
      .remap_old_base    (remap_old_base),
      .remap_old_limit   (remap_old_limit),
      .remap_old_enable  (remap_old_enable),
      .remap_new_base    (remap_new_base),
      .remap_new_limit   (remap_new_limit),
      .remap_new_enable  (remap_new_enable),
      .remap_clean_done  (remap_clean_done),
      .poison_valid      (poison_valid),
      .poison_line       (poison_line)
  );

  // ==========================================================================
  // Counters, error log and interrupt
  // ==========================================================================

  mnd_reg_counters #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_SLICES   (NUM_SLICES),
      .NUM_MEM_PORTS(NUM_MEM_PORTS)
  ) u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_write        (reg_write),
      .count_evt        (count_evt),
      .err_evt          (err_evt),
      .err_sum          (err_sum),
      .slice_poison_full(slice_poison_full),
      .mem_err          (mem_err),
      .maint_done_irq   (maint_done_irq),
      .router_pf_issue  (router_pf_issue),
      .router_pf_drop   (router_pf_drop),
      .slice_pf         (slice_pf),
      .slice_pf_timeout (slice_pf_timeout),
      .read_addr        (paddr),
      .counter_read     (counter_read),
      .pf_counter_read  (pf_counter_read),
      .errlog           (errlog),
      .errlog_slice     (errlog_slice),
      .errlog_overflow  (errlog_overflow),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .irq              (irq)
  );

  // ==========================================================================
  // Broadcast
  // ==========================================================================

  for (genvar port = 0; port < MAX_PORTS; port++) begin : gen_qos_out
    for (genvar entry = 0; entry < QOS_MAP_ENTRIES; entry++) begin : gen_entry
      if (port < NUM_PORTS) begin : gen_used
        assign cfg.qos_map[port][entry] = qos_map[port][entry];
      end else begin : gen_unused
        assign cfg.qos_map[port][entry] = '0;
      end
    end
  end

  always_comb begin
    cfg.part_en     = part_en;
    cfg.gen         = gen;
    cfg.accept      = accept;
    cfg.epoch_pulse = epoch_pulse;
    cfg.part_change = part_change;
    cfg.pf_disable  = pf_disable;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      cfg.part_cfg[part] = active[part];
      cfg.max_age[part]  = active[part].max_age;
      cfg.pf_cfg[part]   = pf_active[part];
    end
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      cfg.region[region] = region_active[region];
    end
  end

endmodule
