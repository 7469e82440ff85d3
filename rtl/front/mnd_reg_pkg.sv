// ============================================================================
// mnd_reg_pkg.sv : register map, field packing and record types
// ============================================================================

package mnd_reg_pkg;
  import mnd_pkg::*;

  // ==========================================================================
  // Address map
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_GEOMETRY = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH_ADVANCE = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CTRL = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_BASE_LO = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_BASE_HI = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_LIM_LO = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_LIM_HI = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_SEL = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_REMAP_CTRL = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_PF_DISABLE = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_STATUS = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_LO = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_HI = 16'h0058;

  localparam logic [APB_ADDR_W-1:0] PART_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] QOS_BASE = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] REGION_BASE = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] COUNTER_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] POISON_BASE = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] PF_COUNTER_BASE = 16'h0600;
  localparam logic [APB_ADDR_W-1:0] PF_COUNTER_END = 16'h0700;

  localparam logic [31:0] ID_VALUE = 32'h4D4E_4443;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // ==========================================================================
  // Counters and interrupts
  // ==========================================================================

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned CNT_HIT = 0;
  localparam int unsigned CNT_MISS = 1;
  localparam int unsigned CNT_BYPASS = 2;
  localparam int unsigned CNT_PROT_OVF = 3;
  localparam int unsigned CNT_ERR_CORR = 4;
  localparam int unsigned CNT_ERR_UNCORR = 5;

  localparam int unsigned PF_COUNTERS = 5;
  localparam int unsigned PF_CNT_ISSUED = 0;
  localparam int unsigned PF_CNT_PRESENT = 1;
  localparam int unsigned PF_CNT_FILLED = 2;
  localparam int unsigned PF_CNT_DROPPED = 3;
  localparam int unsigned PF_CNT_USEFUL = 4;

  localparam int unsigned IRQ_ERR_UNCORR = 0;
  localparam int unsigned IRQ_LOST_DATA = 1;
  localparam int unsigned IRQ_POISON_FULL = 2;
  localparam int unsigned IRQ_MAINT_DONE = 3;
  localparam int unsigned IRQ_MEM_RESP = 4;
  localparam int unsigned IRQ_W = 5;

  localparam int unsigned PAGE_W = ADDR_W - 12;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Register write in the access phase; data is already masked by PSTRB
  typedef struct packed {
    logic                  valid;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
    logic [3:0]            strb;
    logic [31:0]           mask;
  } mnd_reg_write_t;

  // Maintenance command registers as software wrote them
  typedef struct packed {
    logic [1:0]             op;
    logic [1:0]             kind;
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_ADDR_W-1:0] limit;
    logic [PART_W-1:0]      part;
    logic [WAY_W-1:0]       way;
    logic [SET_W-1:0]       set;
    logic [SLICE_W-1:0]     slice;
  } mnd_maint_regs_t;

  // ==========================================================================
  // Field packing
  // ==========================================================================

  function automatic logic [31:0] merge_word(input logic [31:0] old_word,
                                             input logic [31:0] new_word, input logic [31:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // The way mask has a register of its own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] policy_word(input mnd_part_cfg_t part_cfg);
    logic [31:0] word;
    word        = '0;
    word[0]     = part_cfg.read_alloc;
    word[1]     = part_cfg.write_alloc;
    word[2]     = part_cfg.stash_en;
    word[7:4]   = part_cfg.prot_cap;
    word[11:8]  = part_cfg.max_age;
    word[13:12] = part_cfg.lat_class;
    return word;
  endfunction

  // Bits outside the policy fields are dropped
  function automatic mnd_part_cfg_t policy_merge(
      input mnd_part_cfg_t old_cfg, input logic [31:0] new_word, input logic [31:0] mask);
    logic          [31:0] word;
    mnd_part_cfg_t        next_cfg;
    word                 = merge_word(policy_word(old_cfg), new_word, mask);
    next_cfg             = old_cfg;
    next_cfg.read_alloc  = word[0];
    next_cfg.write_alloc = word[1];
    next_cfg.stash_en    = word[2];
    next_cfg.prot_cap    = word[7:4];
    next_cfg.max_age     = word[11:8];
    next_cfg.lat_class   = mnd_class_e'((word[13:12] == 2'd3) ? 2'd2 : word[13:12]);
    return next_cfg;
  endfunction

  // Prefetch settings, DISTANCE as written
  function automatic logic [31:0] prefetch_word(input mnd_pf_cfg_t pf_cfg);
    logic [31:0] word;
    word               = '0;
    word[0]            = pf_cfg.enable;
    word[8+:PF_DIST_W] = pf_cfg.distance;
    return word;
  endfunction

  function automatic mnd_pf_cfg_t prefetch_merge(
      input mnd_pf_cfg_t old_cfg, input logic [31:0] new_word, input logic [31:0] mask);
    logic        [31:0] word;
    mnd_pf_cfg_t        next_cfg;
    word              = merge_word(prefetch_word(old_cfg), new_word, mask);
    next_cfg.enable   = word[0];
    next_cfg.distance = word[8+:PF_DIST_W];
    return next_cfg;
  endfunction

  // DISTANCE in force: 0 acts as 1, above PF_MAX_DIST as PF_MAX_DIST
  function automatic mnd_pf_cfg_t prefetch_clamp(input mnd_pf_cfg_t pf_cfg);
    mnd_pf_cfg_t clamped;
    clamped = pf_cfg;
    if (pf_cfg.distance == '0) begin
      clamped.distance = PF_DIST_W'(1);
    end else if (pf_cfg.distance > PF_DIST_W'(PF_MAX_DIST)) begin
      clamped.distance = PF_DIST_W'(PF_MAX_DIST);
    end
    return clamped;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
