// ============================================================================
// mnd_test_stash.svh : stash, protection and aging tests
// ============================================================================

// ============================================================================
// Partitions and settings
// ============================================================================

// Partitions of the stash tests, picked by AxUSER[2:0] through the identity
// QoS map: the stashing ISP partition, the reading NPU partition and a third
// one that loads the cache or stashes too
localparam int STASH_PART = 5;
localparam int READER_PART = 6;
localparam int THIRD_PART = 7;

function automatic int unsigned stash_policy(bit read_alloc, bit write_alloc, bit stash_en,
                                             int unsigned cap, int unsigned max_age,
                                             int unsigned lat_class);
  int unsigned word = policy_word(read_alloc, write_alloc, lat_class);
  if (stash_en) word |= regs("MND_POLICY_STASH_EN");
  word |= (cap & regs("MND_POLICY_PROT_CAP_MASK")) << regs("MND_POLICY_PROT_CAP_SHIFT");
  word |= (max_age & regs("MND_POLICY_MAX_AGE_MASK")) << regs("MND_POLICY_MAX_AGE_SHIFT");
  return word;
endfunction

// Shadow settings of one partition and their commit, without the boundary
task automatic stage_partition(int part, int unsigned way_mask, int unsigned policy);
  apb_write(mnd_part_reg(part, regs("MND_PART_WAY_MASK")), way_mask);
  apb_write(mnd_part_reg(part, regs("MND_PART_POLICY")), policy);
  apb_write(regs("MND_COMMIT"), 1 << part);
endtask

task automatic epoch_advance(int unsigned mask);
  apb_write(regs("MND_EPOCH_ADVANCE"), mask);
endtask

task automatic commit_partition(int part, int unsigned way_mask, int unsigned policy);
  int unsigned value;
  stage_partition(part, way_mask, policy);
  epoch_advance(1 << part);
  repeat (4) @(posedge clk);
  apb_read(mnd_part_reg(part, regs("MND_PART_ACTIVE_WAY_MASK")), value);
  require(value == way_mask, $sformatf(
          "partition %0d active way mask %04h after the boundary, programmed %04h",
          part,
          value,
          way_mask
          ));
endtask

// Generation change and reclaim walk of a settings change are over
task automatic wait_settled();
  int unsigned status;
  int unsigned polls = 0;
  int unsigned busy = regs("MND_STATUS_DRAIN_BUSY") | regs("MND_STATUS_MAINT_BUSY") |
      regs("MND_STATUS_REMAP_BUSY");
  do begin
    apb_read(regs("MND_STATUS"), status);
    polls++;
    if (polls > 20 * NUM_SETS + 1000) begin
      tb_error($sformatf("STATUS %08h stays busy after a settings change", status));
      return;
    end
  end while ((status & busy) != 0);
endtask

task automatic set_part_en(bit enable);
  apb_write(regs("MND_CTRL"), enable ? regs("MND_CTRL_PART_EN") : 0);
  repeat (4) @(posedge clk);
  wait_settled();
endtask

// Region live through the remap sequence, pinned to one slice
task automatic pin_region(int region, addr_t base, int unsigned pages, int slice);
  mnd_region_t entry;
  int unsigned status;
  int unsigned polls = 0;
  apb_write(mnd_region_reg(region, regs("MND_REGION_START")), int'(base >> 12));
  apb_write(mnd_region_reg(region, regs("MND_REGION_LIMIT")), int'(base >> 12) + pages - 1);
  apb_write(mnd_region_reg(region, regs("MND_REGION_CTRL")),
            regs("MND_REGION_CTRL_ENABLE") | regs("MND_REGION_CTRL_PINNED") |
                (slice << regs("MND_REGION_CTRL_SLICE_SHIFT")));
  entry                 = '0;
  entry.enable          = 1'b1;
  entry.pinned          = 1'b1;
  entry.slice           = SLICE_W'(slice);
  entry.base            = (ADDR_W - 12)'(base >> 12);
  entry.limit           = (ADDR_W - 12)'((base >> 12) + pages - 1);
  model.regions[region] = entry;
  apb_write(regs("MND_REMAP_CTRL"), regs("MND_REMAP_CTRL_START") | region);
  do begin
    apb_read(regs("MND_STATUS"), status);
    polls++;
    if (polls > 20 * NUM_SETS + 1000) begin
      tb_error("pin_region: STATUS.REMAP_BUSY never fell");
      return;
    end
  end while ((status & regs("MND_STATUS_REMAP_BUSY")) != 0);
endtask

task automatic read_counter(int part, string counter, output int unsigned value);
  apb_read(mnd_cnt_reg(part, regs(counter)), value);
endtask

// ============================================================================
// Transactions and probes
// ============================================================================

function automatic mnd_axi_txn make_stash(addr_t address, int readers, int part, int id,
                                          bit full = 1'b1);
  mnd_axi_txn txn;
  if (full) txn = make_txn(1'b1, address & ~addr_t'(LINE_BYTES - 1), 1, 5, BURST_INCR, id, part);
  else txn = make_txn(1'b1, (address & ~addr_t'(LINE_BYTES - 1)) + 8, 0, 3, BURST_INCR, id, part);
  txn.user = USER_W'({2'(readers), 1'b1, 3'(part)});
  return txn;
endfunction

// Records of the transactions a test watches, matched to them by port, ID,
// direction and line, oldest unmatched first
typedef struct {
  int               port;
  logic [S_ID_W-1:0] axi_id;
  line_addr_t       line;
  bit               write;
  bit               stash;
  int unsigned      serial;
  mnd_ser_outcome_e outcome;
  int               slice;
  longint           cycle;
} probe_record_t;

probe_record_t probe_records[$];
mnd_axi_txn    probe_waiting[$];
int            probe_port   [int unsigned];

always @(posedge clk) begin
  if (rst_n) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ser_valid[s] === 1'b1 && (ser_rec[s].op == OP_READ || ser_rec[s].op == OP_WRITE)) begin
        for (int i = 0; i < probe_waiting.size(); i++) begin
          automatic mnd_axi_txn txn = probe_waiting[i];
          if (txn.accept_cycle >= 0 && role_of(txn) == int'(ser_rec[s].port) &&
              txn.id == ser_rec[s].axi_id && line_of(txn.addr) == ser_rec[s].line &&
              txn.write == ser_rec[s].write) begin
            automatic probe_record_t record;
            record.port    = int'(ser_rec[s].port);
            record.axi_id  = ser_rec[s].axi_id;
            record.line    = ser_rec[s].line;
            record.write   = ser_rec[s].write;
            record.stash   = ser_rec[s].stash;
            record.serial  = txn.serial;
            record.outcome = mnd_ser_outcome_e'(ser_rec[s].outcome);
            record.slice   = s;
            record.cycle   = cycle;
            probe_records.push_back(record);
            probe_waiting.delete(i);
            break;
          end
        end
      end
    end
  end
end

// Port a watched transaction was sent on
function automatic int role_of(mnd_axi_txn txn);
  return probe_port.exists(txn.serial) ? probe_port[txn.serial] : -1;
endfunction

function automatic void send_watched(int port, mnd_axi_txn txn);
  probe_port[txn.serial] = port;
  probe_waiting.push_back(txn);
  send(port, txn);
endfunction

function automatic probe_record_t record_of(mnd_axi_txn txn);
  probe_record_t none;
  foreach (probe_records[i]) if (probe_records[i].serial == txn.serial) return probe_records[i];
  none.outcome = SER_OTHER;
  none.cycle   = -1;
  none.stash   = 1'b0;
  return none;
endfunction

task automatic run_watched(int port, mnd_axi_txn txn);
  send_watched(port, txn);
  wait_txn(txn);
endtask

// A read of the owner partition, which does not take a reader, tells
// whether the line is still held
task automatic probe_line(line_addr_t line, int part, int port, bit expect_hit, string what);
  mnd_axi_txn       txn = make_line_read(addr_of(line), 60, part);
  mnd_ser_outcome_e outcome;
  run_watched(port, txn);
  outcome = record_of(txn).outcome;
  if ((outcome == SER_HIT) != expect_hit) begin
    tb_error($sformatf(
             "%s: line %09h %s, expected %s (owner read serialized as %s at cycle %0d)",
             what,
             line,
             outcome == SER_HIT ? "still held" : "not held",
             expect_hit ? "held" : "evicted",
             outcome.name(),
             record_of(
                 txn
             ).cycle
             ));
  end
endtask

// Misses of the given partition to new lines of one set, enough to push
// every unprotected line of the partition's ways out of it
int unsigned pressure_round = 0;

task automatic press_set(int slice, int set, int part, int port, int count);
  line_addr_t lines[$];
  pressure_round++;
  lines_of_slice_set(slice, set, count,
                     40'h70_0000_0000 + addr_t'(pressure_round) * addr_t'(NUM_SETS * 64 * 4096),
                     lines);
  foreach (lines[i]) begin
    mnd_axi_master_state master = get_master(port);
    while (master.pending >= 8) @(posedge clk);
    send(port, make_line_read(addr_of(lines[i]), 50 + i % 8, part));
  end
  wait_all_idle();
endtask

// Sweep of a boundary over every set, with the scheduler's wait bound per set
task automatic wait_sweep();
  repeat (NUM_SETS * 64 + 1000) @(posedge clk);
endtask

function automatic void expect_outcome(int port, mnd_axi_txn txn, mnd_ser_outcome_e expected,
                                       string what);
  probe_record_t record = record_of(txn);
  if (record.outcome != expected) begin
    tb_error($sformatf(
             "%s: %s serialized as %s at cycle %0d, expected %s",
             what,
             txn.describe(),
             record.outcome.name(),
             record.cycle,
             expected.name()
             ));
  end
endfunction

// ============================================================================
// Common setup of the directed tests
// ============================================================================

// Stashing partition on ways 0 to 3 with WRITE_ALLOC clear, so only the
// stash hint allocates its writes, the reader on ways 4 to 7, the third
// partition on the upper half
task automatic stash_setup(int unsigned cap, int unsigned max_age, bit part_en = 1'b1);
  wait_init_done();
  program_qos_identity();
  commit_partition(STASH_PART, 16'h000F, stash_policy(1, 0, 1, cap, max_age, 1));
  commit_partition(READER_PART, 16'h00F0, stash_policy(1, 1, 0, 0, 0, 1));
  commit_partition(THIRD_PART, 16'hFF00, stash_policy(1, 1, 0, 0, 0, 2));
  if (part_en) set_part_en(1'b1);
  wait_settled();
  set_requesters(100, 0, 0);

  // The boundaries of the commits start sweep passes, which would age a
  // stash made before they reach its set
  wait_sweep();
endtask

function automatic line_addr_t set_line(int slice, int set, int index);
  line_addr_t lines[$];
  lines_of_slice_set(slice, set, index + 1, 40'h38_0000_0000, lines);
  return lines[index];
endfunction

`include "tests/mnd_test_stash_corner.svh"
`include "tests/mnd_test_stash_target.svh"
