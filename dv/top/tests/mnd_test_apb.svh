// ============================================================================
// mnd_test_apb.svh : register reset values, access types and security
// ============================================================================

typedef enum int {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_WO,
  ACCESS_W1S,
  ACCESS_W1C,
  ACCESS_WC,
  ACCESS_CMD,
  ACCESS_NONE
} access_e;

typedef struct {
  string           name;
  int unsigned     address;
  int unsigned     reset;
  int unsigned     rw_mask;
  access_e access;
  bit              secure_read;
} register_t;

function automatic register_t make_register(string name, int unsigned address, int unsigned reset,
                                            int unsigned rw_mask, access_e access, bit secure_read);
  register_t entry;
  entry.name        = name;
  entry.address     = address;
  entry.reset       = reset;
  entry.rw_mask     = rw_mask;
  entry.access      = access;
  entry.secure_read = secure_read;
  return entry;
endfunction

// PREFETCH as the commit stores it in ACTIVE_PREFETCH: DISTANCE is clamped
// to 1 .. MND_PREFETCH_DISTANCE_MAX
function automatic int unsigned prefetch_stored(int unsigned written);
  int unsigned shift = regs("MND_PREFETCH_DISTANCE_SHIFT");
  int unsigned distance = (written >> shift) & regs("MND_PREFETCH_DISTANCE_MASK");
  if (distance == 0) distance = 1;
  if (distance > regs("MND_PREFETCH_DISTANCE_MAX")) distance = regs("MND_PREFETCH_DISTANCE_MAX");
  return (written & regs("MND_PREFETCH_ENABLE")) | (distance << shift);
endfunction

function automatic int unsigned prefetch_field_distance(int unsigned value);
  return (value >> regs("MND_PREFETCH_DISTANCE_SHIFT")) & regs("MND_PREFETCH_DISTANCE_MASK");
endfunction

// PREFETCH as it reads back: the fields as written
function automatic int unsigned prefetch_written(int unsigned written);
  return written & (regs("MND_PREFETCH_ENABLE") |
                    (regs("MND_PREFETCH_DISTANCE_MASK") << regs("MND_PREFETCH_DISTANCE_SHIFT")));
endfunction

// Every mapped register with its reset value after initialization, the bits
// a plain write changes, its access type and whether reads must be secure
function automatic void register_list(ref register_t list[$]);
  int unsigned build = (NUM_SLICES << regs(
      "MND_BUILD_SLICES_SHIFT"
  )) | (NUM_PORTS << regs(
      "MND_BUILD_PORTS_SHIFT"
  )) | (NUM_MEM_PORTS << regs(
      "MND_BUILD_MEM_PORTS_SHIFT"
  )) | (log2_ceil(
      NUM_SETS
  ) << regs(
      "MND_BUILD_LOG2_SETS_SHIFT"
  ));
  int unsigned geometry = (NUM_WAYS << regs(
      "MND_GEOMETRY_WAYS_SHIFT"
  )) | (NUM_MSHRS << regs(
      "MND_GEOMETRY_MSHRS_SHIFT"
  ));
  int unsigned sel_mask = (regs(
      "MND_MAINT_SEL_PART_MASK"
  ) << regs(
      "MND_MAINT_SEL_PART_SHIFT"
  )) | (regs(
      "MND_MAINT_SEL_WAY_MASK"
  ) << regs(
      "MND_MAINT_SEL_WAY_SHIFT"
  )) | (regs(
      "MND_MAINT_SEL_SET_MASK"
  ) << regs(
      "MND_MAINT_SEL_SET_SHIFT"
  )) | (regs(
      "MND_MAINT_SEL_SLICE_MASK"
  ) << regs(
      "MND_MAINT_SEL_SLICE_SHIFT"
  ));
  int unsigned maint_mask = (regs(
      "MND_MAINT_CTRL_OP_MASK"
  ) << regs(
      "MND_MAINT_CTRL_OP_SHIFT"
  )) | (regs(
      "MND_MAINT_CTRL_KIND_MASK"
  ) << regs(
      "MND_MAINT_CTRL_KIND_SHIFT"
  ));
  int unsigned policy_mask = regs(
      "MND_POLICY_READ_ALLOC"
  ) | regs(
      "MND_POLICY_WRITE_ALLOC"
  ) | regs(
      "MND_POLICY_STASH_EN"
  ) | (regs(
      "MND_POLICY_PROT_CAP_MASK"
  ) << regs(
      "MND_POLICY_PROT_CAP_SHIFT"
  )) | (regs(
      "MND_POLICY_MAX_AGE_MASK"
  ) << regs(
      "MND_POLICY_MAX_AGE_SHIFT"
  )) | (regs(
      "MND_POLICY_CLASS_MASK"
  ) << regs(
      "MND_POLICY_CLASS_SHIFT"
  ));
  int unsigned region_ctrl_mask = regs(
      "MND_REGION_CTRL_ENABLE"
  ) | regs(
      "MND_REGION_CTRL_PINNED"
  ) | (regs(
      "MND_REGION_CTRL_SLICE_MASK"
  ) << regs(
      "MND_REGION_CTRL_SLICE_SHIFT"
  ));
  int unsigned prefetch_mask = regs(
      "MND_PREFETCH_ENABLE"
  ) | (regs(
      "MND_PREFETCH_DISTANCE_MASK"
  ) << regs(
      "MND_PREFETCH_DISTANCE_SHIFT"
  ));
  int unsigned qos_mask = 0;
  string prefetch_counters[5] = '{
      "MND_PF_CNT_ISSUED",
      "MND_PF_CNT_PRESENT",
      "MND_PF_CNT_FILLED",
      "MND_PF_CNT_DROPPED",
      "MND_PF_CNT_USEFUL"
  };
  string counters[6] = '{
      "MND_CNT_HIT",
      "MND_CNT_MISS",
      "MND_CNT_BYPASS",
      "MND_CNT_PROT_OVERFLOW",
      "MND_CNT_ERR_CORR",
      "MND_CNT_ERR_UNCORR"
  };
  list.delete();

  for (int k = 0; k < regs("MND_QOS_MAP_ENTRIES_PER_REG"); k++) begin
    qos_mask |= regs("MND_QOS_MAP_ENTRY_MASK") << mnd_qos_map_shift(k);
  end

  // Global registers
  list.push_back(make_register("ID", regs("MND_ID"), regs("MND_ID_VALUE"), 0, ACCESS_RO, 0));
  list.push_back(make_register(
                 "VERSION", regs("MND_VERSION"), regs("MND_VERSION_VALUE"), 0, ACCESS_RO, 0));
  list.push_back(make_register("BUILD", regs("MND_BUILD"), build, 0, ACCESS_RO, 0));
  list.push_back(make_register("GEOMETRY", regs("MND_GEOMETRY"), geometry, 0, ACCESS_RO, 0));
  list.push_back(make_register(
                 "STATUS", regs("MND_STATUS"), regs("MND_STATUS_INIT_DONE"), 0, ACCESS_RO, 0));
  list.push_back(make_register("CTRL", regs("MND_CTRL"), 0, regs("MND_CTRL_PART_EN"), ACCESS_RW, 0
                 ));
  list.push_back(make_register("EPOCH_ADVANCE", regs("MND_EPOCH_ADVANCE"), 0, 0, ACCESS_WO, 0));
  list.push_back(make_register("COMMIT", regs("MND_COMMIT"), 0, 0, ACCESS_W1S, 0));
  list.push_back(make_register("IRQ_STATUS", regs("MND_IRQ_STATUS"), 0, 0, ACCESS_W1C, 0));
  list.push_back(make_register("IRQ_ENABLE", regs("MND_IRQ_ENABLE"), 0, 32'h1F, ACCESS_RW, 0));
  list.push_back(make_register("MAINT_CTRL", regs("MND_MAINT_CTRL"), 0, maint_mask, ACCESS_CMD, 0));
  list.push_back(make_register(
                 "MAINT_BASE_LO", regs("MND_MAINT_BASE_LO"), 0, 32'hFFFF_FFC0, ACCESS_RW, 0));
  list.push_back(make_register("MAINT_BASE_HI", regs("MND_MAINT_BASE_HI"), 0, 32'hFF, ACCESS_RW, 0
                 ));
  list.push_back(make_register(
                 "MAINT_LIMIT_LO", regs("MND_MAINT_LIMIT_LO"), 0, 32'hFFFF_FFC0, ACCESS_RW, 0));
  list.push_back(make_register("MAINT_LIMIT_HI", regs("MND_MAINT_LIMIT_HI"), 0, 32'hFF, ACCESS_RW, 0
                 ));
  list.push_back(make_register("MAINT_SEL", regs("MND_MAINT_SEL"), 0, sel_mask, ACCESS_RW, 0));
  list.push_back(make_register("REMAP_CTRL", regs("MND_REMAP_CTRL"), 0, 0, ACCESS_CMD, 0));
  list.push_back(make_register("PF_DISABLE", regs("MND_PF_DISABLE"), 0,
                               (1 << regs("MND_REGIONS")) - 1, ACCESS_RW, 0));
  list.push_back(make_register("ERRLOG_STATUS", regs("MND_ERRLOG_STATUS"), 0, 0, ACCESS_W1C, 1));
  list.push_back(make_register("ERRLOG_ADDR_LO", regs("MND_ERRLOG_ADDR_LO"), 0, 0, ACCESS_RO, 1));
  list.push_back(make_register("ERRLOG_ADDR_HI", regs("MND_ERRLOG_ADDR_HI"), 0, 0, ACCESS_RO, 1));

  // Partition settings and counters
  for (int p = 0; p < regs("MND_PARTITIONS"); p++) begin
    list.push_back(make_register(
                   $sformatf(
                       "PART%0d_WAY_MASK", p
                   ),
                   mnd_part_reg(
                       p, regs("MND_PART_WAY_MASK")
                   ),
                   regs(
                       "MND_PART_WAY_MASK_RESET"
                   ),
                   32'hFFFF,
                   ACCESS_RW,
                   1
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "PART%0d_POLICY", p
                   ),
                   mnd_part_reg(
                       p, regs("MND_PART_POLICY")
                   ),
                   regs(
                       "MND_PART_POLICY_RESET"
                   ),
                   policy_mask,
                   ACCESS_RW,
                   1
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "PART%0d_EPOCH_TIMER", p
                   ),
                   mnd_part_reg(
                       p, regs("MND_PART_EPOCH_TIMER")
                   ),
                   0,
                   32'hFFFF_FFFF,
                   ACCESS_RW,
                   1
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "PART%0d_ACTIVE_WAY_MASK", p
                   ),
                   mnd_part_reg(
                       p, regs("MND_PART_ACTIVE_WAY_MASK")
                   ),
                   regs(
                       "MND_PART_WAY_MASK_RESET"
                   ),
                   0,
                   ACCESS_RO,
                   1
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "PART%0d_ACTIVE_POLICY", p
                   ),
                   mnd_part_reg(
                       p, regs("MND_PART_ACTIVE_POLICY")
                   ),
                   regs(
                       "MND_PART_POLICY_RESET"
                   ),
                   0,
                   ACCESS_RO,
                   1
                   ));
    list.push_back(
        make_register(
        $sformatf("PART%0d_EPOCH", p), mnd_part_reg(p, regs("MND_PART_EPOCH")), 0, 0, ACCESS_RO, 1
        ));
    list.push_back(make_register(
                   $sformatf(
                       "PART%0d_PREFETCH", p
                   ),
                   mnd_part_reg(
                       p, regs("MND_PART_PREFETCH")
                   ),
                   regs(
                       "MND_PART_PREFETCH_RESET"
                   ),
                   prefetch_mask,
                   ACCESS_RW,
                   1
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "PART%0d_ACTIVE_PREFETCH", p
                   ),
                   mnd_part_reg(
                       p, regs("MND_PART_ACTIVE_PREFETCH")
                   ),
                   regs(
                       "MND_PART_PREFETCH_RESET"
                   ),
                   0,
                   ACCESS_RO,
                   1
                   ));
    foreach (prefetch_counters[c]) begin
      list.push_back(make_register(
                     $sformatf(
                         "PART%0d_%s", p, prefetch_counters[c].substr(8, prefetch_counters[c].len() - 1)
                     ),
                     mnd_pf_cnt_reg(
                         p, regs(prefetch_counters[c])
                     ),
                     0,
                     0,
                     ACCESS_WC,
                     1
                     ));
    end
    foreach (counters[c]) begin
      list.push_back(make_register(
                     $sformatf(
                         "PART%0d_%s", p, counters[c].substr(8, counters[c].len() - 1)
                     ),
                     mnd_cnt_reg(
                         p, regs(counters[c])
                     ),
                     0,
                     0,
                     ACCESS_WC,
                     1
                     ));
    end
  end

  // QoS maps of the ports the build has
  for (int q = 0; q < NUM_PORTS; q++) begin
    for (int w = 0; w < QOS_MAP_ENTRIES / regs("MND_QOS_MAP_ENTRIES_PER_REG"); w++) begin
      list.push_back(make_register(
                     $sformatf(
                         "QOS_MAP%0d[%0d]", q, w
                     ),
                     mnd_qos_map_reg(
                         q, w * regs("MND_QOS_MAP_ENTRIES_PER_REG")
                     ),
                     0,
                     qos_mask,
                     ACCESS_RW,
                     1
                     ));
    end
  end

  // Region table
  for (int r = 0; r < regs("MND_REGIONS"); r++) begin
    list.push_back(make_register(
                   $sformatf(
                       "REGION%0d_START", r
                   ),
                   mnd_region_reg(
                       r, regs("MND_REGION_START")
                   ),
                   0,
                   regs(
                       "MND_REGION_PAGE_MASK"
                   ),
                   ACCESS_RW,
                   0
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "REGION%0d_LIMIT", r
                   ),
                   mnd_region_reg(
                       r, regs("MND_REGION_LIMIT")
                   ),
                   0,
                   regs(
                       "MND_REGION_PAGE_MASK"
                   ),
                   ACCESS_RW,
                   0
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "REGION%0d_CTRL", r
                   ),
                   mnd_region_reg(
                       r, regs("MND_REGION_CTRL")
                   ),
                   0,
                   region_ctrl_mask,
                   ACCESS_RW,
                   0
                   ));
    list.push_back(make_register(
                   $sformatf(
                       "REGION%0d_ACTIVE_CTRL", r
                   ),
                   mnd_region_reg(
                       r, regs("MND_REGION_ACTIVE_CTRL")
                   ),
                   0,
                   0,
                   ACCESS_RO,
                   0
                   ));
  end

  // Poison tables of the slices the build has
  for (int s = 0; s < NUM_SLICES; s++) begin
    for (int e = 0; e < regs("MND_POISON_ENTRIES"); e++) begin
      list.push_back(make_register(
                     $sformatf(
                         "POISON%0d_%0d_LO", s, e
                     ),
                     mnd_poison_reg(
                         s, e, regs("MND_POISON_LO")
                     ),
                     0,
                     0,
                     ACCESS_RO,
                     1
                     ));
      list.push_back(make_register(
                     $sformatf(
                         "POISON%0d_%0d_HI", s, e
                     ),
                     mnd_poison_reg(
                         s, e, regs("MND_POISON_HI")
                     ),
                     0,
                     0,
                     ACCESS_RO,
                     1
                     ));
    end
  end
endfunction

// Every word address of the window that no register of this build occupies,
// plus a few beyond it
function automatic void unmapped_list(ref register_t mapped[$], ref int unsigned holes[$]);
  bit used[int unsigned];
  foreach (mapped[i]) used[mapped[i].address] = 1'b1;
  holes.delete();
  for (int unsigned address = 0; address < regs("MND_APB_WINDOW"); address += 4) begin
    if (!used.exists(address)) holes.push_back(address);
  end
  holes.push_back(regs("MND_APB_WINDOW"));
  holes.push_back(16'h1000);
  holes.push_back(16'hFFFC);
endfunction

task automatic apb_expect(bit write, int unsigned address, int unsigned data, bit secure,
                          bit expect_error, string what, output int unsigned read_data);
  logic                  error;
  logic [APB_DATA_W-1:0] value;
  if (write) u_apb.write(APB_ADDR_W'(address), data, secure, error);
  else u_apb.read(APB_ADDR_W'(address), secure, value, error);
  read_data = write ? 0 : value;
  if (error !== expect_error) begin
    tb_error($sformatf(
             "APB: %s %s %s at %04h: PSLVERR=%b, expected %b",
             secure ? "secure" : "non-secure",
             write ? "write" : "read",
             what,
             address,
             error,
             expect_error
             ));
  end
  if (!write && expect_error && value !== '0) begin
    tb_error($sformatf(
             "APB: refused read of %s at %04h returned %08h, expected zero", what, address, value));
  end
endtask

// PREFETCH keeps DISTANCE as written, the commit stores it clamped to 1 .. 32
// in ACTIVE_PREFETCH, and a commit that changes only PREFETCH toggles GEN
// exactly when the clamped value differs from the one in force
task automatic commit_prefetch(int part);
  apb_write(regs("MND_COMMIT"), 1 << part);
  apb_write(regs("MND_EPOCH_ADVANCE"), 1 << part);
  repeat (16) @(posedge clk);
endtask

task automatic check_prefetch(int part, int unsigned word, int unsigned in_force, string what);
  int unsigned stored = prefetch_stored(word);
  int unsigned status;
  int unsigned value;
  int unsigned gen_before;
  apb_write(mnd_part_reg(part, regs("MND_PART_PREFETCH")), word);
  apb_read(mnd_part_reg(part, regs("MND_PART_PREFETCH")), value);
  if (value != prefetch_written(word)) begin
    tb_error($sformatf("APB: PART%0d_PREFETCH reads %08h after writing %08h (%s), expected %08h",
                       part, value, word, what, prefetch_written(word)));
  end
  apb_read(mnd_part_reg(part, regs("MND_PART_ACTIVE_PREFETCH")), value);
  if (value != in_force) begin
    tb_error($sformatf("APB: PART%0d_ACTIVE_PREFETCH reads %08h before its epoch boundary (%s), expected %08h",
                       part, value, what, in_force));
  end
  apb_read(regs("MND_STATUS"), status);
  gen_before = status & regs("MND_STATUS_GEN");
  commit_prefetch(part);
  apb_read(mnd_part_reg(part, regs("MND_PART_ACTIVE_PREFETCH")), value);
  if (value != stored) begin
    tb_error($sformatf("APB: PART%0d_ACTIVE_PREFETCH reads %08h after %08h was committed (%s), expected %08h",
                       part, value, word, what, stored));
  end
  apb_read(mnd_part_reg(part, regs("MND_PART_PREFETCH")), value);
  if (value != prefetch_written(word)) begin
    tb_error($sformatf("APB: PART%0d_PREFETCH reads %08h after the commit of %08h (%s)", part, value,
                       word, what));
  end
  apb_read(regs("MND_STATUS"), status);
  if (((status & regs("MND_STATUS_GEN")) != gen_before) != (stored != in_force)) begin
    tb_error($sformatf("APB: a commit of PART%0d_PREFETCH %08h over %08h in force %s STATUS.GEN (%s)",
                       part, word, in_force, stored != in_force ? "did not toggle" : "toggled", what));
  end
endtask

task automatic check_prefetch_distance();
  int unsigned shift = regs("MND_PREFETCH_DISTANCE_SHIFT");
  int unsigned max_distance = regs("MND_PREFETCH_DISTANCE_MAX");
  int unsigned written[7] = '{0, 1, 17, 32, 33, 63, 0};
  for (int k = 0; k < 7; k++) begin
    int          part = k % int'(regs("MND_PARTITIONS"));
    int unsigned word = (written[k] << shift) | (k % 2 == 0 ? regs("MND_PREFETCH_ENABLE") : 0);
    int unsigned stored = prefetch_stored(word);
    int unsigned same = written[k];
    check_prefetch(part, word, regs("MND_PART_PREFETCH_RESET"), "first commit");

    // Another DISTANCE that acts as the one in force changes nothing
    if (prefetch_field_distance(stored) == 1) same = written[k] == 0 ? 1 : 0;
    else if (prefetch_field_distance(stored) == max_distance) same = written[k] == 63 ? 33 : 63;
    check_prefetch(part, (stored & regs("MND_PREFETCH_ENABLE")) | (same << shift), stored,
                   "same value in force");

    check_prefetch(part, regs("MND_PART_PREFETCH_RESET"), stored, "back to the reset value");
  end
  $display("APB: PREFETCH read back and DISTANCE clamp checked through commit and epoch boundary");
endtask

// Reset values, plain read and write of every register, the special access
// types, byte strobes, unmapped and misaligned addresses
task automatic test_apb_regs();
  register_t list[$];
  int unsigned holes[$];
  int unsigned value;
  int unsigned previous;
  register_list(list);
  unmapped_list(list, holes);
  wait_init_done();

  // Reset values
  foreach (list[i]) begin
    apb_expect(0, list[i].address, 0, 1, 0, list[i].name, value);
    if (value != list[i].reset) begin
      tb_error($sformatf(
               "APB: %s reads %08h after reset, expected %08h", list[i].name, value, list[i].reset
               ));
    end
  end

  // Plain read and write
  foreach (list[i]) begin
    int unsigned pattern;
    int unsigned expected;
    if (list[i].access != ACCESS_RW) continue;
    for (int round = 0; round < 2; round++) begin
      pattern = round == 0 ? 32'hA5A5_5A5A : 32'h5A5A_A5A5;
      // A CLASS of 3 reads back as 2, so keep the pattern's class at 1 or 2
      if (list[i].name.substr(list[i].name.len() - 6, list[i].name.len() - 1) == "POLICY") begin
        pattern = (pattern & ~(regs("MND_POLICY_CLASS_MASK") << regs("MND_POLICY_CLASS_SHIFT"))) |
            ((round + 1) << regs("MND_POLICY_CLASS_SHIFT"));
      end
      apb_expect(1, list[i].address, pattern, 1, 0, list[i].name, value);
      apb_expect(0, list[i].address, 0, 1, 0, list[i].name, value);
      expected = pattern & list[i].rw_mask;
      if (value != expected) begin
        tb_error($sformatf(
                 "APB: %s reads %08h after writing %08h, expected %08h",
                 list[i].name,
                 value,
                 pattern,
                 expected
                 ));
      end
    end
    apb_expect(1, list[i].address, list[i].reset, 1, 0, list[i].name, value);
  end

  // Read-only registers refuse writes and keep their value
  foreach (list[i]) begin
    if (list[i].access != ACCESS_RO) continue;
    apb_expect(0, list[i].address, 0, 1, 0, list[i].name, previous);
    apb_expect(1, list[i].address, ~previous, 1, 1, list[i].name, value);
    apb_expect(0, list[i].address, 0, 1, 0, list[i].name, value);
    if (value != previous) tb_error($sformatf("APB: refused write changed %s", list[i].name));
  end

  // Byte strobes
  begin
    logic error;
    logic [APB_DATA_W-1:0] data;
    apb_write(regs("MND_MAINT_BASE_LO"), 0);
    u_apb.write_strobes(APB_ADDR_W'(regs("MND_MAINT_BASE_LO")), 32'hFFFF_FFFF, 4'b0110, 1'b1,
                        error);
    u_apb.read_ok(APB_ADDR_W'(regs("MND_MAINT_BASE_LO")), data);
    if (error || data != 32'h00FF_FF00) begin
      tb_error($sformatf("APB: PSTRB 0110 write of MAINT_BASE_LO left %08h, expected 00ffff00", data
               ));
    end
    apb_write(regs("MND_MAINT_BASE_LO"), 0);
  end

  // Epoch advance, commit and counters
  for (int p = 0; p < regs("MND_PARTITIONS"); p++) begin
    int unsigned epoch;
    apb_read(mnd_part_reg(p, regs("MND_PART_EPOCH")), epoch);
    apb_write(mnd_part_reg(p, regs("MND_PART_WAY_MASK")), 32'h0000_0F0F);
    apb_write(regs("MND_COMMIT"), 1 << p);
    apb_read(regs("MND_COMMIT"), value);
    if (value != (1 << p))
      tb_error($sformatf("APB: COMMIT reads %08h with partition %0d pending", value, p));
    apb_read(mnd_part_reg(p, regs("MND_PART_ACTIVE_WAY_MASK")), value);
    if (value != regs("MND_PART_WAY_MASK_RESET")) begin
      tb_error($sformatf(
               "APB: partition %0d active way mask %08h changed before its epoch boundary", p, value
               ));
    end
    apb_write(regs("MND_EPOCH_ADVANCE"), 1 << p);
    apb_read(regs("MND_COMMIT"), value);
    if (value != 0) tb_error($sformatf("APB: COMMIT reads %08h after the boundary", value));
    apb_read(mnd_part_reg(p, regs("MND_PART_ACTIVE_WAY_MASK")), value);
    if (value != 32'h0F0F) begin
      tb_error(
          $sformatf(
          "APB: partition %0d active way mask %08h after the boundary, expected 00000f0f", p, value
          ));
    end
    apb_read(mnd_part_reg(p, regs("MND_PART_EPOCH")), value);
    if (value != epoch + 1) begin
      tb_error($sformatf("APB: partition %0d EPOCH %0d after one boundary from %0d", p, value, epoch
               ));
    end
    apb_write(mnd_part_reg(p, regs("MND_PART_WAY_MASK")), regs("MND_PART_WAY_MASK_RESET"));
    apb_write(regs("MND_COMMIT"), 1 << p);
    apb_write(regs("MND_EPOCH_ADVANCE"), 1 << p);
  end
  apb_read(regs("MND_EPOCH_ADVANCE"), value);
  if (value != 0) tb_error($sformatf("APB: EPOCH_ADVANCE reads %08h", value));
  check_prefetch_distance();
  foreach (list[i]) begin
    if (list[i].access != ACCESS_WC) continue;
    apb_expect(1, list[i].address, 32'h1234_5678, 1, 0, list[i].name, value);
    apb_expect(0, list[i].address, 0, 1, 0, list[i].name, value);
    if (value != 0)
      tb_error($sformatf("APB: %s reads %08h after a clearing write", list[i].name, value));
  end

  // Unmapped and misaligned addresses
  foreach (holes[i]) begin
    apb_expect(0, holes[i], 0, 1, 1, "unmapped address", value);
    apb_expect(1, holes[i], 32'hFFFF_FFFF, 1, 1, "unmapped address", value);
  end
  for (int offset = 1; offset < 4; offset++) begin
    apb_expect(0, regs("MND_IRQ_ENABLE") + offset, 0, 1, 1, "misaligned address", value);
    apb_expect(1, regs("MND_IRQ_ENABLE") + offset, 32'hF, 1, 1, "misaligned address", value);
  end
  apb_read(regs("MND_IRQ_ENABLE"), value);
  if (value != 0) tb_error($sformatf("APB: misaligned write changed IRQ_ENABLE to %08h", value));
  $display("APB: %0d registers and %0d unmapped addresses checked", list.size(), holes.size());
endtask

// Non-secure reads and writes of every register: every write is refused with
// no effect, secure-read registers refuse reads with zero data, and the rest
// read as they do securely.  A little traffic first makes the counters and
// epochs nonzero, so a write that took effect would show.
task automatic test_apb_secure();
  register_t list[$];
  int unsigned secure_value;
  int unsigned value;
  int unsigned status_before;
  register_list(list);
  standard_setup();
  for (int k = 0; k < 16; k++) send(0, make_line_read(addr_of(fresh_line()), k, 0));
  wait_all_idle();
  for (int k = 0; k < 16; k++)
    send(0, make_line_write(
         addr_of(line_addr_t'(34'h08_0000_000) + line_addr_t'((k + 1) * 67)), k, 0));
  wait_all_idle();

  // A stream with partition 0's prefetcher on makes its prefetch counters
  // nonzero, then the prefetch settings leave their reset values
  apb_write(mnd_part_reg(0, regs("MND_PART_PREFETCH")),
            regs("MND_PREFETCH_ENABLE") | (8 << regs("MND_PREFETCH_DISTANCE_SHIFT")));
  apb_write(regs("MND_COMMIT"), 1);
  apb_write(regs("MND_EPOCH_ADVANCE"), 1);
  repeat (16) @(posedge clk);
  for (int k = 0; k < 24; k++) begin
    send(0, make_line_read(addr_of(line_addr_t'(34'h0C_0000_000) + line_addr_t'(k)), k % 16, 0));
    repeat (4) @(posedge clk);
  end
  wait_all_idle();
  repeat (600) @(posedge clk);
  apb_read(mnd_pf_cnt_reg(0, regs("MND_PF_CNT_ISSUED")), value);
  require(value != 0, "APB: a stream with prefetching on issued no prefetch, PF_ISSUED reads 0");
  apb_write(regs("MND_PF_DISABLE"), 32'h0000_00F0);
  apb_write(mnd_part_reg(3, regs("MND_PART_PREFETCH")),
            regs("MND_PREFETCH_ENABLE") | (10 << regs("MND_PREFETCH_DISTANCE_SHIFT")));

  apb_write(mnd_part_reg(2, regs("MND_PART_EPOCH_TIMER")), 32'h0001_0000);
  apb_write(regs("MND_IRQ_ENABLE"), 32'h5);
  apb_write(regs("MND_MAINT_SEL"), 32'h0003_0012);
  apb_write(mnd_region_reg(3, regs("MND_REGION_START")), 32'h0000_1234);
  apb_read(regs("MND_STATUS"), status_before);

  foreach (list[i]) begin
    apb_expect(0, list[i].address, 0, 1, 0, list[i].name, secure_value);

    // Non-secure read
    apb_expect(0, list[i].address, 0, 0, list[i].secure_read, list[i].name, value);
    if (!list[i].secure_read && list[i].name != "STATUS" && value != secure_value) begin
      tb_error(
          $sformatf(
          "APB: non-secure read of %s gave %08h, secure %08h", list[i].name, value, secure_value));
    end

    // Non-secure write of a value that would change every writable bit
    apb_expect(1, list[i].address,
               list[i].access == ACCESS_WO || list[i].access == ACCESS_W1S ||
               list[i].access == ACCESS_CMD ? 32'hFFFF_FFFF : ~secure_value,
               0, 1, list[i].name, value);
    apb_expect(0, list[i].address, 0, 1, 0, list[i].name, value);
    if (list[i].name != "STATUS" && value != secure_value) begin
      tb_error($sformatf(
               "APB: refused non-secure write changed %s from %08h to %08h",
               list[i].name,
               secure_value,
               value
               ));
    end
  end

  // Commands written non-securely must not have started anything
  apb_read(regs("MND_STATUS"), value);
  if ((value & (regs("MND_STATUS_MAINT_BUSY") | regs("MND_STATUS_REMAP_BUSY"))) != 0) begin
    tb_error($sformatf("APB: STATUS %08h shows work started by non-secure writes", value));
  end
  apb_read(regs("MND_IRQ_STATUS"), value);
  if ((value & regs("MND_IRQ_MAINT_DONE")) != 0) begin
    tb_error("APB: a non-secure MAINT_CTRL write completed a maintenance operation");
  end
  apb_write(mnd_part_reg(2, regs("MND_PART_EPOCH_TIMER")), 0);
  $display("APB: %0d registers checked with non-secure reads and writes", list.size());
endtask
