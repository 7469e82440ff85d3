// ============================================================================
// mnd_miss_wb_if.sv : MSHR file to write-back unit
// ============================================================================

interface mnd_miss_wb_if #(
    parameter  int unsigned NUM_MSHRS = mnd_pkg::DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
);
  import mnd_pkg::*;

  // Fill read of an allocation or a bypass read
  logic                         fill_req_valid;
  logic       [    INDEX_W-1:0] fill_req_entry;
  logic       [LINE_ADDR_W-1:0] fill_req_line;

  // Dirty victim reserved in the entry's victim-buffer slot
  logic                         victim_req_valid;
  logic       [    INDEX_W-1:0] victim_req_entry;
  logic       [LINE_ADDR_W-1:0] victim_req_line;
  logic       [      SET_W-1:0] victim_req_set;
  logic       [      WAY_W-1:0] victim_req_way;
  logic       [     PART_W-1:0] victim_req_part;

  // Line buffer row written to memory
  logic                         xfer_valid;
  logic                         xfer_ready;
  logic       [    INDEX_W-1:0] xfer_entry;
  logic       [LINE_ADDR_W-1:0] xfer_line;
  logic       [      SET_W-1:0] xfer_set;
  logic       [      WAY_W-1:0] xfer_way;
  logic       [     PART_W-1:0] xfer_part;
  logic                         xfer_lost;
  logic                         xfer_corrected;
  logic                         xfer_uncorrectable;
  mnd_wdata_t                   xfer_data;

  // Victim-buffer slot in use, until its write has left the slice
  logic       [  NUM_MSHRS-1:0] write_busy;

  // MSHRs in use, which can still hand over a write
  logic       [  NUM_MSHRS-1:0] entry_busy;

  // Memory read beat, and whether its SLVERR comes from a poisoned line
  logic                         mem_r_valid;
  mnd_mem_r_t                   mem_r;
  logic                         mem_r_poisoned;

  modport mshr(
      output fill_req_valid,
      output fill_req_entry,
      output fill_req_line,
      output victim_req_valid,
      output victim_req_entry,
      output victim_req_line,
      output victim_req_set,
      output victim_req_way,
      output victim_req_part,
      output xfer_valid,
      input xfer_ready,
      output xfer_entry,
      output xfer_line,
      output xfer_set,
      output xfer_way,
      output xfer_part,
      output xfer_lost,
      output xfer_corrected,
      output xfer_uncorrectable,
      output xfer_data,
      input write_busy,
      output entry_busy,
      input mem_r_valid,
      input mem_r,
      input mem_r_poisoned
  );
  modport writeback(
      input fill_req_valid,
      input fill_req_entry,
      input fill_req_line,
      input victim_req_valid,
      input victim_req_entry,
      input victim_req_line,
      input victim_req_set,
      input victim_req_way,
      input victim_req_part,
      input xfer_valid,
      output xfer_ready,
      input xfer_entry,
      input xfer_line,
      input xfer_set,
      input xfer_way,
      input xfer_part,
      input xfer_lost,
      input xfer_corrected,
      input xfer_uncorrectable,
      input xfer_data,
      output write_busy,
      input entry_busy,
      output mem_r_valid,
      output mem_r,
      output mem_r_poisoned
  );
  modport mon(
      input fill_req_valid,
      input fill_req_entry,
      input fill_req_line,
      input victim_req_valid,
      input victim_req_entry,
      input victim_req_line,
      input victim_req_set,
      input victim_req_way,
      input victim_req_part,
      input xfer_valid,
      input xfer_ready,
      input xfer_entry,
      input xfer_line,
      input xfer_set,
      input xfer_way,
      input xfer_part,
      input xfer_lost,
      input xfer_corrected,
      input xfer_uncorrectable,
      input xfer_data,
      input write_busy,
      input entry_busy,
      input mem_r_valid,
      input mem_r,
      input mem_r_poisoned
  );
endinterface
