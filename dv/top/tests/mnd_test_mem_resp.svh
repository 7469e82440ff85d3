// ============================================================================
// mnd_test_mem_resp.svh : memory responses that name no outstanding operation
// ============================================================================

// Error kind and IRQ_STATUS bit of the memory response check
localparam int unsigned MEM_RESP_KIND = 11;
localparam int unsigned IRQ_MEM_RESP = 32'h10;

// Rounds whose stray R beat and B were taken in one cycle
int unsigned both_channels_together = 0;

// Reports of the memory ports at mnd_llc.mem_err, and irq of recent cycles
typedef struct {
  longint cycle;
  int     slice;
  bit     several;
} mem_report_t;

mem_report_t mem_reports[NUM_MEM_PORTS][$];
logic        irq_history[longint];

always @(posedge clk) begin
  if (rst_n) begin
    for (int m = 0; m < NUM_MEM_PORTS; m++) begin
      if (mem_err_tap[m].valid === 1'b1) begin
        mem_reports[m].push_back('{cycle, int'(mem_err_tap[m].slice), mem_err_tap[m].several});
        if (mem_reports[m].size() > 64) void'(mem_reports[m].pop_front());
      end
    end
    irq_history[cycle] = irq;
    if (irq_history.exists(cycle - 4096)) irq_history.delete(cycle - 4096);
  end
end

// ============================================================================
// Setup and checks
// ============================================================================

task automatic mem_resp_setup();
  int known;
  int unsigned header_bit;
  standard_setup();
  set_memories(10, 60, 85, 10);
  for (int m = 0; m < NUM_MEM_PORTS; m++) begin
    mnd_mem_state memory = get_memory(m);
    memory.id_slices = NUM_SLICES;
    memory.id_mshrs  = NUM_MSHRS;
  end
  header_bit = mnd_reg_value("MND_IRQ_MEM_RESP", known);
  require(known != 0 && header_bit == IRQ_MEM_RESP, $sformatf(
          "register header gives IRQ_STATUS.MEM_RESP as %08h (known %0d), specified %08h",
          header_bit, known, IRQ_MEM_RESP));
  header_bit = mnd_reg_value("MND_ERR_MEM_RESP", known);
  require(known != 0 && header_bit == MEM_RESP_KIND, $sformatf(
          "register header gives error kind MEM_RESP as %0d (known %0d), specified %0d",
          header_bit, known, MEM_RESP_KIND));
  apb_write(regs("MND_IRQ_ENABLE"), IRQ_MEM_RESP);
  mem_resp_clear();
endtask

task automatic mem_resp_clear();
  apb_write(regs("MND_ERRLOG_STATUS"), regs("MND_ERRLOG_VALID"));
  apb_write(regs("MND_IRQ_STATUS"), regs("MND_IRQ_ERR_UNCORR") | regs("MND_IRQ_LOST_DATA") |
            regs("MND_IRQ_POISON_FULL") | IRQ_MEM_RESP);
endtask

task automatic wait_inject(mnd_mem_inject record, string where);
  longint start = cycle;
  while (!record.done) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      tb_error($sformatf("%s: injected %s not taken by the block after %0d cycles", where,
                         record.kind.name(), cycle - start));
      return;
    end
  end
endtask

// Neither the log nor IRQ_STATUS nor irq shows an error
task automatic check_no_mem_resp(string where);
  int unsigned status;
  apb_read(regs("MND_ERRLOG_STATUS"), status);
  require((status & regs("MND_ERRLOG_VALID")) == 0, $sformatf(
          "%s: error log valid (kind %0d slice %0d) with no response injected", where,
          log_field(status, "KIND"), log_field(status, "SLICE")));
  apb_read(regs("MND_IRQ_STATUS"), status);
  require((status & IRQ_MEM_RESP) == 0, $sformatf(
          "%s: IRQ_STATUS %02h has MEM_RESP with no response injected", where, status));
  require(irq === 1'b0, $sformatf("%s: irq=%b with no response injected", where, irq));
endtask

// The log holds MEM_RESP of the given slice, OVERFLOW follows the number of
// events, MEM_RESP alone is set in IRQ_STATUS, and no counter moved. Both are
// cleared afterwards, and irq must follow.
task automatic check_mem_resp(string where, int slice, int events_min, int events_max,
                              bit enabled);
  int unsigned status;
  int unsigned value;
  bit overflow;
  repeat (24) @(posedge clk);
  apb_read(regs("MND_ERRLOG_STATUS"), status);
  overflow = (status & regs("MND_ERRLOG_OVERFLOW")) != 0;
  if ((status & regs("MND_ERRLOG_VALID")) == 0) begin
    tb_error($sformatf("%s: error log empty, expected MEM_RESP of slice %0d", where, slice));
  end else begin
    require(log_field(status, "KIND") == MEM_RESP_KIND && log_field(status, "SLICE") == slice,
            $sformatf("%s: error log holds kind %0d slice %0d, expected kind %0d slice %0d",
                      where, log_field(status, "KIND"), log_field(status, "SLICE"),
                      MEM_RESP_KIND, slice));
    require(events_min <= 1 || overflow, $sformatf(
            "%s: error log OVERFLOW clear after %0d MEM_RESP events", where, events_min));
    require(events_max != 1 || !overflow, $sformatf(
            "%s: error log OVERFLOW set after one MEM_RESP event", where));
  end
  apb_read(regs("MND_IRQ_STATUS"), status);
  require((status & IRQ_MEM_RESP) != 0, $sformatf(
          "%s: IRQ_STATUS %02h without MEM_RESP", where, status));
  require((status & (regs("MND_IRQ_ERR_UNCORR") | regs("MND_IRQ_LOST_DATA") |
                     regs("MND_IRQ_POISON_FULL"))) == 0, $sformatf(
          "%s: IRQ_STATUS %02h has an error bit besides MEM_RESP", where, status));
  require(irq === enabled, $sformatf(
          "%s: irq=%b with IRQ_STATUS %02h and IRQ_ENABLE.MEM_RESP=%0b", where, irq, status,
          enabled));
  for (int p = 0; p < NUM_PARTS; p++) begin
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_ERR_CORR")), value);
    require(value == 0, $sformatf("%s: partition %0d ERR_CORR %0d", where, p, value));
    apb_read(mnd_cnt_reg(p, regs("MND_CNT_ERR_UNCORR")), value);
    require(value == 0, $sformatf("%s: partition %0d ERR_UNCORR %0d", where, p, value));
  end
  mem_resp_clear();
  repeat (4) @(posedge clk);
  check_no_mem_resp({where, " after the clear"});
endtask

// A memory port reports in the cycle after the response is taken, with ID
// bits [8:6] of the response, or of the R beat when a dropped B comes in the
// same cycle (several). With the bit enabled and IRQ_STATUS clear before,
// irq rises two cycles after the report.
task automatic check_report(mnd_mem_inject record, int port, int slice, bit several,
                            bit irq_timed, string where);
  longint report_cycle = record.done_cycle + 1;
  bit     found = 1'b0;
`ifndef MND_NETLIST
  foreach (mem_reports[port][i]) begin
    if (mem_reports[port][i].cycle == report_cycle) begin
      found = 1'b1;
      require(mem_reports[port][i].slice == slice && mem_reports[port][i].several == several,
              $sformatf("%s: memory port %0d reported slice %0d several %0b in cycle %0d, expected slice %0d several %0b",
                        where, port, mem_reports[port][i].slice, mem_reports[port][i].several,
                        report_cycle, slice, several));
    end
  end
  require(found, $sformatf("%s: memory port %0d made no report in cycle %0d, after the response in cycle %0d",
                           where, port, report_cycle, record.done_cycle));
  if (irq_timed) begin
    require(irq_history.exists(report_cycle + 2) && irq_history[report_cycle + 1] === 1'b0 &&
                irq_history[report_cycle + 2] === 1'b1,
            $sformatf("%s: irq %b, %b in cycles %0d and %0d after the report in cycle %0d", where,
                      irq_history[report_cycle + 1], irq_history[report_cycle + 2],
                      report_cycle + 1, report_cycle + 2, report_cycle));
  end
`endif
endtask

// ============================================================================
// Stray and repeated responses under traffic
// ============================================================================

// A line that memory port serves and nobody has touched
function automatic line_addr_t fresh_line_on(int port);
  line_addr_t line = fresh_line();
  while (model.memory_port_of(line) != port) line = fresh_line();
  return line;
endfunction

// One injection on one memory port, checked in the log, IRQ_STATUS and irq
task automatic stray_round(int round, int choice);
  int            port = $urandom_range(NUM_MEM_PORTS - 1);
  mnd_mem_state  memory = get_memory(port);
  int            slice = $urandom_range(NUM_SLICES - 1);
  bit            enabled = (round % 4) != 3;
  int            events;
  string         where;
  mnd_mem_inject record;
  apb_write(regs("MND_IRQ_ENABLE"), enabled ? IRQ_MEM_RESP : 0);
  // A write that bypasses the cache, or a read miss, makes sure that a B or
  // a read comes on this port for a repeated response, or that an address
  // waits there for a stray of its ID while the stray holds AR or AW
  case (choice)
    0: record = memory.inject_stray(1'b0, STRAY_IDLE, slice);
    1: record = memory.inject_stray(1'b1, STRAY_IDLE, slice);
    2: begin
      record = memory.inject_repeat_b();
      send(role_port(PROFILE_BULK), make_line_write(addr_of(fresh_line_on(port)), 48,
                                                    NO_ALLOC_PART));
    end
    3: begin
      record = memory.inject_extra_beat();
      send(role_port(PROFILE_CPU), make_line_read(addr_of(fresh_line_on(port)), 48, 0));
    end
    4: record = memory.inject_stray(1'b0, STRAY_ALIAS);
    5: record = memory.inject_stray(1'b0, STRAY_OTHER_PORT);
    6: record = memory.inject_stray(1'b1, STRAY_OTHER_PORT);
    7: record = memory.inject_stray(1'b0, STRAY_ABSENT_SLICE);
    8: record = memory.inject_stray(1'b1, STRAY_ABSENT_SLICE);
    9: record = memory.inject_stray(1'b0, STRAY_OTHER_CHANNEL);
    10: record = memory.inject_stray(1'b1, STRAY_OTHER_CHANNEL);
    13, 14: begin
      line_addr_t line = fresh_line_on(port);
      record = memory.inject_last(line, choice == 13);
      send(role_port(PROFILE_CPU), make_line_read(addr_of(line), 48, 0));
    end
    11: begin
      record = memory.inject_stray(1'b0, STRAY_PENDING);
      send(role_port(PROFILE_CPU), make_line_read(addr_of(fresh_line_on(port)), 48, 0));
    end
    default: begin
      record = memory.inject_stray(1'b1, STRAY_PENDING);
      send(role_port(PROFILE_BULK), make_line_write(addr_of(fresh_line_on(port)), 48,
                                                    NO_ALLOC_PART));
    end
  endcase
  wait_inject(record, $sformatf("stray round %0d", round));
  where = $sformatf("stray round %0d, memory port %0d, %s", round, port, record.describe());
  if (!record.done) return;
  // Each dropped R beat is an event of its own, so a stray pair is two, and
  // so is a fill with RLAST on its first beat only
  events = record.kind inside {INJECT_STRAY_READ, INJECT_EARLY_LAST} ? 2 : 1;
  repeat (4) @(posedge clk);
  check_report(record, port, record.slice(), 1'b0, enabled && events == 1, where);
  check_mem_resp(where, record.slice(), events, events, enabled);
endtask

// Two strays one after the other: the first is held and OVERFLOW is set
task automatic stray_pair_round(int round);
  int            first_port = $urandom_range(NUM_MEM_PORTS - 1);
  int            second_port = $urandom_range(NUM_MEM_PORTS - 1);
  int            first_slice = $urandom_range(NUM_SLICES - 1);
  int            second_slice = (first_slice + 1) % NUM_SLICES;
  mnd_mem_inject first;
  mnd_mem_inject second;
  string         where = $sformatf("stray pair round %0d", round);
  apb_write(regs("MND_IRQ_ENABLE"), IRQ_MEM_RESP);
  first = get_memory(first_port).inject_stray(1'b1, STRAY_IDLE, first_slice);
  wait_inject(first, where);
  repeat (8) @(posedge clk);
  second = get_memory(second_port).inject_stray(1'b0, STRAY_IDLE, second_slice);
  wait_inject(second, where);
  if (!first.done || !second.done) return;
  check_mem_resp({where, ", ", first.describe(), " then ", second.describe()}, first.slice(), 3,
                 3, 1'b1);
endtask

// A single stray R beat and a stray B of another slice start together on
// one memory port. Taken in one cycle, the R beat's slice is held, and
// otherwise the earlier one's.
task automatic stray_both_channels_round(int round);
  int            port = $urandom_range(NUM_MEM_PORTS - 1);
  mnd_mem_state  memory = get_memory(port);
  int            read_slice = $urandom_range(NUM_SLICES - 1);
  int            write_slice = (read_slice + 1) % NUM_SLICES;
  mnd_mem_inject read;
  mnd_mem_inject write;
  int            held;
  string         where;
  apb_write(regs("MND_IRQ_ENABLE"), IRQ_MEM_RESP);
  memory.inject_hold = 1'b1;
  read = memory.inject_stray(1'b0, STRAY_IDLE, read_slice);
  read.beats = 1;
  write = memory.inject_stray(1'b1, STRAY_IDLE, write_slice);
  repeat (2) @(posedge clk);
  memory.inject_hold = 1'b0;
  wait_inject(read, "stray R and B");
  wait_inject(write, "stray R and B");
  if (!read.done || !write.done) return;
  held = write.done_cycle < read.done_cycle ? write.slice() : read.slice();
  where = $sformatf("stray round %0d on memory port %0d, %s at cycle %0d, %s at cycle %0d", round,
                    port, read.describe(), read.done_cycle, write.describe(), write.done_cycle);
  repeat (4) @(posedge clk);
  if (read.done_cycle == write.done_cycle) begin
    both_channels_together++;
    check_report(read, port, read.slice(), 1'b1, 1'b0, where);
  end else begin
    check_report(read, port, read.slice(), 1'b0, 1'b0, where);
    check_report(write, port, write.slice(), 1'b0, 1'b0, where);
  end
  check_mem_resp(where, held, 2, 2, 1'b1);
endtask

// A stray B on every memory port at once, each for its own slice, in the
// reverse order of the ports. Of the strays taken in the first cycle the log
// holds the one of the lowest memory port.
task automatic stray_all_ports_round(int round);
  mnd_mem_inject records[$];
  longint        first_cycle = -1;
  int            held = -1;
  int            base = $urandom_range(NUM_SLICES - 1);
  string         where = $sformatf("stray round %0d on every memory port", round);
  apb_write(regs("MND_IRQ_ENABLE"), IRQ_MEM_RESP);
  for (int m = 0; m < NUM_MEM_PORTS; m++) begin
    records.push_back(get_memory(m).inject_stray(1'b1, STRAY_IDLE, (base + NUM_SLICES - m) %
                                                 NUM_SLICES));
  end
  foreach (records[i]) wait_inject(records[i], where);
  foreach (records[i]) begin
    if (!records[i].done) return;
    if (first_cycle < 0 || records[i].done_cycle < first_cycle) first_cycle = records[i].done_cycle;
  end
  foreach (records[i]) begin
    if (records[i].done_cycle == first_cycle && held < 0) held = records[i].slice();
  end
  foreach (records[i]) where = {where, ", ", records[i].describe(), $sformatf(
                                " at cycle %0d", records[i].done_cycle)};
  check_mem_resp(where, held, records.size(), records.size(), 1'b1);
endtask

// Every fourth round injects two strays one after the other, an R beat
// and a B together, or one on each memory port, and the others take the
// single injections in turn
localparam int STRAY_CHOICES = 15;

task automatic stray_rounds(int rounds);
  int choice = 0;
  repeat (200) @(posedge clk);
  check_no_mem_resp("traffic before the first injection");
  for (int round = 0; round < rounds; round++) begin
    if (round % 12 == 5) begin
      stray_pair_round(round);
    end else if (round % 12 == 8) begin
      stray_both_channels_round(round);
    end else if (round % 12 == 11) begin
      stray_all_ports_round(round);
    end else begin
      stray_round(round, choice);
      choice = (choice + 1) % STRAY_CHOICES;
    end
    repeat ($urandom_range(60, 10)) @(posedge clk);
  end
endtask

// Stray R beat pairs, stray B responses, repeated B responses, third R
// beats and fills with a wrong RLAST on every memory port while all four
// requester ports run their traffic profiles.
// Each injection must be logged as MEM_RESP with the slice of its ID, set
// IRQ_STATUS.MEM_RESP and irq when enabled, and leave the traffic alone: the
// reference model checks every read, and every line is read back at the end.
task automatic test_mem_resp_stray();
  mnd_traffic traffic;
  int rounds = 36;
  int kinds[inject_e];
  int pending[inject_e];
  void'($value$plusargs("ROUNDS=%d", rounds));
  mem_resp_setup();
  set_requesters(85, 10, 3);
  traffic = make_footprint(32, 6);
  stop_traffic = 1'b0;
  fork
    begin
      fork
        run_profile(PROFILE_ISP, traffic, 1 << 20, 12, 6);
        run_profile(PROFILE_NPU, traffic, 1 << 20, 12, 6);
        run_profile(PROFILE_CPU, traffic, 1 << 20, 12, 6);
        run_profile(PROFILE_BULK, traffic, 1 << 20, 12, 6);
      join
    end
    begin
      stray_rounds(rounds);
      stop_traffic = 1'b1;
    end
  join
  stop_traffic = 1'b0;
  wait_all_idle();
  set_requesters(100, 0, 0);
  readback_sweep();
  repeat (100) @(posedge clk);
  check_no_mem_resp("after the read-back");

  for (int m = 0; m < NUM_MEM_PORTS; m++) begin
    mnd_mem_state memory = get_memory(m);
    require(memory.inject_idle(), $sformatf(
            "memory port %0d: injections left waiting at the end", m));
    foreach (memory.injected[i]) begin
      inject_e kind = memory.injected[i].kind;
      kinds[kind] = kinds.exists(kind) ? kinds[kind] + 1 : 1;
      if (memory.injected[i].pending) pending[kind] = pending.exists(kind) ? pending[kind] + 1 : 1;
    end
  end
  foreach (kinds[kind]) begin
    $display("injected %0d %s, %0d of them for an address waiting for its handshake", kinds[kind],
             kind.name(), pending.exists(kind) ? pending[kind] : 0);
  end
  require(kinds.exists(INJECT_STRAY_READ) && kinds.exists(INJECT_STRAY_WRITE) &&
              kinds.exists(INJECT_REPEAT_WRITE) && kinds.exists(INJECT_EXTRA_BEAT),
          "mem_resp_stray: not every kind of stray response was injected");
  // A run of fewer rounds, as in the coverage runs, skips the later choices
  if (rounds >= 2 * STRAY_CHOICES) begin
    require(kinds.exists(INJECT_EARLY_LAST) && kinds.exists(INJECT_MISSING_LAST),
            "mem_resp_stray: no fill with a wrong RLAST was injected");
    require(pending.exists(INJECT_STRAY_READ) && pending.exists(INJECT_STRAY_WRITE),
            "mem_resp_stray: no stray took the ID of an address waiting for its handshake");
  end
  require(model.reads_completed != 0, "mem_resp_stray: no read completed");
  $display("stray R beat and B taken in one cycle on one memory port in %0d rounds",
           both_channels_together);
endtask

// ============================================================================
// Reads with a wrong RLAST
// ============================================================================

// Read misses whose fill gets RLAST on its first beat and not on its second,
// or on neither. The block places beats by its own count, so the read returns
// the line's data, and each mismatch is a MEM_RESP event of the line's slice.
// Some reads are wider than a beat, and some lines take a store that merges
// into the fill. Each line is read once more after the fill.
task automatic test_mem_resp_last();
  int rounds = 16;
  void'($value$plusargs("ROUNDS=%d", rounds));
  mem_resp_setup();
  check_no_mem_resp("after setup");
  for (int round = 0; round < rounds; round++) begin
    line_addr_t    line = fresh_line();
    addr_t         base = addr_of(line);
    mnd_mem_state  memory = get_memory(model.memory_port_of(line));
    bit            early = (round % 2) == 0;
    bit            enabled = (round % 4) != 1;
    int            port = round % NUM_PORTS;
    int            slice = model.slice_of(line);
    mnd_mem_inject record = memory.inject_last(line, early);
    mnd_axi_txn    read;
    mnd_axi_txn    again;
    string         where;
    apb_write(regs("MND_IRQ_ENABLE"), enabled ? IRQ_MEM_RESP : 0);
    case (round % 3)
      0: read = make_line_read(base, 1, 0);
      1: read = make_txn(1'b0, base, 3, 4, BURST_INCR, 1, 0);
      default: begin
        memory.latency_min = 120;
        memory.latency_max = 120;
        read = make_line_read(base, 1, 0);
        send(other_port(port + 1), make_store(base + addr_t'($urandom_range(7) * 8), 3, 2, 0));
        repeat (6) @(posedge clk);
      end
    endcase
    send(port, read);
    wait_txn(read);
    wait_inject(record, $sformatf("last round %0d", round));
    wait_all_idle();
    memory.latency_min = 10;
    memory.latency_max = 60;
    where = $sformatf("last round %0d, line %09h, %s", round, line, record.describe());
    for (int n = 0; n < read.beats(); n++) begin
      require(read.rresp[n] == RESP_OKAY, $sformatf(
              "%s: read beat %0d RRESP %0d", where, n, read.rresp[n]));
    end
    require(record.slice() == slice, $sformatf(
            "%s: fill read of a line of slice %0d went out with ID %03h", where, slice,
            record.id));
    check_report(record, model.memory_port_of(line), slice, 1'b0, enabled && !early, where);
    check_mem_resp(where, slice, early ? 2 : 1, early ? 2 : 1, enabled);
    again = make_line_read(base, 2, 0);
    send(other_port(port + 2), again);
    wait_txn(again);
    wait_all_idle();
    check_no_mem_resp({where, " after a second read"});
  end
endtask

// ============================================================================
// A read whose response is lost, and reset
// ============================================================================

// A read miss is answered under another slice's idle ID, so both beats are
// dropped and the read waits while traffic goes on. A reset in mid-traffic
// ends it, clears the log, and leaves no ID outstanding: a stray under the
// read's own ID is then dropped and reported, and traffic and a read-back
// of every line run as before.
task automatic test_mem_resp_reset();
  mnd_traffic    traffic = make_footprint(32, 8);
  line_addr_t    line = fresh_line();
  int            port = model.memory_port_of(line);
  mnd_mem_state  memory = get_memory(port);
  int            slice = (model.slice_of(line) + 1) % NUM_SLICES;
  mnd_mem_inject record;
  mnd_axi_txn    read;
  int unsigned   completed;
  string         where;
  mem_resp_setup();
  drops_allowed = 1'b1;
  set_requesters(85, 10, 3);

  record = memory.inject_wrong_id(line, slice);
  read = make_line_read(addr_of(line), 50, 0);
  send(role_port(PROFILE_CPU), read);
  wait_inject(record, "wrong ID");
  where = $sformatf("read of line %09h with ID %03h answered as %s", line, record.owner_id,
                    record.describe());
  check_mem_resp(where, slice, 2, 2, 1'b1);

  stop_traffic = 1'b0;
  fork
    run_mix(traffic, 100000, 12, 4);
  join_none
  completed = model.reads_completed;
  repeat (3000) @(posedge clk);
  require(!read.done, $sformatf("%s: the read completed", where));
  require(model.reads_completed > completed + 100, $sformatf(
          "%s: %0d reads completed in 3000 cycles of traffic", where,
          model.reads_completed - completed));

  stop_traffic = 1'b1;
  @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  model.reset();
  repeat (6) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  model.resync_from_memories();
  wait fork;
  require(read.aborted, $sformatf("%s: the read was not ended by the reset", where));
  standard_setup();
  check_no_mem_resp("after the reset");
  mem_resp_setup();

  record = memory.inject_stray(1'b0, STRAY_GIVEN, -1, record.owner_id);
  wait_inject(record, "stray after the reset");
  check_mem_resp({"after the reset, ", record.describe()}, record.slice(), 2, 2, 1'b1);

  stop_traffic = 1'b0;
  run_mix(traffic, 150, 12, 4);
  set_requesters(100, 0, 0);
  readback_sweep();
  check_no_mem_resp("after the read-back");
endtask
