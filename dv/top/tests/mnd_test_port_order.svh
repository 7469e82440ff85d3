// ============================================================================
// mnd_test_port_order.svh : one transaction at a time, for netlist runs
// ============================================================================

// Every transaction is waited for before the next is sent, so the line order
// is known at the ports and the model needs no serialization record.  Each
// port writes, stores into and reads back a line of its own, reads a line
// that misses, and writes and reads through the partition without
// allocation.  One set of slice 0 then takes two lines more than it has ways,
// so dirty victims go to memory and are read back from it.
localparam int unsigned PORT_ORDER_SET = 5;

task automatic run_one(int port, mnd_axi_txn txn);
  send(port, txn);
  wait_txn(txn);
endtask

task automatic test_port_order();
  line_addr_t lines[$];
  int unsigned memory_writes = 0;
  int unsigned memory_reads = 0;
  standard_setup();
  set_memories(10, 30, 100, 0);

  // Own line, narrow store and a miss on every port
  for (int p = 0; p < NUM_PORTS; p++) begin
    line_addr_t line = fresh_line();
    line_addr_t cold = fresh_line();
    run_one(p, make_line_write(addr_of(line), p, 1));
    run_one(p, make_line_read(addr_of(line), p, 1));
    run_one(p, make_store(addr_of(line) + 40, 2, p, 1));
    run_one(p, make_txn(1'b0, addr_of(line) + 32, 1, 5, BURST_WRAP, p, 1));
    run_one(p, make_line_read(addr_of(cold), p, 1));
  end

  // Partition without allocation
  for (int p = 0; p < NUM_PORTS; p++) begin
    line_addr_t line = fresh_line();
    run_one(p, make_line_write(addr_of(line), 8 + p, 3));
    run_one(p, make_line_read(addr_of(line), 8 + p, 3));
  end

  // Set overflow with dirty victims
  lines_of_slice_set(0, PORT_ORDER_SET, NUM_WAYS + 2, addr_of(fresh_line()), lines);
  foreach (lines[i]) run_one(i % NUM_PORTS, make_line_write(addr_of(lines[i]), 16, 1));
  foreach (lines[i]) run_one(i % NUM_PORTS, make_line_read(addr_of(lines[i]), 17, 1));

  for (int m = 0; m < NUM_MEM_PORTS; m++) begin
    memory_writes += get_memory(m).writes;
    memory_reads += get_memory(m).reads;
  end
  require(memory_writes != 0, "port_order: no write reached memory");
  require(memory_reads != 0, "port_order: no read reached memory");
endtask
