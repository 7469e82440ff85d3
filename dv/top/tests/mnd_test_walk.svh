// ============================================================================
// mnd_test_walk.svh : maintenance walks against the memory image
// ============================================================================

// Traffic dirties lines of partitions 0, 1 and 2 in every slice.  A clean of
// the whole address space must leave memory equal to the model's image of
// every line.  A clean-invalidate of partition 2 then runs while all four
// ports stream, and the reads that follow must see the last writes.  A final
// clean-invalidate of everything leaves memory equal to the image again, so
// no dirty line survived a walk and none was written back stale.
task automatic maint_wait_idle(string name, int unsigned limit);
  int unsigned status;
  int unsigned polls = 0;
  do begin
    apb_read(regs("MND_STATUS"), status);
    polls++;
    if (polls > limit) begin
      tb_error($sformatf("%s: MAINT_BUSY still high after %0d polls", name, polls));
      return;
    end
  end while (status & regs("MND_STATUS_MAINT_BUSY"));
endtask

task automatic maint_start(int unsigned op, int unsigned kind, addr_t base, addr_t limit,
                           int unsigned select);
  apb_write(regs("MND_MAINT_BASE_LO"), int'(base[31:0]));
  apb_write(regs("MND_MAINT_BASE_HI"), int'(base[39:32]));
  apb_write(regs("MND_MAINT_LIMIT_LO"), int'(limit[31:0]));
  apb_write(regs("MND_MAINT_LIMIT_HI"), int'(limit[39:32]));
  apb_write(regs("MND_MAINT_SEL"), select);
  apb_write(regs("MND_MAINT_CTRL"), regs("MND_MAINT_CTRL_START") |
            (op << regs("MND_MAINT_CTRL_OP_SHIFT")) | (kind << regs("MND_MAINT_CTRL_KIND_SHIFT")));
endtask

function automatic int memory_mismatches(string name);
  line_addr_t line;
  int         wrong = 0;
  if (model.mem.first(line)) begin
    do begin
      if (get_memory(model.memory_port_of(line)).peek(line) != model.mem[line]) begin
        if (wrong < 4) $display("%s: line %h differs in memory", name, line);
        wrong++;
      end
    end while (model.mem.next(line));
  end
  return wrong;
endfunction

task automatic test_walk_clean();
  mnd_traffic  traffic = make_footprint(64, 6);
  int unsigned value;
  int          wrong;
  longint      start;

  standard_setup();
  set_memories(20, 60, 100, 0);
  set_requesters(100, 0, 0);

  run_mix(traffic, 400, 8, 2);

  // Clean of everything, no traffic
  start = cycle;
  maint_start(0, 0, '0, '1, 0);
  maint_wait_idle("walk_clean", 20000);
  $display("walk_clean: clean of all lines took %0d cycles", cycle - start);
  wrong = memory_mismatches("walk_clean");
  require(wrong == 0, $sformatf("walk_clean: %0d lines differ after the clean", wrong));
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & regs("MND_IRQ_MAINT_DONE")) != 0, "walk_clean: MAINT_DONE not set");
  apb_write(regs("MND_IRQ_STATUS"), regs("MND_IRQ_MAINT_DONE"));
  apb_read(regs("MND_IRQ_STATUS"), value);
  require((value & regs("MND_IRQ_MAINT_DONE")) == 0, "walk_clean: MAINT_DONE not cleared");

  // Clean-invalidate of partition 2 under traffic
  fork
    run_mix(traffic, 400, 8, 2);
    begin
      repeat (200) @(posedge clk);
      maint_start(2, 1, '0, '0, 2 << regs("MND_MAINT_SEL_PART_SHIFT"));
      maint_wait_idle("walk_clean", 40000);
    end
  join
  readback_sweep();

  // Clean-invalidate of a range shorter than the set count
  start = cycle;
  maint_start(2, 0, traffic.base, traffic.base + addr_t'(LINE_BYTES * 100), 0);
  maint_wait_idle("walk_clean", 20000);
  $display("walk_clean: clean-invalidate of 101 lines took %0d cycles", cycle - start);

  // Clean-invalidate of everything
  start = cycle;
  maint_start(2, 0, '0, '1, 0);
  maint_wait_idle("walk_clean", 20000);
  $display("walk_clean: clean-invalidate of all lines took %0d cycles", cycle - start);
  wrong = memory_mismatches("walk_clean");
  require(wrong == 0, $sformatf("walk_clean: %0d lines differ after the clean-invalidate", wrong));

  // A walk over an empty cache costs its visits only
  start = cycle;
  maint_start(1, 0, '0, '1, 0);
  maint_wait_idle("walk_clean", 20000);
  $display("walk_clean: invalidate of all sets with nothing cached took %0d cycles",
           cycle - start);
  readback_sweep();
endtask
