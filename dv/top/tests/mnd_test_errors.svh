// ============================================================================
// mnd_test_errors.svh : memory error responses on fills with merged writes
// ============================================================================

// Failed fill reads of a line since the error log was last cleared
function automatic int fill_errors_logged(line_addr_t line);
  int count = 0;
  for (int i = model.err_log_start; i < model.err_events.size(); i++) begin
    if (model.err_events[i].kind == ERR_FILL_RESP && model.err_events[i].line == line) count++;
  end
  return count;
endfunction

// The memory answers every read of a chosen line with SLVERR or DECERR and a
// long latency, so partial stores and reads from several ports merge into the
// fill that fails.  Reads that depended on the fill get the memory's response.
// The stores were acknowledged, so their bytes must reach memory: once the
// error is removed, a read of the line returns them over the old contents.
// Each failed fill read is a FILL_RESP event of the error log, with no
// count and no interrupt.
task automatic test_fill_error();
  standard_setup();
  set_memories(150, 150, 100, 0);
  clear_err_state();
  for (int round = 0; round < 12; round++) begin
    line_addr_t   line = fresh_line();
    mnd_mem_state memory = get_memory(model.memory_port_of(line));
    addr_t        base = addr_of(line);
    string        where = $sformatf("fill_error round %0d", round);
    memory.read_error[line] = (round % 2 == 0) ? RESP_SLVERR : RESP_DECERR;
    case (round % 3)
      0: begin
        send(other_port(0), make_store(base + addr_t'($urandom_range(7) * 8), 3, 1, 0));
        repeat (8) @(posedge clk);
        send(other_port(1), make_store(base + addr_t'(32 + $urandom_range(7) * 4), 2, 2, 0));
        repeat (8) @(posedge clk);
        send(other_port(2), make_line_read(base, 3, 0));
      end
      1: begin
        send(other_port(2), make_line_read(base, 3, 0));
        repeat (8) @(posedge clk);
        send(other_port(0), make_store(base + addr_t'($urandom_range(63)), 0, 1, 0));
        repeat (8) @(posedge clk);
        send(other_port(1), make_store(base + addr_t'($urandom_range(15) * 2), 1, 2, 0));
      end
      default: begin
        send(other_port(0), make_txn(1'b1, base + 8, 3, 3, BURST_INCR, 1, 0));
        repeat (4) @(posedge clk);
        send(other_port(3), make_txn(1'b0, base, 3, 4, BURST_INCR, 4, 0));
      end
    endcase
    wait_all_idle();
    memory.read_error.delete(line);
    send(other_port(3), make_line_read(base, 5, 0));
    wait_all_idle();
    require(fill_errors_logged(line) != 0, $sformatf(
            "%s: no failed fill read of line %09h at the memory", where, line));
    check_err_state(where);
    clear_err_state();
  end
  require(model.error_responses != 0, "fill_error: no read saw the memory's error response");
  set_memories(20, 60, 100, 0);
endtask
