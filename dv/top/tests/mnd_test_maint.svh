// ============================================================================
// mnd_test_maint.svh : maintenance operations under traffic
// ============================================================================

// ============================================================================
// Operation steps
// ============================================================================

task automatic maint_program(mnd_maint_op_e op, mnd_maint_kind_e kind, line_addr_t first,
                             line_addr_t last, int part, int slice, int set, int way);
  addr_t base = addr_of(first);
  addr_t limit = addr_of(last);
  int unsigned select = (part << regs("MND_MAINT_SEL_PART_SHIFT")) |
      (way << regs("MND_MAINT_SEL_WAY_SHIFT")) | (set << regs("MND_MAINT_SEL_SET_SHIFT")) |
      (slice << regs("MND_MAINT_SEL_SLICE_SHIFT"));
  apb_write(regs("MND_MAINT_BASE_LO"), int'(base[31:0]));
  apb_write(regs("MND_MAINT_BASE_HI"), int'(base[39:32]));
  apb_write(regs("MND_MAINT_LIMIT_LO"), int'(limit[31:0]));
  apb_write(regs("MND_MAINT_LIMIT_HI"), int'(limit[39:32]));
  apb_write(regs("MND_MAINT_SEL"), select);
endtask

function automatic int unsigned maint_ctrl_word(mnd_maint_op_e op, mnd_maint_kind_e kind);
  return (int'(op) << regs("MND_MAINT_CTRL_OP_SHIFT")) |
      (int'(kind) << regs("MND_MAINT_CTRL_KIND_SHIFT"));
endfunction

// Program the operands, tell the model, then write START
task automatic maint_launch(mnd_maint_op_e op, mnd_maint_kind_e kind, line_addr_t first = '0,
                            line_addr_t last = '0, int part = 0, int slice = 0, int set = 0,
                            int way = 0);
  int unsigned word = maint_ctrl_word(op, kind);
  maint_program(op, kind, first, last, part, slice, set, way);
  apb_write(regs("MND_MAINT_CTRL"), word);
  model.maint.start_maint(op, kind, first, last, part, slice, set, way, cycle);
  apb_write(regs("MND_MAINT_CTRL"), word | regs("MND_MAINT_CTRL_START"));
endtask

// Poll until MAINT_BUSY falls, then let the model check the visits.  The
// first poll after START must see the operation running in STATUS and in
// MAINT_CTRL.
task automatic maint_wait(string name, bit check_running = 1'b1);
  int unsigned status;
  int unsigned control;
  longint      start = cycle;
  apb_read(regs("MND_STATUS"), status);
  apb_read(regs("MND_MAINT_CTRL"), control);
  if (check_running) begin
    require((status & regs("MND_STATUS_MAINT_BUSY")) != 0, $sformatf(
            "%s: STATUS %08h without MAINT_BUSY right after START", name, status));
    require((control & regs("MND_MAINT_CTRL_START")) != 0, $sformatf(
            "%s: MAINT_CTRL %08h without BUSY right after START", name, control));
  end
  while ((status & regs("MND_STATUS_MAINT_BUSY")) != 0) begin
    if (cycle - start > 4 * model.bound) begin
      tb_error($sformatf("%s: MAINT_BUSY still high %0d cycles after START", name, cycle - start));
      break;
    end
    apb_read(regs("MND_STATUS"), status);
  end
  apb_read(regs("MND_MAINT_CTRL"), control);
  require((control & regs("MND_MAINT_CTRL_START")) == 0, $sformatf(
          "%s: MAINT_CTRL %08h reads BUSY after MAINT_BUSY fell", name, control));
  $display("%s: operation ran %0d cycles", name, cycle - start);
  model.maint.finish(NUM_SLICES, NUM_SETS, cycle);
endtask

// A set and way operation or an empty range can end before the first poll,
// so its busy flag is not required there
task automatic maint_run(string name, mnd_maint_op_e op, mnd_maint_kind_e kind,
                         line_addr_t first = '0, line_addr_t last = '0, int part = 0,
                         int slice = 0, int set = 0, int way = 0);
  maint_launch(op, kind, first, last, part, slice, set, way);
  maint_wait(name, kind != MAINT_BY_SET_WAY && !(kind == MAINT_BY_RANGE && last < first));
endtask

// A reclaim walk follows a settings change once the drain is over: wait for
// GEN to toggle, then for MAINT_BUSY to rise and stay low for 400 cycles
task automatic reclaim_wait(string name, int unsigned gen_before);
  int unsigned status;
  bit          toggled = 1'b0;
  bit          seen = 1'b0;
  longint      start = cycle;
  longint      drained = -1;
  longint      quiet = -1;
  forever begin
    apb_read(regs("MND_STATUS"), status);
    if ((status & regs("MND_STATUS_GEN")) != gen_before) toggled = 1'b1;
    if (toggled && drained < 0 && (status & regs("MND_STATUS_DRAIN_BUSY")) == 0) drained = cycle;
    if ((status & regs("MND_STATUS_MAINT_BUSY")) != 0) begin
      seen  = 1'b1;
      quiet = cycle;
    end else if (seen && cycle - quiet > 400) begin
      // A second change of the same drain can start a second walk
      break;
    end
    if (drained >= 0 && !seen && cycle - drained > 2000) begin
      tb_error($sformatf(
               "%s: no reclaim walk within 2000 cycles of the drain's end at cycle %0d",
               name,
               drained
               ));
      break;
    end
    if (cycle - start > 8 * model.bound) begin
      tb_error($sformatf("%s: reclaim walk not over after %0d cycles, STATUS %08h", name,
                         cycle - start, status));
      break;
    end
  end
  $display("%s: settings changed at cycle %0d, drain over at %0d, reclaim walk over at %0d", name,
           start, drained, cycle);
  model.maint.finish(NUM_SLICES, NUM_SETS, cycle);
endtask

task automatic read_gen(output int unsigned gen);
  int unsigned status;
  apb_read(regs("MND_STATUS"), status);
  gen = status & regs("MND_STATUS_GEN");
endtask

// A commit that removes ways, standard_setup's included, starts a reclaim
// walk, and a START written while it runs starts nothing.  Wait until no
// walk or drain has been seen for 200 cycles.
task automatic wait_maint_idle();
  int unsigned status;
  longint      start = cycle;
  longint      quiet = cycle;
  int unsigned busy = regs("MND_STATUS_MAINT_BUSY") | regs("MND_STATUS_DRAIN_BUSY");
  while (cycle - quiet < 200) begin
    apb_read(regs("MND_STATUS"), status);
    if ((status & busy) != 0) quiet = cycle;
    if (cycle - start > 4 * model.bound) begin
      tb_error($sformatf("STATUS %08h: a walk or drain still runs %0d cycles after setup", status,
                         cycle - start));
      return;
    end
  end
endtask

task automatic maint_setup();
  standard_setup();
  wait_maint_idle();
endtask

// ============================================================================
// Traffic
// ============================================================================

function automatic void line_block(line_addr_t first, int count, ref line_addr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) lines.push_back(first + line_addr_t'(i));
endfunction

// Random line reads, line writes and narrow stores of one partition over a
// list of lines until stop_traffic
task automatic maint_stream(int port, int partition, line_addr_t lines[$], int write_percent,
                            int in_flight, int id_base, int gap = 3, int partition_alt = -1);
  mnd_axi_master_state master = get_master(port);
  while (!stop_traffic) begin
    line_addr_t line = lines[$urandom_range(lines.size()-1)];
    int         id = id_base + $urandom_range(3);
    int         part = partition;
    mnd_axi_txn txn;
    if (partition_alt >= 0 && $urandom_range(1)) part = partition_alt;
    while (master.pending >= in_flight && !stop_traffic) @(posedge clk);
    if (stop_traffic) break;
    if ($urandom_range(99) < write_percent) begin
      if ($urandom_range(3) == 0) begin
        int size = $urandom_range(5);
        int offset = ($urandom_range(LINE_BYTES - 1) >> size) << size;
        txn = make_store(addr_of(line) + addr_t'(offset), size, id, part);
      end else begin
        txn = make_line_write(addr_of(line), id, part);
      end
    end else begin
      txn = make_line_read(addr_of(line), id + 4, part);
    end
    master.send(txn);
    if (gap > 0) repeat ($urandom_range(gap)) @(posedge clk);
  end
endtask

task automatic stop_streams();
  stop_traffic = 1'b1;
  wait fork;
  stop_traffic = 1'b0;
  wait_all_idle();
endtask

// Write or read every line of a list from one port, then wait
task automatic touch_lines(int port, int partition, line_addr_t lines[$], bit write, int id);
  mnd_axi_master_state master = get_master(port);
  foreach (lines[i]) begin
    while (master.pending >= 24) @(posedge clk);
    if (write) master.send(make_line_write(addr_of(lines[i]), id, partition));
    else master.send(make_line_read(addr_of(lines[i]), id, partition));
  end
  wait_all_idle();
endtask

// Every line of the list in memory equals the reference image, which holds
// once none of them can be in the cache
function automatic void check_memory_lines(string name, line_addr_t lines[$]);
  int wrong = 0;
  foreach (lines[i]) begin
    line_data_t held = get_memory(model.memory_port_of(lines[i])).peek(lines[i]);
    if (held != model.read_line(lines[i])) begin
      if (wrong++ < 4) begin
        tb_error($sformatf(
                 "%s: memory holds a stale copy of line %09h after the clean-invalidate",
                 name,
                 lines[i]
                 ));
      end
    end
  end
  if (wrong > 4) tb_error($sformatf("%s: %0d further lines stale in memory", name, wrong - 4));
endfunction

// ============================================================================
// Clean by range while the ISP port streams writes into the range
// ============================================================================

// Every line of the range is written first, so the walk finds dirty lines,
// and the ISP port keeps writing into the range while the NPU and bulk ports
// read it and the CPU port works elsewhere.  At the end of each walk every
// line of the range holds in memory the version of its visit or a newer one.
// The first range covers every set twice, the second a quarter of the sets
// starting mid-way, so it wraps.
task automatic test_maint_clean_range();
  line_addr_t first = line_of(40'h00_5000_0000);
  line_addr_t range[$];
  line_addr_t part_range[$];
  line_addr_t elsewhere[$];
  int         isp = role_port(PROFILE_ISP);
  maint_setup();
  set_memories(20, 80, 90, 5);
  set_requesters(100, 0, 0);
  line_block(first, 2 * NUM_SETS, range);
  line_block(first + line_addr_t'(2 * NUM_SETS + NUM_SETS / 2 + 3), NUM_SETS / 4, part_range);
  line_block(line_of(40'h00_6000_0000), 4 * NUM_SETS, elsewhere);
  foreach (range[i]) model.maint.watch(range[i]);
  foreach (part_range[i]) model.maint.watch(part_range[i]);
  touch_lines(isp, 2, range, 1'b1, 1);
  touch_lines(isp, 2, part_range, 1'b1, 2);

  for (int round = 0; round < 2; round++) begin
    line_addr_t target[$] = round == 0 ? range : part_range;
    fork
      maint_stream(isp, 2, target, 100, 16, 0, 2);
      maint_stream(role_port(PROFILE_NPU), 2, target, 0, 16, 8);
      maint_stream(role_port(PROFILE_CPU), 1, elsewhere, 40, 16, 16);
      maint_stream(role_port(PROFILE_BULK), 0, target, 20, 16, 24);
    join_none
    repeat (400) @(posedge clk);
    maint_run($sformatf("clean_range round %0d", round), MAINT_CLEAN, MAINT_BY_RANGE, target[0],
              target[$]);
    require(model.maint.lines_visited != 0, $sformatf(
            "clean_range round %0d: the walk met no line of the range in the cache", round));
    repeat (400) @(posedge clk);
    stop_streams();
  end
  readback_sweep();
endtask

// ============================================================================
// Invalidate and clean-invalidate under traffic
// ============================================================================

// Partition 2 owns the target lines: half written (dirty), half read (clean).
// Partition 1 owns lines outside the selection.  With all four ports busy,
// reads of lines not cached yet are issued into the selection just before
// START, so the walk meets fills pending with a slow memory and hits in
// flight.  The model drops each selected line at its visit, with its dirty
// data for INVALIDATE, so every later read is checked against the memory's
// older copy, and no request may hit a dropped line before one allocates it
// again.
task automatic test_maint_drop();
  string           op_name = "inv";
  string           kind_name = "range";
  mnd_maint_op_e   op;
  mnd_maint_kind_e kind;
  line_addr_t      first = line_of(40'h00_7000_0000);
  line_addr_t      targets[$];
  line_addr_t      dirty[$];
  line_addr_t      clean[$];
  line_addr_t      pending[$];
  line_addr_t      streamed[$];
  line_addr_t      outside[$];
  int unsigned     dropped = 0;
  int unsigned     lost = 0;
  int unsigned     pending_met = 0;
  longint          walk_start;
  mnd_axi_txn      fills[$];
  int              isp = role_port(PROFILE_ISP);
  int              npu = role_port(PROFILE_NPU);
  int              cpu = role_port(PROFILE_CPU);
  int              bulk = role_port(PROFILE_BULK);
  void'($value$plusargs("MAINT_OP=%s", op_name));
  void'($value$plusargs("MAINT_KIND=%s", kind_name));
  op   = op_name == "inv" ? MAINT_INVALIDATE : MAINT_CLEAN_INV;
  kind = kind_name == "range" ? MAINT_BY_RANGE : (kind_name == "part" ? MAINT_BY_PART :
                                                  MAINT_BY_SET_WAY);
  maint_setup();
  set_memories(60, 200, 90, 5);
  set_requesters(100, 0, 0);

  // Target lines and lines left alone.  The last third of the targets is
  // read only just before START, a few lines in the first sets the walk
  // visits, so their fills are still pending there.
  line_block(first, 3 * NUM_SETS, targets);
  foreach (targets[i]) begin
    if (i < NUM_SETS) dirty.push_back(targets[i]);
    else if (i < NUM_SETS + NUM_SETS / 2) clean.push_back(targets[i]);
    if (i < 2 * NUM_SETS) streamed.push_back(targets[i]);
    else pending.push_back(targets[i]);
  end
  line_block(first + line_addr_t'(4 * NUM_SETS), NUM_SETS, outside);
  touch_lines(isp, 2, dirty, 1'b1, 1);
  touch_lines(npu, 2, clean, 1'b0, 1);
  touch_lines(cpu, 1, outside, 1'b1, 1);
  dirty = {dirty, outside};

  for (int round = 0; round < (kind == MAINT_BY_SET_WAY ? 12 : 1); round++) begin
    fork
      maint_stream(isp, 2, streamed, 60, 12, 0);
      maint_stream(npu, 2, clean, 0, 12, 8);
      maint_stream(cpu, 1, outside, 40, 12, 16);
      maint_stream(bulk, 0, dirty, 30, 12, 24);
    join_none
    repeat (300) @(posedge clk);

    // Fills pending at the visit
    fills.delete();
    for (int k = 0; k < 8; k++) begin
      line_addr_t line = pending[(round * 8 + k) % pending.size()];
      fills.push_back(make_line_read(addr_of(line), 40 + k, 2));
      send(npu, fills[$]);
    end
    repeat (4) @(posedge clk);

    case (kind)
      MAINT_BY_RANGE: begin
        maint_launch(op, kind, targets[0], targets[$]);
      end
      MAINT_BY_PART: begin
        maint_launch(op, kind, '0, '0, 2);
      end
      default: begin
        // A dirty way on even rounds and a clean one on odd rounds, from
        // the ways the records placed
        int unsigned picks[$];
        int unsigned key;
        foreach (model.maint.resident[k]) begin
          if (model.maint.is_dirty(model.maint.resident[k].line) == (round % 2 == 0))
            picks.push_back(k);
        end
        if (picks.size() == 0) foreach (model.maint.resident[k]) picks.push_back(k);
        require(picks.size() != 0, "maint_drop: no line in the cache to select by set and way");
        key = picks[$urandom_range(picks.size() - 1)];
        maint_launch(op, kind, '0, '0, 0, key / (MAX_SETS * MAX_WAYS),
                     (key / MAX_WAYS) % MAX_SETS, key % MAX_WAYS);
      end
    endcase
    walk_start = model.maint.start_cycle;
    maint_wait($sformatf("maint_drop %s %s round %0d", op_name, kind_name, round),
               kind != MAINT_BY_SET_WAY);
    dropped += model.maint.lines_dropped;
    lost += model.maint.dirty_lost;
    repeat (300) @(posedge clk);
    stop_streams();

    // A read that missed before the walk started, was answered only after
    // it started and was visited afterwards had its fill pending when the
    // walk came to its set, since a visit waits for such a fill
    foreach (fills[k]) begin
      longint visit = model.maint.visit_of(line_of(fills[k].addr));
      if (visit > fills[k].accept_cycle && fills[k].accept_cycle < walk_start &&
          fills[k].first_cycle > walk_start && !read_was_hit(npu, fills[k])) begin
        pending_met++;
      end
    end
  end

  // A slice or set beyond the build selects nothing
  if (kind == MAINT_BY_SET_WAY && NUM_SLICES < MAX_SLICES) begin
    maint_run("maint_drop slice beyond the build", op, kind, '0, '0, 0, NUM_SLICES, 0, 0);
    require(model.maint.records == 0, $sformatf(
            "maint_drop: %0d visits for slice %0d, which the build lacks", model.maint.records,
            NUM_SLICES));
  end
  if (kind == MAINT_BY_SET_WAY && NUM_SETS < MAX_SETS) begin
    maint_run("maint_drop set beyond the build", op, kind, '0, '0, 0, 0, NUM_SETS, 0);
    require(model.maint.records == 0, $sformatf(
            "maint_drop: %0d visits for set %0d, which the build lacks", model.maint.records,
            NUM_SETS));
  end

  $display("maint_drop: %0d lines dropped, %0d of them with dirty data lost, %0d fills pending at a visit",
           dropped, lost, pending_met);
  require(dropped != 0, "maint_drop: no selected line was in the cache at its visit");
  if (kind != MAINT_BY_SET_WAY) begin
    require(pending_met != 0, "maint_drop: the walk met no pending fill");
  end
  if (op == MAINT_INVALIDATE) begin
    require(lost != 0, "maint_drop: no dirty line was invalidated, so lost data was not checked");
  end
  readback_sweep();
endtask

// ============================================================================
// START while busy and the completion interrupt
// ============================================================================

// A clean of partition 2 with many dirty lines and a slow memory runs long.
// An INVALIDATE of the same partition written with START while it runs must
// start nothing: no further visit is seen, no dirty data is lost and the
// busy flag falls once.  MAINT_DONE sets IRQ_STATUS and, when enabled, irq,
// and writing one clears both.  A reclaim walk is not started through
// MAINT_CTRL and leaves MAINT_DONE clear.
task automatic test_maint_busy_irq();
  line_addr_t lines[$];
  int unsigned value;
  int unsigned gen;
  int unsigned status;
  int unsigned done_bit = regs("MND_IRQ_MAINT_DONE");
  int unsigned unknown_before;
  int unsigned way_mask[NUM_PARTS];
  int unsigned policy[NUM_PARTS];
  maint_setup();
  set_memories(150, 250, 100, 0);
  set_requesters(100, 0, 0);
  line_block(line_of(40'h00_5800_0000), 4 * NUM_SETS, lines);
  touch_lines(role_port(PROFILE_ISP), 2, lines, 1'b1, 1);

  apb_write(regs("MND_IRQ_ENABLE"), done_bit);
  apb_read(regs("MND_IRQ_STATUS"), value);
  require(value == 0 && irq === 1'b0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h irq %b before any operation", value, irq));

  // START while busy
  unknown_before = model.maint.unknown_records;
  maint_launch(MAINT_CLEAN, MAINT_BY_PART, '0, '0, 2);
  apb_read(regs("MND_STATUS"), status);
  require((status & regs("MND_STATUS_MAINT_BUSY")) != 0, $sformatf(
          "maint_busy_irq: STATUS %08h without MAINT_BUSY after START", status));
  apb_write(regs("MND_MAINT_CTRL"), maint_ctrl_word(MAINT_INVALIDATE, MAINT_BY_PART) |
            regs("MND_MAINT_CTRL_START"));
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & done_bit) == 0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h with MAINT_DONE while the clean runs", value));
  maint_wait("maint_busy_irq clean", 1'b0);
  require(model.maint.lines_visited != 0, "maint_busy_irq: the clean met no line of partition 2");
  @(posedge clk);
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & done_bit) != 0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h without MAINT_DONE after the clean", value));
  require(irq === 1'b1, "maint_busy_irq: irq low with MAINT_DONE set and enabled");
  for (int k = 0; k < 40; k++) begin
    apb_read(regs("MND_STATUS"), status);
    require((status & regs("MND_STATUS_MAINT_BUSY")) == 0, $sformatf(
            "maint_busy_irq: MAINT_BUSY high again at cycle %0d, the START written while busy started an operation",
            cycle));
    repeat (8) @(posedge clk);
  end
  require(model.maint.unknown_records == unknown_before, $sformatf(
          "maint_busy_irq: %0d visits after the clean ended",
          model.maint.unknown_records - unknown_before));

  // Clear
  apb_write(regs("MND_IRQ_STATUS"), done_bit);
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & done_bit) == 0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h after writing one to MAINT_DONE", value));
  require(irq === 1'b0, "maint_busy_irq: irq high after MAINT_DONE was cleared");

  // Disabled: the status bit sets, irq stays low
  apb_write(regs("MND_IRQ_ENABLE"), 0);
  maint_run("maint_busy_irq set and way", MAINT_CLEAN, MAINT_BY_SET_WAY, '0, '0, 0, 0, 1, 0);
  @(posedge clk);
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & done_bit) != 0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h without MAINT_DONE after the set and way clean", value));
  require(irq === 1'b0, "maint_busy_irq: irq high with MAINT_DONE disabled");
  apb_write(regs("MND_IRQ_STATUS"), done_bit);

  // Reserved KIND 3 starts nothing, and a limit below the base visits
  // nothing but completes
  apb_write(regs("MND_MAINT_CTRL"), maint_ctrl_word(MAINT_CLEAN_INV, MAINT_RECLAIM) |
            regs("MND_MAINT_CTRL_START"));
  for (int k = 0; k < 8; k++) begin
    apb_read(regs("MND_STATUS"), status);
    require((status & regs("MND_STATUS_MAINT_BUSY")) == 0, $sformatf(
            "maint_busy_irq: STATUS %08h with MAINT_BUSY after a START with reserved KIND 3", status));
  end
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & done_bit) == 0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h with MAINT_DONE after a START with reserved KIND 3", value));
  require(model.maint.unknown_records == unknown_before, $sformatf(
          "maint_busy_irq: %0d visits after a START with reserved KIND 3",
          model.maint.unknown_records - unknown_before));
  maint_run("maint_busy_irq empty range", MAINT_CLEAN_INV, MAINT_BY_RANGE, lines[9], lines[3]);
  require(model.maint.records == 0, $sformatf(
          "maint_busy_irq: %0d visits for a range whose limit is below its base", model.maint.records));
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & done_bit) != 0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h without MAINT_DONE after the empty range", value));
  apb_write(regs("MND_IRQ_STATUS"), done_bit);

  // A reclaim walk after a mask reduction does not set MAINT_DONE
  apb_write(regs("MND_IRQ_ENABLE"), done_bit);
  foreach (way_mask[p]) begin
    way_mask[p] = regs("MND_PART_WAY_MASK_RESET");
    policy[p]   = regs("MND_PART_POLICY_RESET");
  end
  policy[2]   = policy_word(1, 1, regs("MND_CLASS_REALTIME"));
  way_mask[2] = 16'h00FF;
  read_gen(gen);
  model.maint.start_reclaim(way_mask, cycle);
  set_partitions(8'b0000_0100, way_mask, policy);
  reclaim_wait("maint_busy_irq reclaim", gen);
  repeat (4) @(posedge clk);
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & done_bit) == 0, $sformatf(
          "maint_busy_irq: IRQ_STATUS %08h with MAINT_DONE after the reclaim walk", value));
  require(irq === 1'b0, "maint_busy_irq: irq high after the reclaim walk");
  readback_sweep();
endtask

// ============================================================================
// Reset in the middle of a walk
// ============================================================================

// A clean-invalidate of partition 2 runs under traffic with a slow memory.
// Reset lands while it is part-way.  From the first cycle after reset
// MAINT_BUSY and MAINT_CTRL.BUSY read zero, no further visit is seen, every
// port offers a read and a write in the first cycle after reset, and they
// complete with the memory's data.  A new operation then runs to its end.
task automatic test_reset_maint();
  line_addr_t  lines[$];
  line_addr_t  other[$];
  mnd_axi_txn  txns[$];
  int unsigned status;
  int unsigned control;
  int          polls = 0;
  longint      first_done = -1;
  int unsigned unknown_before;
  maint_setup();
  set_memories(100, 200, 100, 0);
  set_requesters(100, 0, 0);
  line_block(line_of(40'h00_5c00_0000), 4 * NUM_SETS, lines);
  line_block(line_of(40'h00_5e00_0000), 2 * NUM_SETS, other);
  touch_lines(role_port(PROFILE_ISP), 2, lines, 1'b1, 1);

  fork
    maint_stream(role_port(PROFILE_ISP), 2, lines, 60, 12, 0);
    maint_stream(role_port(PROFILE_CPU), 1, other, 40, 12, 16);
  join_none
  repeat (100) @(posedge clk);
  maint_launch(MAINT_CLEAN_INV, MAINT_BY_PART, '0, '0, 2);
  while (model.maint.records < NUM_SLICES * NUM_SETS / 4 && polls++ < 20000) @(posedge clk);
  require(model.maint.records != 0, "reset_maint: the walk made no visit before the reset");
  require(model.maint.walk != mnd_maint_model::WALK_NONE, "reset_maint: no walk running at the reset");
  $display("reset_maint: reset after %0d visits at cycle %0d", model.maint.records, cycle);

  stop_traffic = 1'b1;
  @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  model.reset();
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  model.resync_from_memories();
  unknown_before = model.maint.unknown_records;
  wait fork;
  stop_traffic = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    mnd_axi_txn read_txn = make_line_read(addr_of(lines[p * 7]), 1, 0);
    mnd_axi_txn write_txn = make_line_write(addr_of(lines[p * 7 + 1]), 2, 0);
    send(p, read_txn);
    send(p, write_txn);
    txns.push_back(read_txn);
    txns.push_back(write_txn);
  end

  // Busy flags from the first cycle after reset until INIT_DONE
  do begin
    apb_read(regs("MND_STATUS"), status);
    apb_read(regs("MND_MAINT_CTRL"), control);
    require((status & regs("MND_STATUS_MAINT_BUSY")) == 0, $sformatf(
            "reset_maint: STATUS %08h with MAINT_BUSY at cycle %0d after reset", status, cycle));
    require((control & regs("MND_MAINT_CTRL_START")) == 0, $sformatf(
            "reset_maint: MAINT_CTRL %08h reads BUSY at cycle %0d after reset", control, cycle));
    if ((status & regs("MND_STATUS_INIT_DONE")) != 0) first_done = cycle;
  end while (first_done < 0 && cycle - reset_release_cycle < NUM_SETS * 4 + 2000);
  require(first_done >= 0, "reset_maint: STATUS.INIT_DONE never read one");
  foreach (txns[i]) wait_txn(txns[i]);
  require(first_accept_cycle - reset_release_cycle >= NUM_SETS, $sformatf(
          "reset_maint: request accepted %0d cycles after reset, before the %0d-set sweep",
          first_accept_cycle - reset_release_cycle, NUM_SETS));
  repeat (NUM_SETS * 2) @(posedge clk);
  require(model.maint.unknown_records == unknown_before, $sformatf(
          "reset_maint: %0d visits after the reset, the walk went on",
          model.maint.unknown_records - unknown_before));

  // The engine takes a new operation
  maint_setup();
  touch_lines(role_port(PROFILE_ISP), 2, other, 1'b1, 3);
  maint_run("reset_maint clean after reset", MAINT_CLEAN, MAINT_BY_PART, '0, '0, 2);
  require(model.maint.lines_visited != 0, "reset_maint: the clean after reset met no line");
  readback_sweep();
endtask
