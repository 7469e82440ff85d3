// ============================================================================
// mnd_reg_control.sv : epochs, generations, maintenance and remap sequencing
// ============================================================================

module mnd_reg_control
  import mnd_pkg::*;
  import mnd_reg_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = DEF_PORTS,
    parameter int unsigned NUM_SLICES = DEF_SLICES
) (
    input logic clk,
    input logic rst_n,

    mnd_reg_write_if.target reg_write,

    // Settings written by software
    input mnd_part_cfg_t [  NUM_PARTS-1:0]       shadow,
    input mnd_pf_cfg_t   [  NUM_PARTS-1:0]       pf_shadow,
    input logic          [  NUM_PARTS-1:0][31:0] epoch_timer,
    input mnd_region_t   [NUM_REGIONS-1:0]       region_shadow,

    // Settings in force
    output logic                                           init_done,
    output logic                                           accept,
    output logic                                           part_en,
    output logic                                           gen,
    output logic            [  NUM_PARTS-1:0]              commit,
    output mnd_part_cfg_t   [  NUM_PARTS-1:0]              active,
    output mnd_pf_cfg_t     [  NUM_PARTS-1:0]              pf_active,
    output logic            [  NUM_PARTS-1:0][EPOCH_W-1:0] epoch_count,
    output logic            [  NUM_PARTS-1:0]              epoch_pulse,
    output logic            [  NUM_PARTS-1:0]              part_change,
    output mnd_region_t     [NUM_REGIONS-1:0]              region_active,
    output logic                                           remap_busy,
    output logic                                           remap_refused,
    output logic            [   REGION_W-1:0]              remap_region,
    output mnd_maint_regs_t                                maint_regs,

    input logic [NUM_SLICES-1:0] slice_init_done,
    input logic [ NUM_PORTS-1:0] old_gen_busy,

    // Prefetches held per generation, each flag showing the previous cycle
    input  logic [ NUM_PORTS-1:0][1:0] port_pf_gen_busy,
    input  logic [           1:0]      router_pf_gen_busy,
    input  logic [NUM_SLICES-1:0][1:0] slice_pf_gen_busy,
    output logic                       pf_drain_busy,

    // Maintenance engine
    output logic                         maint_start,
    output mnd_maint_cmd_t               maint_cmd,
    output logic           [SLICE_W-1:0] maint_slice,
    input  logic                         maint_busy,
    input  logic                         maint_done,
    output logic                         maint_done_irq,

    // Region remap sequence
    output logic              remap_clean_start,
    output logic [PAGE_W-1:0] remap_old_base,
    output logic [PAGE_W-1:0] remap_old_limit,
    output logic              remap_old_enable,
    output logic [PAGE_W-1:0] remap_new_base,
    output logic [PAGE_W-1:0] remap_new_limit,
    output logic              remap_new_enable,
    input  logic              remap_clean_done,

    // Poison tables of every slice
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0]                  poison_valid,
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line
);

  localparam int unsigned PAGE_LINE_W = 12 - LINE_OFFSET_W;

  typedef enum logic [2:0] {
    REMAP_IDLE,
    REMAP_FLIP,
    REMAP_DRAIN,
    REMAP_CLEAN,
    REMAP_WAIT_CLEAN,
    REMAP_APPLY
  } remap_state_e;

  mnd_reg_write_t        write;
  logic                  write_strobe;
  logic           [31:0] write_data;

  remap_state_e          remap_state_q;
  logic                  gen_flip_pending_q;
  logic           [31:0] epoch_elapsed_q    [NUM_PARTS];

  assign write        = reg_write.write;
  assign write_strobe = write.valid;
  assign write_data   = write.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= &slice_init_done;
    end
  end

  assign accept     = init_done && remap_state_q == REMAP_IDLE;
  assign remap_busy = remap_state_q != REMAP_IDLE;

  // ==========================================================================
  // Drain tracking
  // ==========================================================================

  // The ports' busy flags follow gen, so they are not trusted in the cycle
  // right after a flip.
  logic       gen_change;
  logic       drain_busy_q;
  logic       gen_recent_q;
  logic       drained;
  logic [1:0] pf_gen_held;
  logic       pf_old_busy;

  // A prefetch stamped in the cycle before a flip enters its port's queue at
  // the flip's edge and reaches the flags a cycle later. The flags are used
  // from the second cycle after a flip, when gen_recent_q has fallen, and
  // DRAIN_BUSY reads busy in the first.
  always_comb begin
    pf_gen_held = router_pf_gen_busy;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pf_gen_held |= port_pf_gen_busy[port];
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      pf_gen_held |= slice_pf_gen_busy[slice];
    end
  end

  assign pf_old_busy   = pf_gen_held[!gen];
  assign pf_drain_busy = pf_old_busy || gen_recent_q;
  assign drained       = !drain_busy_q && !gen_recent_q && !pf_old_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_busy_q <= 1'b0;
      gen_recent_q <= 1'b0;
    end else begin
      drain_busy_q <= |old_gen_busy;
      gen_recent_q <= gen_flip_pending_q && drained && !gen_change;
    end
  end

  // ==========================================================================
  // Epochs and generation
  // ==========================================================================

  logic                        ctrl_write;
  logic                        commit_write;
  logic                        epoch_advance_write;
  logic        [NUM_PARTS-1:0] epoch_advance;
  logic        [NUM_PARTS-1:0] epoch_boundary;
  logic        [NUM_PARTS-1:0] commit_changes;
  mnd_pf_cfg_t [NUM_PARTS-1:0] pf_committed;

  assign ctrl_write          = write_strobe && write.addr == ADDR_CTRL;
  assign commit_write        = write_strobe && write.addr == ADDR_COMMIT;
  assign epoch_advance_write = write_strobe && write.addr == ADDR_EPOCH_ADVANCE;
  assign epoch_advance       = epoch_advance_write ? write_data[NUM_PARTS-1:0] : '0;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      epoch_boundary[part] = epoch_advance[part] ||
          (epoch_timer[part] != '0 && epoch_elapsed_q[part] + 32'd1 >= epoch_timer[part]);
      pf_committed[part] = prefetch_clamp(pf_shadow[part]);
      commit_changes[part] = epoch_boundary[part] && commit[part] &&
          (shadow[part] != active[part] || pf_committed[part] != pf_active[part]);
    end
  end

  assign gen_change = (|commit_changes) ||
      (ctrl_write && write.strb[0] && write_data[0] != part_en) || remap_state_q == REMAP_FLIP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_en            <= 1'b0;
      gen                <= 1'b0;
      gen_flip_pending_q <= 1'b0;
      commit             <= '0;
      epoch_pulse        <= '0;
      part_change        <= '0;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        active[part].way_mask    <= '1;
        active[part].read_alloc  <= 1'b1;
        active[part].write_alloc <= 1'b1;
        active[part].stash_en    <= 1'b0;
        active[part].prot_cap    <= '0;
        active[part].max_age     <= '0;
        active[part].lat_class   <= CLASS_BULK;
        pf_active[part].enable   <= 1'b0;
        pf_active[part].distance <= PF_DIST_W'(PF_MAX_DIST);
        epoch_elapsed_q[part]    <= '0;
        epoch_count[part]        <= '0;
      end
    end else begin
      epoch_pulse <= epoch_boundary;
      part_change <= commit_changes;

      if (ctrl_write && write_data[0] != part_en && write.strb[0]) begin
        part_en <= write_data[0];
      end

      // Commit flags set by software, cleared at the boundary. A COMMIT write
      // in the cycle of a boundary stays set for the next boundary, so that
      // it is never lost.
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (epoch_boundary[part]) begin
          commit[part]          <= commit_write && write_data[part];
          epoch_count[part]     <= epoch_count[part] + 1'b1;
          epoch_elapsed_q[part] <= '0;
          if (commit[part]) begin
            active[part]    <= shadow[part];
            pf_active[part] <= pf_committed[part];
          end
        end else begin
          if (commit_write && write_data[part]) begin
            commit[part] <= 1'b1;
          end
          if (epoch_timer[part] != '0) begin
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
        gen                <= !gen;
      end
    end
  end

  // ==========================================================================
  // Region remap sequence
  // ==========================================================================

  // The entry that the clean step walks is the one applied, so a shadow write
  // after the clean has started cannot map lines that were never cleaned.
  logic                                             remap_start;
  mnd_region_t                                      region_apply_q;

  // Poisoned lines in either range
  logic        [NUM_SLICES-1:0][POISON_ENTRIES-1:0] poison_match_q;
  logic                                             poison_in_range;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_match_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        for (int unsigned entry = 0; entry < POISON_ENTRIES; entry++) begin
          poison_match_q[slice][entry] <= poison_valid[slice][entry] && (
              (remap_old_enable &&
               poison_line[slice][entry][LINE_ADDR_W-1:PAGE_LINE_W] >= remap_old_base &&
               poison_line[slice][entry][LINE_ADDR_W-1:PAGE_LINE_W] <= remap_old_limit) ||
              (region_apply_q.enable &&
               poison_line[slice][entry][LINE_ADDR_W-1:PAGE_LINE_W] >= region_apply_q.base &&
               poison_line[slice][entry][LINE_ADDR_W-1:PAGE_LINE_W] <= region_apply_q.limit));
        end
      end
    end
  end

  assign poison_in_range = |poison_match_q;

  assign remap_start = write_strobe && write.addr == ADDR_REMAP_CTRL && write_data[31] &&
      remap_state_q == REMAP_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remap_state_q  <= REMAP_IDLE;
      remap_region   <= '0;
      remap_refused  <= 1'b0;
      region_active  <= '0;
      region_apply_q <= '0;
    end else begin
      if (remap_clean_start) begin
        region_apply_q <= region_shadow[remap_region];
      end

      case (remap_state_q)
        REMAP_IDLE: begin
          if (remap_start) begin
            remap_region  <= write_data[REGION_W-1:0];
            remap_refused <= 1'b0;
            remap_state_q <= REMAP_FLIP;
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
        // The match registers hold the tables of the clean step's done cycle
        REMAP_APPLY: begin
          if (poison_in_range) begin
            remap_refused <= 1'b1;
          end else begin
            region_active[remap_region] <= region_apply_q;
          end
          remap_state_q <= REMAP_IDLE;
        end
        default:    remap_state_q <= REMAP_IDLE;
      endcase
    end
  end

  assign remap_clean_start = remap_state_q == REMAP_CLEAN && !maint_busy;
  assign remap_old_base    = region_active[remap_region].base;
  assign remap_old_limit   = region_active[remap_region].limit;
  assign remap_old_enable  = region_active[remap_region].enable;
  assign remap_new_base    = region_shadow[remap_region].base;
  assign remap_new_limit   = region_shadow[remap_region].limit;
  assign remap_new_enable  = region_shadow[remap_region].enable;

  // ==========================================================================
  // Maintenance commands
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_regs <= '0;
    end else if (write_strobe) begin
      case (write.addr)
        ADDR_MAINT_CTRL: begin
          if (write.strb[0]) begin
            maint_regs.op   <= write_data[1:0];
            maint_regs.kind <= write_data[3:2];
          end
        end
        ADDR_MAINT_BASE_LO:
        maint_regs.base[31-LINE_OFFSET_W:0] <= merge_word(
            {maint_regs.base[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}}, write_data, write.mask
        ) [31:LINE_OFFSET_W];
        ADDR_MAINT_BASE_HI:
        if (write.strb[0]) begin
          maint_regs.base[LINE_ADDR_W-1:32-LINE_OFFSET_W] <= write_data[ADDR_W-32-1:0];
        end
        ADDR_MAINT_LIM_LO:
        maint_regs.limit[31-LINE_OFFSET_W:0] <= merge_word(
            {maint_regs.limit[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}}, write_data, write.mask
        ) [31:LINE_OFFSET_W];
        ADDR_MAINT_LIM_HI:
        if (write.strb[0]) begin
          maint_regs.limit[LINE_ADDR_W-1:32-LINE_OFFSET_W] <= write_data[ADDR_W-32-1:0];
        end
        ADDR_MAINT_SEL: begin
          if (write.strb[0]) begin
            maint_regs.part <= write_data[2:0];
            maint_regs.way  <= write_data[7:4];
          end
          if (write.strb[2]) begin
            maint_regs.set[7:0] <= write_data[23:16];
          end
          if (write.strb[3]) begin
            maint_regs.set[8] <= write_data[24];
            maint_regs.slice  <= write_data[30:28];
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
    reclaim_trigger = ctrl_write && write.strb[0] && write_data[0] && !part_en;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (epoch_boundary[part] && commit[part] &&
          (active[part].way_mask & ~shadow[part].way_mask) != '0) begin
        reclaim_trigger = 1'b1;
      end
    end
  end

  assign software_start = write_strobe && write.addr == ADDR_MAINT_CTRL && write.strb[3] &&
      write_data[31] && write.strb[0] && write_data[3:2] != 2'd3 && !maint_busy;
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
  assign maint_cmd.base = maint_regs.base;
  assign maint_cmd.limit = maint_regs.limit;
  assign maint_cmd.part = maint_regs.part;
  assign maint_cmd.set = maint_regs.set;
  assign maint_cmd.way = maint_regs.way;
  assign maint_slice = maint_regs.slice;

  // Completion of a software command raises the interrupt, a reclaim walk does not
  assign maint_done_irq = maint_done && !reclaim_running_q;

endmodule
