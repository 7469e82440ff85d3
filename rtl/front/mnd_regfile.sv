// ============================================================================
// mnd_regfile.sv : APB4 registers, partition epochs, counters and error log
// ============================================================================

module mnd_regfile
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
    input logic           [NUM_SLICES-1:0] slice_init_done,
    input logic           [NUM_SLICES-1:0] slice_poison_full,

    // Poison table contents for readback
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0]                  poison_valid,
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line,

    // Admission generation drain
    input logic [NUM_PORTS-1:0] old_gen_busy,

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
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_STATUS = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_LO = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_HI = 16'h0058;

  localparam logic [APB_ADDR_W-1:0] PART_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] QOS_BASE = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] REGION_BASE = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] COUNTER_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] POISON_BASE = 16'h0500;

  localparam logic [31:0] ID_VALUE = 32'h4D4E_4443;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned CNT_HIT = 0;
  localparam int unsigned CNT_MISS = 1;
  localparam int unsigned CNT_BYPASS = 2;
  localparam int unsigned CNT_PROT_OVF = 3;
  localparam int unsigned CNT_ERR_CORR = 4;
  localparam int unsigned CNT_ERR_UNCORR = 5;
  localparam int unsigned SLICE_COUNT_W = $clog2(NUM_SLICES + 1);
  localparam int unsigned PAGE_W = ADDR_W - 12;
  localparam int unsigned PORT_SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned SLICE_SEL_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  localparam int unsigned IRQ_ERR_UNCORR = 0;
  localparam int unsigned IRQ_LOST_DATA = 1;
  localparam int unsigned IRQ_POISON_FULL = 2;
  localparam int unsigned IRQ_MAINT_DONE = 3;
  localparam int unsigned IRQ_W = 4;

  // ==========================================================================
  // Register state
  // ==========================================================================

  logic                            part_en_q;
  logic                            gen_q;
  logic                            gen_flip_pending_q;
  logic          [  NUM_PARTS-1:0] commit_q;
  logic          [      IRQ_W-1:0] irq_status_q;
  logic          [      IRQ_W-1:0] irq_enable_q;

  mnd_part_cfg_t                   shadow_q           [  NUM_PARTS];
  mnd_part_cfg_t                   active_q           [  NUM_PARTS];
  logic          [           31:0] epoch_timer_q      [  NUM_PARTS];
  logic          [           31:0] epoch_elapsed_q    [  NUM_PARTS];
  logic          [    EPOCH_W-1:0] epoch_count_q      [  NUM_PARTS];
  logic          [  NUM_PARTS-1:0] epoch_pulse_q;

  logic          [     PART_W-1:0] qos_map_q          [  NUM_PORTS] [QOS_MAP_ENTRIES];

  mnd_region_t                     region_shadow_q    [NUM_REGIONS];
  mnd_region_t                     region_active_q    [NUM_REGIONS];

  logic          [  COUNTER_W-1:0] counter_q          [  NUM_PARTS] [       COUNTERS];

  logic                            errlog_overflow_q;
  mnd_err_evt_t                    errlog_q;
  logic          [    SLICE_W-1:0] errlog_slice_q;

  logic          [            1:0] maint_op_q;
  logic          [            1:0] maint_kind_q;
  logic          [LINE_ADDR_W-1:0] maint_base_q;
  logic          [LINE_ADDR_W-1:0] maint_limit_q;
  logic          [     PART_W-1:0] maint_part_q;
  logic          [      WAY_W-1:0] maint_way_q;
  logic          [      SET_W-1:0] maint_set_q;
  logic          [    SLICE_W-1:0] maint_slice_q;

  // Region remap sequence
  typedef enum logic [2:0] {
    REMAP_IDLE,
    REMAP_FLIP,
    REMAP_DRAIN,
    REMAP_CLEAN,
    REMAP_WAIT_CLEAN,
    REMAP_APPLY
  } remap_state_e;

  remap_state_e                remap_state_q;
  logic         [REGION_W-1:0] remap_region_q;

  logic                        init_done_q;

  // ==========================================================================
  // APB decode, registered in the setup phase
  // ==========================================================================

  logic                        setup_phase;
  logic                        access_phase;
  logic                        secure;
  logic         [        31:0] read_value;
  logic                        read_secure_only;
  logic                        read_mapped;
  logic                        write_allowed_kind;
  logic                        write_mapped;
  logic         [        31:0] prdata_q;
  logic                        pslverr_q;
  logic         [        31:0] strobe_mask;

  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable;
  assign secure       = !pprot[1];
  assign strobe_mask  = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Field packing; the way mask has a register of its own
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
  /* verilator lint_on UNUSEDSIGNAL */

  // Read mux and access classification
  always_comb begin
    logic [         7:0] offset;
    logic [REGION_W-1:0] index;
    logic [  PART_W-1:0] part;
    logic [         2:0] counter;

    read_value         = '0;
    read_secure_only   = 1'b0;
    read_mapped        = 1'b1;
    write_allowed_kind = 1'b1;
    write_mapped       = 1'b1;
    offset             = '0;
    index              = 0;
    part               = 0;
    counter            = 0;

    if (paddr[1:0] != 2'b00) begin
      read_mapped  = 1'b0;
      write_mapped = 1'b0;
    end else if (paddr < PART_BASE) begin
      case (paddr)
        ADDR_ID: begin
          read_value         = ID_VALUE;
          write_allowed_kind = 1'b0;
        end
        ADDR_VERSION: begin
          read_value         = VERSION_VALUE;
          write_allowed_kind = 1'b0;
        end
        ADDR_BUILD: begin
          read_value[7:0]    = 8'(NUM_SLICES);
          read_value[15:8]   = 8'(NUM_PORTS);
          read_value[23:16]  = 8'(NUM_MEM_PORTS);
          read_value[31:24]  = 8'($clog2(NUM_SETS));
          write_allowed_kind = 1'b0;
        end
        ADDR_GEOMETRY: begin
          read_value[7:0]    = 8'(NUM_WAYS);
          read_value[15:8]   = 8'(NUM_MSHRS);
          write_allowed_kind = 1'b0;
        end
        ADDR_STATUS: begin
          read_value[0]      = init_done_q;
          read_value[1]      = |old_gen_busy;
          read_value[2]      = remap_state_q != REMAP_IDLE;
          read_value[3]      = maint_busy;
          read_value[4]      = |slice_poison_full;
          read_value[5]      = gen_q;
          write_allowed_kind = 1'b0;
        end
        ADDR_CTRL: read_value[0] = part_en_q;
        ADDR_EPOCH_ADVANCE: read_value = '0;
        ADDR_COMMIT: read_value[NUM_PARTS-1:0] = commit_q;
        ADDR_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status_q;
        ADDR_IRQ_ENABLE: read_value[IRQ_W-1:0] = irq_enable_q;
        ADDR_MAINT_CTRL: begin
          read_value[1:0] = maint_op_q;
          read_value[3:2] = maint_kind_q;
          read_value[31]  = maint_busy;
        end
        ADDR_MAINT_BASE_LO: read_value = {maint_base_q[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}};
        ADDR_MAINT_BASE_HI:
        read_value[ADDR_W-32-1:0] = maint_base_q[LINE_ADDR_W-1:32-LINE_OFFSET_W];
        ADDR_MAINT_LIM_LO: read_value = {maint_limit_q[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}};
        ADDR_MAINT_LIM_HI:
        read_value[ADDR_W-32-1:0] = maint_limit_q[LINE_ADDR_W-1:32-LINE_OFFSET_W];
        ADDR_MAINT_SEL: begin
          read_value[2:0]   = maint_part_q;
          read_value[7:4]   = maint_way_q;
          read_value[24:16] = maint_set_q;
          read_value[30:28] = maint_slice_q;
        end
        ADDR_REMAP_CTRL: begin
          read_value[REGION_W-1:0] = remap_region_q;
          read_value[31]           = remap_state_q != REMAP_IDLE;
        end
        ADDR_ERRLOG_STATUS: begin
          read_secure_only  = 1'b1;
          read_value[0]     = errlog_q.valid;
          read_value[1]     = errlog_overflow_q;
          read_value[7:4]   = errlog_q.kind;
          read_value[10:8]  = errlog_slice_q;
          read_value[14:12] = errlog_q.part;
          read_value[19:16] = errlog_q.way;
          read_value[28:20] = errlog_q.set;
        end
        ADDR_ERRLOG_LO: begin
          read_secure_only   = 1'b1;
          read_value         = {errlog_q.line[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}};
          write_allowed_kind = 1'b0;
        end
        ADDR_ERRLOG_HI: begin
          read_secure_only = 1'b1;
          read_value[ADDR_W-32-1:0] = errlog_q.line[LINE_ADDR_W-1:32-LINE_OFFSET_W];
          write_allowed_kind = 1'b0;
        end
        default: begin
          read_mapped  = 1'b0;
          write_mapped = 1'b0;
        end
      endcase
    end else if (paddr < QOS_BASE) begin
      // Partition settings
      offset           = 8'(paddr - PART_BASE);
      part             = offset[7:5];
      read_secure_only = 1'b1;
      case (offset[4:0])
        5'h00: read_value[MAX_WAYS-1:0] = shadow_q[part].way_mask;
        5'h04: read_value = policy_word(shadow_q[part]);
        5'h08: read_value = epoch_timer_q[part];
        5'h0C: begin
          read_value[MAX_WAYS-1:0] = active_q[part].way_mask;
          write_allowed_kind       = 1'b0;
        end
        5'h10: begin
          read_value         = policy_word(active_q[part]);
          write_allowed_kind = 1'b0;
        end
        5'h14: begin
          read_value[EPOCH_W-1:0] = epoch_count_q[part];
          write_allowed_kind      = 1'b0;
        end
        default: begin
          read_mapped  = 1'b0;
          write_mapped = 1'b0;
        end
      endcase
    end else if (paddr < REGION_BASE) begin
      // QoS maps
      offset           = 8'(paddr - QOS_BASE);
      read_secure_only = 1'b1;
      if (int'(offset[7:6]) < NUM_PORTS) begin
        for (int unsigned entry = 0; entry < 8; entry++) begin
          read_value[entry*4+:PART_W] = qos_map_q[PORT_SEL_W'(offset[7:6])][{
            offset[5:2], 3'(entry)
          }];
        end
      end else begin
        read_mapped  = 1'b0;
        write_mapped = 1'b0;
      end
    end else if (paddr < COUNTER_BASE) begin
      // Region table
      offset = 8'(paddr - REGION_BASE);
      index  = offset[7:4];
      case (offset[3:0])
        4'h0: read_value[PAGE_W-1:0] = region_shadow_q[index].base;
        4'h4: read_value[PAGE_W-1:0] = region_shadow_q[index].limit;
        4'h8: begin
          read_value[0]   = region_shadow_q[index].enable;
          read_value[1]   = region_shadow_q[index].pinned;
          read_value[6:4] = region_shadow_q[index].slice;
        end
        default: begin
          read_value[0]      = region_active_q[index].enable;
          read_value[1]      = region_active_q[index].pinned;
          read_value[6:4]    = region_active_q[index].slice;
          write_allowed_kind = 1'b0;
        end
      endcase
    end else if (paddr < POISON_BASE) begin
      // Counters
      offset           = 8'(paddr - COUNTER_BASE);
      part             = offset[7:5];
      counter          = offset[4:2];
      read_secure_only = 1'b1;
      if (int'(counter) < COUNTERS) begin
        read_value = counter_q[part][counter];
      end else begin
        read_mapped  = 1'b0;
        write_mapped = 1'b0;
      end
    end else if (paddr < POISON_BASE + 16'h0100) begin
      // Poison table
      offset             = 8'(paddr - POISON_BASE);
      index              = REGION_W'(offset[7:5]);
      read_secure_only   = 1'b1;
      write_allowed_kind = 1'b0;
      if (int'(index) < NUM_SLICES && int'(offset[4:3]) < POISON_ENTRIES) begin
        if (!offset[2]) begin
          read_value[0] = poison_valid[SLICE_SEL_W'(index)][offset[4:3]];
          read_value[31:LINE_OFFSET_W] =
              poison_line[SLICE_SEL_W'(index)][offset[4:3]][31-LINE_OFFSET_W:0];
        end else begin
          read_value[ADDR_W-32-1:0] =
              poison_line[SLICE_SEL_W'(index)][offset[4:3]][LINE_ADDR_W-1:32-LINE_OFFSET_W];
        end
      end else begin
        read_mapped  = 1'b0;
        write_mapped = 1'b0;
      end
    end else begin
      read_mapped  = 1'b0;
      write_mapped = 1'b0;
    end
  end

  // Access outcome, decided in the setup phase and presented in the access phase
  logic write_ok_d;
  logic error_d;
  logic write_ok_q;

  always_comb begin
    write_ok_d = 1'b0;
    error_d    = 1'b0;
    if (pwrite) begin
      write_ok_d = write_mapped && write_allowed_kind && secure;
      error_d    = !write_ok_d;
    end else begin
      error_d = !read_mapped || (read_secure_only && !secure);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q   <= '0;
      pslverr_q  <= 1'b0;
      write_ok_q <= 1'b0;
    end else if (setup_phase) begin
      prdata_q   <= (pwrite || error_d) ? '0 : read_value;
      pslverr_q  <= error_d;
      write_ok_q <= write_ok_d;
    end
  end

  assign pready  = rst_n;
  assign prdata  = access_phase ? prdata_q : '0;
  assign pslverr = access_phase && pslverr_q;

  // ==========================================================================
  // Register writes, in the access phase
  // ==========================================================================

  logic        write_strobe;
  logic [31:0] write_data;

  assign write_strobe = access_phase && pwrite && write_ok_q;
  assign write_data   = pwdata & strobe_mask;

  function automatic logic [31:0] merge_word(input logic [31:0] old_word,
                                             input logic [31:0] new_word, input logic [31:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // Bits outside the policy fields are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mnd_part_cfg_t policy_merge(
      input mnd_part_cfg_t old_cfg, input logic [31:0] new_word, input logic [31:0] mask);
    logic [31:0] word;
    mnd_part_cfg_t next_cfg;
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
  /* verilator lint_on UNUSEDSIGNAL */

  // Drain tracking. The ports' busy flags follow cfg.gen, so they are not
  // trusted in the cycle right after a flip.
  logic gen_change;
  logic drain_busy_q;
  logic gen_recent_q;
  logic drained;

  assign drained = !drain_busy_q && !gen_recent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_busy_q <= 1'b0;
      gen_recent_q <= 1'b0;
    end else begin
      drain_busy_q <= |old_gen_busy;
      gen_recent_q <= gen_flip_pending_q && drained && !gen_change;
    end
  end

  // Global control
  logic                 ctrl_write;
  logic                 epoch_advance_write;
  logic [NUM_PARTS-1:0] epoch_advance;
  logic [NUM_PARTS-1:0] epoch_boundary;
  logic [NUM_PARTS-1:0] commit_changes;

  assign ctrl_write          = write_strobe && paddr == ADDR_CTRL;
  assign epoch_advance_write = write_strobe && paddr == ADDR_EPOCH_ADVANCE;
  assign epoch_advance       = epoch_advance_write ? write_data[NUM_PARTS-1:0] : '0;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      epoch_boundary[part] = epoch_advance[part] ||
          (epoch_timer_q[part] != '0 && epoch_elapsed_q[part] + 32'd1 >= epoch_timer_q[part]);
      commit_changes[part] = epoch_boundary[part] && commit_q[part] &&
          (shadow_q[part] != active_q[part]);
    end
  end

  assign gen_change = (|commit_changes) || (ctrl_write && pstrb[0] && write_data[0] != part_en_q) ||
      remap_state_q == REMAP_FLIP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_en_q          <= 1'b0;
      gen_q              <= 1'b0;
      gen_flip_pending_q <= 1'b0;
      commit_q           <= '0;
      irq_enable_q       <= '0;
      epoch_pulse_q      <= '0;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        shadow_q[part].way_mask    <= '1;
        shadow_q[part].read_alloc  <= 1'b1;
        shadow_q[part].write_alloc <= 1'b1;
        shadow_q[part].stash_en    <= 1'b0;
        shadow_q[part].prot_cap    <= '0;
        shadow_q[part].max_age     <= '0;
        shadow_q[part].lat_class   <= CLASS_BULK;
        active_q[part].way_mask    <= '1;
        active_q[part].read_alloc  <= 1'b1;
        active_q[part].write_alloc <= 1'b1;
        active_q[part].stash_en    <= 1'b0;
        active_q[part].prot_cap    <= '0;
        active_q[part].max_age     <= '0;
        active_q[part].lat_class   <= CLASS_BULK;
        epoch_timer_q[part]        <= '0;
        epoch_elapsed_q[part]      <= '0;
        epoch_count_q[part]        <= '0;
      end
    end else begin
      epoch_pulse_q <= epoch_boundary;

      if (ctrl_write && write_data[0] != part_en_q && pstrb[0]) begin
        part_en_q <= write_data[0];
      end

      // Commit flags set by software, cleared at the boundary
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (epoch_boundary[part]) begin
          commit_q[part] <= 1'b0;
          epoch_count_q[part] <= epoch_count_q[part] + 1'b1;
          epoch_elapsed_q[part] <= '0;
          if (commit_q[part]) begin
            active_q[part] <= shadow_q[part];
          end
        end else begin
          if (write_strobe && paddr == ADDR_COMMIT && write_data[part]) begin
            commit_q[part] <= 1'b1;
          end
          if (epoch_timer_q[part] != '0) begin
            epoch_elapsed_q[part] <= epoch_elapsed_q[part] + 32'd1;
          end
        end
      end

      // A second change while the first still drains waits, so that the two
      // generations never mix
      if (gen_change) begin
        gen_flip_pending_q <= 1'b1;
      end else if (gen_flip_pending_q && drained) begin
        gen_flip_pending_q <= 1'b0;
        gen_q              <= !gen_q;
      end

      if (write_strobe && paddr == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= IRQ_W'(merge_word(32'(irq_enable_q), write_data, strobe_mask));
      end

      // Partition shadow settings
      if (write_strobe && paddr >= PART_BASE && paddr < QOS_BASE) begin
        for (int unsigned part = 0; part < NUM_PARTS; part++) begin
          if (int'(paddr[7:5]) == part) begin
            case (paddr[4:0])
              5'h00:
              shadow_q[part].way_mask <= MAX_WAYS'(merge_word(
                  32'(shadow_q[part].way_mask), write_data, strobe_mask
              ));
              5'h04: shadow_q[part] <= policy_merge(shadow_q[part], write_data, strobe_mask);
              5'h08:
              epoch_timer_q[part] <= merge_word(epoch_timer_q[part], write_data, strobe_mask);
              default: ;
            endcase
          end
        end
      end
    end
  end

  // QoS maps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned entry = 0; entry < QOS_MAP_ENTRIES; entry++) begin
          qos_map_q[port][entry] <= '0;
        end
      end
    end else if (write_strobe && paddr >= QOS_BASE && paddr < REGION_BASE) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (int'(paddr[7:6]) == port) begin
          for (int unsigned entry = 0; entry < 8; entry++) begin
            if (pstrb[entry/2]) begin
              qos_map_q[port][{paddr[5:2], 3'(entry)}] <= write_data[entry*4+:PART_W];
            end
          end
        end
      end
    end
  end

  // Region shadow entries and the remap sequence
  logic remap_start;

  assign remap_start = write_strobe && paddr == ADDR_REMAP_CTRL && write_data[31] &&
      remap_state_q == REMAP_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remap_state_q  <= REMAP_IDLE;
      remap_region_q <= '0;
      for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
        region_shadow_q[region] <= '0;
        region_active_q[region] <= '0;
      end
    end else begin
      if (write_strobe && paddr >= REGION_BASE && paddr < COUNTER_BASE) begin
        for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
          if (int'(paddr[7:4]) == region) begin
            case (paddr[3:0])
              4'h0:
              region_shadow_q[region].base <= PAGE_W'(merge_word(
                  32'(region_shadow_q[region].base), write_data, strobe_mask
              ));
              4'h4:
              region_shadow_q[region].limit <= PAGE_W'(merge_word(
                  32'(region_shadow_q[region].limit), write_data, strobe_mask
              ));
              4'h8:
              if (pstrb[0]) begin
                region_shadow_q[region].enable <= write_data[0];
                region_shadow_q[region].pinned <= write_data[1];
                region_shadow_q[region].slice  <= write_data[6:4];
              end
              default: ;
            endcase
          end
        end
      end

      case (remap_state_q)
        REMAP_IDLE: begin
          if (remap_start) begin
            remap_region_q <= write_data[REGION_W-1:0];
            remap_state_q  <= REMAP_FLIP;
          end
        end
        REMAP_FLIP: remap_state_q <= REMAP_DRAIN;
        REMAP_DRAIN: begin
          if (!gen_flip_pending_q && drained) begin
            remap_state_q <= REMAP_CLEAN;
          end
        end
        REMAP_CLEAN: begin
          if (!maint_busy) begin
            remap_state_q <= REMAP_WAIT_CLEAN;
          end
        end
        REMAP_WAIT_CLEAN: begin
          if (remap_clean_done) begin
            remap_state_q <= REMAP_APPLY;
          end
        end
        REMAP_APPLY: begin
          region_active_q[remap_region_q] <= region_shadow_q[remap_region_q];
          remap_state_q                   <= REMAP_IDLE;
        end
        default:    remap_state_q <= REMAP_IDLE;
      endcase
    end
  end

  assign remap_clean_start = remap_state_q == REMAP_CLEAN && !maint_busy;
  assign remap_old_base    = region_active_q[remap_region_q].base;
  assign remap_old_limit   = region_active_q[remap_region_q].limit;
  assign remap_old_enable  = region_active_q[remap_region_q].enable;
  assign remap_new_base    = region_shadow_q[remap_region_q].base;
  assign remap_new_limit   = region_shadow_q[remap_region_q].limit;
  assign remap_new_enable  = region_shadow_q[remap_region_q].enable;

  // Maintenance command registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_op_q    <= '0;
      maint_kind_q  <= '0;
      maint_base_q  <= '0;
      maint_limit_q <= '0;
      maint_part_q  <= '0;
      maint_way_q   <= '0;
      maint_set_q   <= '0;
      maint_slice_q <= '0;
    end else if (write_strobe) begin
      case (paddr)
        ADDR_MAINT_CTRL: begin
          if (pstrb[0]) begin
            maint_op_q   <= write_data[1:0];
            maint_kind_q <= write_data[3:2];
          end
        end
        ADDR_MAINT_BASE_LO:
        maint_base_q[31-LINE_OFFSET_W:0] <= merge_word(
            {maint_base_q[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}}, write_data, strobe_mask
        ) [31:LINE_OFFSET_W];
        ADDR_MAINT_BASE_HI:
        if (pstrb[0]) maint_base_q[LINE_ADDR_W-1:32-LINE_OFFSET_W] <= write_data[ADDR_W-32-1:0];
        ADDR_MAINT_LIM_LO:
        maint_limit_q[31-LINE_OFFSET_W:0] <= merge_word(
            {maint_limit_q[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}}, write_data, strobe_mask
        ) [31:LINE_OFFSET_W];
        ADDR_MAINT_LIM_HI:
        if (pstrb[0]) maint_limit_q[LINE_ADDR_W-1:32-LINE_OFFSET_W] <= write_data[ADDR_W-32-1:0];
        ADDR_MAINT_SEL: begin
          if (pstrb[0]) begin
            maint_part_q <= write_data[2:0];
            maint_way_q  <= write_data[7:4];
          end
          if (pstrb[2]) begin
            maint_set_q[7:0] <= write_data[23:16];
          end
          if (pstrb[3]) begin
            maint_set_q[8] <= write_data[24];
            maint_slice_q  <= write_data[30:28];
          end
        end
        default: ;
      endcase
    end
  end

  // Reclaim walk after a mask reduction or PART_EN rising, once the
  // transactions admitted under the old settings have drained
  logic software_start;
  logic reclaim_trigger;
  logic reclaim_pending_q;
  logic reclaim_start;
  logic reclaim_running_q;

  always_comb begin
    reclaim_trigger = ctrl_write && pstrb[0] && write_data[0] && !part_en_q;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (epoch_boundary[part] && commit_q[part] &&
          (active_q[part].way_mask & ~shadow_q[part].way_mask) != '0) begin
        reclaim_trigger = 1'b1;
      end
    end
  end

  assign software_start = write_strobe && paddr == ADDR_MAINT_CTRL && pstrb[3] &&
      write_data[31] && pstrb[0] && write_data[3:2] != 2'd3 && !maint_busy;
  assign reclaim_start = reclaim_pending_q && !reclaim_trigger && !gen_flip_pending_q &&
      drained && !maint_busy && !software_start &&
      (remap_state_q == REMAP_IDLE || remap_state_q == REMAP_DRAIN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reclaim_pending_q <= 1'b0;
      reclaim_running_q <= 1'b0;
    end else begin
      if (reclaim_trigger) begin
        reclaim_pending_q <= 1'b1;
      end else if (reclaim_start) begin
        reclaim_pending_q <= 1'b0;
      end

      if (reclaim_start) begin
        reclaim_running_q <= 1'b1;
      end else if (maint_done) begin
        reclaim_running_q <= 1'b0;
      end
    end
  end

  assign maint_start = software_start || reclaim_start;
  assign maint_cmd.op = reclaim_start ? MAINT_CLEAN_INV :
      mnd_maint_op_e'((write_data[1:0] == 2'd3) ? 2'd2 : write_data[1:0]);
  assign maint_cmd.kind = reclaim_start ? MAINT_RECLAIM : mnd_maint_kind_e'(write_data[3:2]);
  assign maint_cmd.base = maint_base_q;
  assign maint_cmd.limit = maint_limit_q;
  assign maint_cmd.part = maint_part_q;
  assign maint_cmd.set = maint_set_q;
  assign maint_cmd.way = maint_way_q;
  assign maint_slice = maint_slice_q;

  // ==========================================================================
  // Counters, two stages
  // ==========================================================================

  mnd_count_evt_t [NUM_SLICES-1:0] count_evt_q;
  mnd_err_evt_t   [NUM_SLICES-1:0] err_evt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_evt_q <= '0;
      err_evt_q   <= '0;
    end else begin
      count_evt_q <= count_evt;
      err_evt_q   <= err_evt;
    end
  end

  function automatic logic err_is_corrected(input mnd_err_e kind);
    return kind == ERR_DATA_CORR || kind == ERR_TAG_CORR;
  endfunction

  function automatic logic err_is_uncorrectable(input mnd_err_e kind);
    return kind == ERR_DATA_UNCORR_CLEAN || kind == ERR_DATA_UNCORR_DIRTY || kind == ERR_TAG_UNCORR;
  endfunction

  logic [SLICE_COUNT_W-1:0] increment[NUM_PARTS][COUNTERS];

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
        increment[part][counter] = '0;
      end
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (count_evt_q[slice].valid && count_evt_q[slice].part == PART_W'(part)) begin
          increment[part][CNT_HIT] += SLICE_COUNT_W'(count_evt_q[slice].hit);
          increment[part][CNT_MISS] += SLICE_COUNT_W'(count_evt_q[slice].miss);
          increment[part][CNT_BYPASS] += SLICE_COUNT_W'(count_evt_q[slice].bypass);
          increment[part][CNT_PROT_OVF] += SLICE_COUNT_W'(count_evt_q[slice].prot_overflow);
        end
        if (err_evt_q[slice].valid && err_evt_q[slice].part == PART_W'(part)) begin
          increment[part][CNT_ERR_CORR] += SLICE_COUNT_W'(err_is_corrected(err_evt_q[slice].kind));
          increment[part][CNT_ERR_UNCORR] += SLICE_COUNT_W'(err_is_uncorrectable(
              err_evt_q[slice].kind
          ));
        end
      end
    end
  end

  // Saturating add
  // An increment is at most NUM_SLICES, so only the low bits take a full add.
  // The upper bits are incremented ahead and picked by its carry, which keeps
  // the 32-bit carry off the path from the event registers.
  localparam int unsigned LOW_W = SLICE_COUNT_W;

  logic [COUNTER_W-LOW_W-1:0] upper_next[NUM_PARTS][COUNTERS];
  logic                       upper_full[NUM_PARTS][COUNTERS];

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
        upper_next[part][counter] = counter_q[part][counter][COUNTER_W-1:LOW_W] + 1'b1;
        upper_full[part][counter] = &counter_q[part][counter][COUNTER_W-1:LOW_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
          counter_q[part][counter] <= '0;
        end
      end
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
          logic [LOW_W:0] low_sum;
          low_sum = {1'b0, counter_q[part][counter][LOW_W-1:0]} +
              (LOW_W + 1)'(increment[part][counter]);
          if (write_strobe && paddr == COUNTER_BASE + APB_ADDR_W'(part * 32 + counter * 4)) begin
            counter_q[part][counter] <= '0;
          end else if (low_sum[LOW_W] && upper_full[part][counter]) begin
            counter_q[part][counter] <= '1;
          end else if (low_sum[LOW_W]) begin
            counter_q[part][counter] <= {upper_next[part][counter], low_sum[LOW_W-1:0]};
          end else begin
            counter_q[part][counter] <= {
              counter_q[part][counter][COUNTER_W-1:LOW_W], low_sum[LOW_W-1:0]
            };
          end
        end
      end
    end
  end

  // ==========================================================================
  // Error log and interrupt
  // ==========================================================================

  logic                  err_any;
  logic [   SLICE_W-1:0] err_first_slice;
  logic [NUM_SLICES-1:0] err_valid_vec;
  logic                  err_several;
  logic [     IRQ_W-1:0] irq_set;

  always_comb begin
    err_first_slice = '0;
    err_any         = 1'b0;
    err_several     = 1'b0;
    irq_set         = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      err_valid_vec[slice] = err_evt_q[slice].valid;
    end
    for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
      if (err_valid_vec[slice]) begin
        err_several     = err_any;
        err_any         = 1'b1;
        err_first_slice = SLICE_W'(slice);
      end
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      if (err_evt_q[slice].valid) begin
        case (err_evt_q[slice].kind)
          ERR_DATA_UNCORR_DIRTY, ERR_TAG_UNCORR, ERR_POISON_ENTER: irq_set[IRQ_ERR_UNCORR] = 1'b1;
          ERR_WB_RESP, ERR_MERGE_LOST: irq_set[IRQ_LOST_DATA] = 1'b1;
          ERR_POISON_FULL: irq_set[IRQ_POISON_FULL] = 1'b1;
          default: ;
        endcase
      end
    end
    if (|slice_poison_full) begin
      irq_set[IRQ_POISON_FULL] = 1'b1;
    end
    if (maint_done && !reclaim_running_q) begin
      irq_set[IRQ_MAINT_DONE] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errlog_overflow_q <= 1'b0;
      errlog_q          <= '0;
      errlog_slice_q    <= '0;
      irq_status_q      <= '0;
    end else begin
      if (write_strobe && paddr == ADDR_ERRLOG_STATUS && write_data[0]) begin
        errlog_q.valid    <= 1'b0;
        errlog_overflow_q <= 1'b0;
      end else if (err_any) begin
        if (!errlog_q.valid) begin
          errlog_q          <= err_evt_q[err_first_slice];
          errlog_slice_q    <= err_first_slice;
          errlog_overflow_q <= err_several;
        end else begin
          errlog_overflow_q <= 1'b1;
        end
      end

      if (write_strobe && paddr == ADDR_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~write_data[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Broadcast
  // ==========================================================================

  for (genvar port = 0; port < MAX_PORTS; port++) begin : gen_qos_out
    for (genvar entry = 0; entry < QOS_MAP_ENTRIES; entry++) begin : gen_entry
      if (port < NUM_PORTS) begin : gen_used
        assign cfg.qos_map[port][entry] = qos_map_q[port][entry];
      end else begin : gen_unused
        assign cfg.qos_map[port][entry] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &slice_init_done;
    end
  end

  always_comb begin
    cfg.part_en     = part_en_q;
    cfg.gen         = gen_q;
    cfg.accept      = init_done_q && remap_state_q == REMAP_IDLE;
    cfg.epoch_pulse = epoch_pulse_q;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      cfg.part_cfg[part] = active_q[part];
      cfg.max_age[part]  = active_q[part].max_age;
    end
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      cfg.region[region] = region_active_q[region];
    end
  end

endmodule
