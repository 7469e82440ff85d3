// ============================================================================
// mnd_reg_apb.sv : APB4 access, read mux and settings storage
// ============================================================================

module mnd_reg_apb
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

    mnd_reg_write_if.access reg_write,

    // Settings held here
    output mnd_part_cfg_t [  NUM_PARTS-1:0]                                  shadow,
    output logic          [  NUM_PARTS-1:0][               31:0]             epoch_timer,
    output logic          [  NUM_PORTS-1:0][QOS_MAP_ENTRIES-1:0][PART_W-1:0] qos_map,
    output mnd_region_t   [NUM_REGIONS-1:0]                                  region_shadow,
    output mnd_pf_cfg_t   [  NUM_PARTS-1:0]                                  pf_shadow,
    output logic          [NUM_REGIONS-1:0]                                  pf_disable,

    // Epoch, generation, maintenance and remap state
    input logic                                           init_done,
    input logic                                           part_en,
    input logic                                           gen,
    input logic            [  NUM_PARTS-1:0]              commit,
    input mnd_part_cfg_t   [  NUM_PARTS-1:0]              active,
    input mnd_pf_cfg_t     [  NUM_PARTS-1:0]              pf_active,
    input logic            [  NUM_PARTS-1:0][EPOCH_W-1:0] epoch_count,
    input mnd_region_t     [NUM_REGIONS-1:0]              region_active,
    input logic                                           remap_busy,
    input logic                                           remap_refused,
    input logic            [   REGION_W-1:0]              remap_region,
    input mnd_maint_regs_t                                maint_regs,
    input logic                                           maint_busy,
    input logic            [  NUM_PORTS-1:0]              old_gen_busy,
    input logic                                           pf_drain_busy,

    // Counters, error log and interrupt
    input logic         [COUNTER_W-1:0] counter_read,
    input logic         [COUNTER_W-1:0] pf_counter_read,
    input mnd_err_evt_t                 errlog,
    input logic         [  SLICE_W-1:0] errlog_slice,
    input logic                         errlog_overflow,
    input logic         [    IRQ_W-1:0] irq_status,
    input logic         [    IRQ_W-1:0] irq_enable,

    // Poison tables
    input logic [NUM_SLICES-1:0]                                      slice_poison_full,
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0]                  poison_valid,
    input logic [NUM_SLICES-1:0][POISON_ENTRIES-1:0][LINE_ADDR_W-1:0] poison_line
);

  localparam int unsigned PORT_SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned SLICE_SEL_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // ==========================================================================
  // Decode
  // ==========================================================================

  // Read data comes from one of seven groups of registers
  localparam int unsigned READ_GROUPS = 7;
  localparam int unsigned GROUP_GLOBAL = 0;
  localparam int unsigned GROUP_PART = 1;
  localparam int unsigned GROUP_QOS = 2;
  localparam int unsigned GROUP_REGION = 3;
  localparam int unsigned GROUP_COUNTER = 4;
  localparam int unsigned GROUP_POISON = 5;
  localparam int unsigned GROUP_PF_COUNTER = 6;
  localparam int unsigned GROUP_W = $clog2(READ_GROUPS);

  logic                         setup_phase;
  logic                         access_phase;
  logic                         secure;
  logic [           31:0]       global_value;
  logic [           31:0]       part_value;
  logic [           31:0]       qos_value;
  logic [           31:0]       region_value;
  logic [           31:0]       counter_value;
  logic [           31:0]       poison_value;
  logic [           31:0]       pf_counter_value;
  logic [READ_GROUPS-1:0][31:0] group_value;
  logic [    GROUP_W-1:0]       read_group;
  logic                         read_secure_only;
  logic                         read_mapped;
  logic                         write_allowed_kind;
  logic                         write_mapped;
  logic [           31:0]       strobe_mask;

  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable;
  assign secure       = !pprot[1];
  assign strobe_mask  = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  always_comb begin
    logic [         7:0] offset;
    logic [REGION_W-1:0] index;
    logic [  PART_W-1:0] part;

    global_value       = '0;
    part_value         = '0;
    qos_value          = '0;
    region_value       = '0;
    counter_value      = '0;
    poison_value       = '0;
    pf_counter_value   = '0;
    read_group         = GROUP_W'(GROUP_GLOBAL);
    read_secure_only   = 1'b0;
    read_mapped        = 1'b1;
    write_allowed_kind = 1'b1;
    write_mapped       = 1'b1;
    offset             = '0;
    index              = 0;
    part               = 0;

    if (paddr[1:0] != 2'b00) begin
      read_mapped  = 1'b0;
      write_mapped = 1'b0;
    end else if (paddr < PART_BASE) begin
      read_group = GROUP_W'(GROUP_GLOBAL);
      case (paddr)
        ADDR_ID: begin
          global_value       = ID_VALUE;
          write_allowed_kind = 1'b0;
        end
        ADDR_VERSION: begin
          global_value       = VERSION_VALUE;
          write_allowed_kind = 1'b0;
        end
        ADDR_BUILD: begin
          global_value[7:0]   = 8'(NUM_SLICES);
          global_value[15:8]  = 8'(NUM_PORTS);
          global_value[23:16] = 8'(NUM_MEM_PORTS);
          global_value[31:24] = 8'($clog2(NUM_SETS));
          write_allowed_kind  = 1'b0;
        end
        ADDR_GEOMETRY: begin
          global_value[7:0]  = 8'(NUM_WAYS);
          global_value[15:8] = 8'(NUM_MSHRS);
          write_allowed_kind = 1'b0;
        end
        ADDR_STATUS: begin
          global_value[0]    = init_done;
          global_value[1]    = |old_gen_busy || pf_drain_busy;
          global_value[2]    = remap_busy;
          global_value[3]    = maint_busy;
          global_value[4]    = |slice_poison_full;
          global_value[5]    = gen;
          write_allowed_kind = 1'b0;
        end
        ADDR_CTRL: global_value[0] = part_en;
        ADDR_EPOCH_ADVANCE: global_value = '0;
        ADDR_COMMIT: global_value[NUM_PARTS-1:0] = commit;
        ADDR_IRQ_STATUS: global_value[IRQ_W-1:0] = irq_status;
        ADDR_IRQ_ENABLE: global_value[IRQ_W-1:0] = irq_enable;
        ADDR_MAINT_CTRL: begin
          global_value[1:0] = maint_regs.op;
          global_value[3:2] = maint_regs.kind;
          global_value[31]  = maint_busy;
        end
        ADDR_MAINT_BASE_LO:
        global_value = {maint_regs.base[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}};
        ADDR_MAINT_BASE_HI:
        global_value[ADDR_W-32-1:0] = maint_regs.base[LINE_ADDR_W-1:32-LINE_OFFSET_W];
        ADDR_MAINT_LIM_LO:
        global_value = {maint_regs.limit[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}};
        ADDR_MAINT_LIM_HI:
        global_value[ADDR_W-32-1:0] = maint_regs.limit[LINE_ADDR_W-1:32-LINE_OFFSET_W];
        ADDR_MAINT_SEL: begin
          global_value[2:0]   = maint_regs.part;
          global_value[7:4]   = maint_regs.way;
          global_value[24:16] = maint_regs.set;
          global_value[30:28] = maint_regs.slice;
        end
        ADDR_REMAP_CTRL: begin
          global_value[REGION_W-1:0] = remap_region;
          global_value[30]           = remap_refused;
          global_value[31]           = remap_busy;
        end
        ADDR_PF_DISABLE: global_value[NUM_REGIONS-1:0] = pf_disable;
        ADDR_ERRLOG_STATUS: begin
          read_secure_only    = 1'b1;
          global_value[0]     = errlog.valid;
          global_value[1]     = errlog_overflow;
          global_value[7:4]   = errlog.kind;
          global_value[10:8]  = errlog_slice;
          global_value[14:12] = errlog.part;
          global_value[19:16] = errlog.way;
          global_value[28:20] = errlog.set;
        end
        ADDR_ERRLOG_LO: begin
          read_secure_only   = 1'b1;
          global_value       = {errlog.line[31-LINE_OFFSET_W:0], {LINE_OFFSET_W{1'b0}}};
          write_allowed_kind = 1'b0;
        end
        ADDR_ERRLOG_HI: begin
          read_secure_only            = 1'b1;
          global_value[ADDR_W-32-1:0] = errlog.line[LINE_ADDR_W-1:32-LINE_OFFSET_W];
          write_allowed_kind          = 1'b0;
        end
        default: begin
          read_mapped  = 1'b0;
          write_mapped = 1'b0;
        end
      endcase
    end else if (paddr < QOS_BASE) begin
      // Partition settings
      read_group       = GROUP_W'(GROUP_PART);
      offset           = 8'(paddr - PART_BASE);
      part             = offset[7:5];
      read_secure_only = 1'b1;
      case (offset[4:0])
        5'h00: part_value[MAX_WAYS-1:0] = shadow[part].way_mask;
        5'h04: part_value = policy_word(shadow[part]);
        5'h08: part_value = epoch_timer[part];
        5'h0C: begin
          part_value[MAX_WAYS-1:0] = active[part].way_mask;
          write_allowed_kind       = 1'b0;
        end
        5'h10: begin
          part_value         = policy_word(active[part]);
          write_allowed_kind = 1'b0;
        end
        5'h14: begin
          part_value[EPOCH_W-1:0] = epoch_count[part];
          write_allowed_kind      = 1'b0;
        end
        5'h18: part_value = prefetch_word(pf_shadow[part]);
        5'h1C: begin
          part_value         = prefetch_word(pf_active[part]);
          write_allowed_kind = 1'b0;
        end
        default: begin
          read_mapped  = 1'b0;
          write_mapped = 1'b0;
        end
      endcase
    end else if (paddr < REGION_BASE) begin
      // QoS maps
      read_group       = GROUP_W'(GROUP_QOS);
      offset           = 8'(paddr - QOS_BASE);
      read_secure_only = 1'b1;
      if (int'(offset[7:6]) < NUM_PORTS) begin
        for (int unsigned entry = 0; entry < 8; entry++) begin
          qos_value[entry*4+:PART_W] = qos_map[PORT_SEL_W'(offset[7:6])][{offset[5:2], 3'(entry)}];
        end
      end else begin
        read_mapped  = 1'b0;
        write_mapped = 1'b0;
      end
    end else if (paddr < COUNTER_BASE) begin
      // Region table
      read_group = GROUP_W'(GROUP_REGION);
      offset = 8'(paddr - REGION_BASE);
      index = offset[7:4];
      case (offset[3:0])
        4'h0: region_value[PAGE_W-1:0] = region_shadow[index].base;
        4'h4: region_value[PAGE_W-1:0] = region_shadow[index].limit;
        4'h8: begin
          region_value[0]   = region_shadow[index].enable;
          region_value[1]   = region_shadow[index].pinned;
          region_value[6:4] = region_shadow[index].slice;
        end
        default: begin
          region_value[0]    = region_active[index].enable;
          region_value[1]    = region_active[index].pinned;
          region_value[6:4]  = region_active[index].slice;
          write_allowed_kind = 1'b0;
        end
      endcase
    end else if (paddr < POISON_BASE) begin
      // Counters
      read_group       = GROUP_W'(GROUP_COUNTER);
      offset           = 8'(paddr - COUNTER_BASE);
      read_secure_only = 1'b1;
      if (int'(offset[4:2]) < COUNTERS) begin
        counter_value = counter_read;
      end else begin
        read_mapped  = 1'b0;
        write_mapped = 1'b0;
      end
    end else if (paddr < PF_COUNTER_BASE) begin
      // Poison tables
      read_group         = GROUP_W'(GROUP_POISON);
      offset             = 8'(paddr - POISON_BASE);
      index              = REGION_W'(offset[7:5]);
      read_secure_only   = 1'b1;
      write_allowed_kind = 1'b0;
      if (int'(index) < NUM_SLICES && int'(offset[4:3]) < POISON_ENTRIES) begin
        if (!offset[2]) begin
          poison_value[0] = poison_valid[SLICE_SEL_W'(index)][offset[4:3]];
          poison_value[31:LINE_OFFSET_W] =
              poison_line[SLICE_SEL_W'(index)][offset[4:3]][31-LINE_OFFSET_W:0];
        end else begin
          poison_value[ADDR_W-32-1:0] =
              poison_line[SLICE_SEL_W'(index)][offset[4:3]][LINE_ADDR_W-1:32-LINE_OFFSET_W];
        end
      end else begin
        read_mapped  = 1'b0;
        write_mapped = 1'b0;
      end
    end else if (paddr < PF_COUNTER_END) begin
      // Prefetch counters
      read_group       = GROUP_W'(GROUP_PF_COUNTER);
      offset           = 8'(paddr - PF_COUNTER_BASE);
      read_secure_only = 1'b1;
      if (int'(offset[4:2]) < PF_COUNTERS) begin
        pf_counter_value = pf_counter_read;
      end else begin
        read_mapped  = 1'b0;
        write_mapped = 1'b0;
      end
    end else begin
      read_mapped  = 1'b0;
      write_mapped = 1'b0;
    end
  end

  assign group_value[GROUP_GLOBAL]     = global_value;
  assign group_value[GROUP_PART]       = part_value;
  assign group_value[GROUP_QOS]        = qos_value;
  assign group_value[GROUP_REGION]     = region_value;
  assign group_value[GROUP_COUNTER]    = counter_value;
  assign group_value[GROUP_POISON]     = poison_value;
  assign group_value[GROUP_PF_COUNTER] = pf_counter_value;

  // ==========================================================================
  // Access outcome
  // ==========================================================================

  // Decided in the setup phase and presented in the access phase. Each group
  // registers its own read value, and the access phase only selects among
  // them, so the address decode and the group's read mux do not share a
  // cycle with the group select. The values are still sampled in the setup
  // phase.
  logic                         write_ok_d;
  logic                         error_d;
  logic                         write_ok_q;
  logic [READ_GROUPS-1:0][31:0] group_value_q;
  logic [READ_GROUPS-1:0]       group_select_q;
  logic                         pslverr_q;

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
      group_select_q <= '0;
      pslverr_q      <= 1'b0;
      write_ok_q     <= 1'b0;
    end else if (setup_phase) begin
      for (int unsigned group = 0; group < READ_GROUPS; group++) begin
        group_select_q[group] <= (read_group == GROUP_W'(group)) && !pwrite && !error_d;
      end
      pslverr_q  <= error_d;
      write_ok_q <= write_ok_d;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_phase) begin
      group_value_q <= group_value;
    end
  end

  // Group select
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    for (int unsigned group = 0; group < READ_GROUPS; group++) begin
      read_data = read_data | ({32{group_select_q[group]}} & group_value_q[group]);
    end
  end

  assign pready  = rst_n;
  assign prdata  = access_phase ? read_data : '0;
  assign pslverr = access_phase && pslverr_q;

  // ==========================================================================
  // Register writes, in the access phase
  // ==========================================================================

  logic        write_strobe;
  logic [31:0] write_data;

  assign write_strobe = access_phase && pwrite && write_ok_q;
  assign write_data = pwdata & strobe_mask;

  assign reg_write.write.valid = write_strobe;
  assign reg_write.write.addr = paddr;
  assign reg_write.write.data = write_data;
  assign reg_write.write.strb = pstrb;
  assign reg_write.write.mask = strobe_mask;

  // Partition shadow settings and epoch timers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        shadow[part].way_mask    <= '1;
        shadow[part].read_alloc  <= 1'b1;
        shadow[part].write_alloc <= 1'b1;
        shadow[part].stash_en    <= 1'b0;
        shadow[part].prot_cap    <= '0;
        shadow[part].max_age     <= '0;
        shadow[part].lat_class   <= CLASS_BULK;
        pf_shadow[part].enable   <= 1'b0;
        pf_shadow[part].distance <= PF_DIST_W'(PF_MAX_DIST);
        epoch_timer[part]        <= '0;
      end
    end else if (write_strobe && paddr >= PART_BASE && paddr < QOS_BASE) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (int'(paddr[7:5]) == part) begin
          case (paddr[4:0])
            5'h00:
            shadow[part].way_mask <= MAX_WAYS'(merge_word(
                32'(shadow[part].way_mask), write_data, strobe_mask
            ));
            5'h04: shadow[part] <= policy_merge(shadow[part], write_data, strobe_mask);
            5'h08: epoch_timer[part] <= merge_word(epoch_timer[part], write_data, strobe_mask);
            5'h18: pf_shadow[part] <= prefetch_merge(pf_shadow[part], write_data, strobe_mask);
            default: ;
          endcase
        end
      end
    end
  end

  // Regions that refuse prefetches
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_disable <= '0;
    end else if (write_strobe && paddr == ADDR_PF_DISABLE) begin
      pf_disable <= NUM_REGIONS'(merge_word(32'(pf_disable), write_data, strobe_mask));
    end
  end

  // QoS maps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qos_map <= '0;
    end else if (write_strobe && paddr >= QOS_BASE && paddr < REGION_BASE) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (int'(paddr[7:6]) == port) begin
          for (int unsigned entry = 0; entry < 8; entry++) begin
            if (pstrb[entry/2]) begin
              qos_map[port][{paddr[5:2], 3'(entry)}] <= write_data[entry*4+:PART_W];
            end
          end
        end
      end
    end
  end

  // Region shadow entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_shadow <= '0;
    end else if (write_strobe && paddr >= REGION_BASE && paddr < COUNTER_BASE) begin
      for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
        if (int'(paddr[7:4]) == region) begin
          case (paddr[3:0])
            4'h0:
            region_shadow[region].base <= PAGE_W'(merge_word(
                32'(region_shadow[region].base), write_data, strobe_mask
            ));
            4'h4:
            region_shadow[region].limit <= PAGE_W'(merge_word(
                32'(region_shadow[region].limit), write_data, strobe_mask
            ));
            4'h8:
            if (pstrb[0]) begin
              region_shadow[region].enable <= write_data[0];
              region_shadow[region].pinned <= write_data[1];
              region_shadow[region].slice  <= write_data[6:4];
            end
            default: ;
          endcase
        end
      end
    end
  end

endmodule
