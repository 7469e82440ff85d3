// ============================================================================
// mnd_mshr_lineout.sv : line buffer readers, fill writes and memory rows
// ============================================================================

module mnd_mshr_lineout
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
) (
    input logic clk,
    input logic rst_n,

    mnd_darray_if.missq darray,
    mnd_miss_wb_if.mshr wb,

    // Entries ready for each reader
    input logic [NUM_MSHRS-1:0] fill_candidate,
    input logic [NUM_MSHRS-1:0] victim_candidate,
    input logic [NUM_MSHRS-1:0] send_candidate,

    // Entry fields
    input logic [  NUM_MSHRS-1:0] kind_alloc,
    input logic [  NUM_MSHRS-1:0] has_write,
    input logic [LINE_ADDR_W-1:0] entry_line[NUM_MSHRS],
    input logic [      SET_W-1:0] entry_set [NUM_MSHRS],
    input logic [      WAY_W-1:0] entry_way [NUM_MSHRS],
    input logic [     PART_W-1:0] entry_part[NUM_MSHRS],

    // Delivery of buffered beats
    input  logic               deliver_request,
    input  logic [INDEX_W-1:0] deliver_entry,
    output logic               deliver_grant,

    // Line buffer read port
    output logic                         buffer_read_valid,
    input  logic                         buffer_read_ready,
    output logic       [    INDEX_W-1:0] buffer_read_entry,
    input  logic       [     LINE_W-1:0] buffer_fill,
    input  logic       [ LINE_WORDS-1:0] buffer_fill_single,
    input  logic       [ LINE_WORDS-1:0] buffer_fill_double,
    input  mnd_wdata_t                   buffer_merge,
    input  logic       [WDATA_WORDS-1:0] buffer_merge_single,
    input  logic       [WDATA_WORDS-1:0] buffer_merge_double,

    // Entry events
    output logic [NUM_MSHRS-1:0] victim_load_event,
    output logic [NUM_MSHRS-1:0] fill_start_event,
    output logic [NUM_MSHRS-1:0] fill_spoil_event,
    output logic [NUM_MSHRS-1:0] send_start_event,
    output logic [NUM_MSHRS-1:0] xfer_done,

    // Errors of the fill row in the line-out stage
    output logic               stage_fill_check,
    output logic [INDEX_W-1:0] stage_entry,
    output logic               stage_corrected,
    output logic               stage_uncorrectable,

    // Row error reported by the line-out stage, fill write or memory row
    output logic stage_row_corrected
);

  logic [NUM_MSHRS-1:0] fill_onehot;
  logic [NUM_MSHRS-1:0] victim_onehot;
  logic [NUM_MSHRS-1:0] send_onehot;
  logic [  INDEX_W-1:0] fill_entry;
  logic [  INDEX_W-1:0] victim_entry;
  logic [  INDEX_W-1:0] send_entry;
  logic                 fill_any;
  logic                 victim_any;
  logic                 send_any;

  // ==========================================================================
  // Miss-path operations to the data array
  // ==========================================================================
  // A dirty victim is read out before the fill of its way is written. Victim
  // reads leave on a port of their own, beside the fills.
  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_fill_pick (
      .bits  (fill_candidate),
      .onehot(fill_onehot),
      .index (fill_entry),
      .valid (fill_any)
  );

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_victim_pick (
      .bits  (victim_candidate),
      .onehot(victim_onehot),
      .index (victim_entry),
      .valid (victim_any)
  );

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_send_pick (
      .bits  (send_candidate),
      .onehot(send_onehot),
      .index (send_entry),
      .valid (send_any)
  );

  // Buffer readers: delivery, fill write, send to memory
  localparam int unsigned READERS = 3;
  localparam int unsigned READ_DELIVER = 0;
  localparam int unsigned READ_FILL = 1;
  localparam int unsigned READ_SEND = 2;

  logic                            miss_valid_q;
  mnd_darray_miss_t                miss_q;
  logic                            miss_free;
  logic                            vread_valid_q;
  mnd_darray_vread_t               vread_q;
  logic                            vread_free;
  logic                            xfer_valid_q;
  logic                            xfer_free;
  logic                            stage_valid_q;
  logic                            stage_send_q;
  logic              [INDEX_W-1:0] stage_entry_q;
  logic                            stage_fill_busy;
  logic                            stage_send_busy;
  logic                            victim_load;
  logic              [READERS-1:0] read_request;
  logic              [READERS-1:0] read_pick;
  logic              [        1:0] read_pick_index;
  logic                            read_any;
  logic              [READERS-1:0] read_grant;

  assign miss_free                  = ~miss_valid_q | darray.miss_ready;
  assign vread_free                 = ~vread_valid_q | darray.vread_ready;
  assign xfer_free                  = ~xfer_valid_q | wb.xfer_ready;
  assign stage_fill_busy            = stage_valid_q & ~stage_send_q;
  assign stage_send_busy            = stage_valid_q & stage_send_q;
  assign victim_load                = victim_any & vread_free;

  assign read_request[READ_DELIVER] = deliver_request;
  assign read_request[READ_FILL]    = fill_any & miss_free & ~stage_fill_busy;
  assign read_request[READ_SEND]    = send_any & xfer_free & ~stage_send_busy;

  mnd_rr_arb #(
      .N(READERS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_request),
      .advance    (buffer_read_ready),
      .grant      (read_pick),
      .grant_index(read_pick_index),
      .any        (read_any)
  );

  assign buffer_read_valid = read_any;
  assign read_grant = buffer_read_ready ? read_pick : '0;
  assign deliver_grant = read_grant[READ_DELIVER];

  always_comb begin
    case (read_pick_index)
      2'(READ_FILL): buffer_read_entry = fill_entry;
      2'(READ_SEND): buffer_read_entry = send_entry;
      default:       buffer_read_entry = deliver_entry;
    endcase
  end

  // Line-out stage: the row read last cycle goes to the array or to memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_send_q  <= 1'b0;
      stage_entry_q <= '0;
    end else begin
      stage_valid_q <= read_grant[READ_FILL] | read_grant[READ_SEND];
      stage_send_q  <= read_grant[READ_SEND];
      stage_entry_q <= read_grant[READ_SEND] ? send_entry : fill_entry;
    end
  end

  // Line-out errors
  // Merged bytes count only once the entry has a write, and a fill word that
  // they wholly overwrite is not used. A fill that finds an uncorrectable
  // word is not written to the array: the entry fails as if memory had
  // answered SLVERR, and its merged bytes go to memory with their errors.
  logic                  stage_has_write;
  logic [LINE_WORDS-1:0] stage_fill_used;
  logic                  stage_merge_corrected;
  logic                  stage_merge_uncorrectable;
  logic                  stage_fill_corrected;
  logic                  stage_fill_uncorrectable;
  logic                  stage_spoiled;
  logic                  stage_fill_ok;

  assign stage_has_write = has_write[stage_entry_q];

  for (genvar word = 0; word < LINE_WORDS; word++) begin : g_stage_used
    assign stage_fill_used[word] = ~stage_has_write | ~&buffer_merge.be[word*(WORD_W/8)+:WORD_W/8];
  end

  assign stage_merge_corrected = stage_fill_busy & stage_has_write & (|buffer_merge_single);
  assign stage_merge_uncorrectable = stage_has_write & (|buffer_merge_double);
  assign stage_fill_corrected = |(buffer_fill_single & stage_fill_used);
  assign stage_fill_uncorrectable = |(buffer_fill_double & stage_fill_used);
  assign stage_spoiled = stage_fill_uncorrectable | stage_merge_uncorrectable;
  assign stage_fill_ok = stage_fill_busy & ~stage_spoiled;

  logic [LINE_W-1:0] merged_line;

  always_comb begin
    merged_line = buffer_fill;
    for (int unsigned byte_index = 0; byte_index < LINE_BE_W; byte_index++) begin
      if (stage_has_write && buffer_merge.be[byte_index]) begin
        merged_line[byte_index*8+:8] = buffer_merge.data[byte_index*8+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_valid_q <= 1'b0;
    end else if (stage_fill_ok) begin
      miss_valid_q <= 1'b1;
    end else if (darray.miss_ready) begin
      miss_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_fill_ok) begin
      miss_q <= mnd_darray_miss_t'{
          set: entry_set[stage_entry_q],
          way: entry_way[stage_entry_q],
          mshr: MSHR_W'(stage_entry_q),
          data: merged_line
      };
    end
  end

  // Victim reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vread_valid_q <= 1'b0;
    end else if (victim_load) begin
      vread_valid_q <= 1'b1;
    end else if (darray.vread_ready) begin
      vread_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (victim_load) begin
      vread_q <= mnd_darray_vread_t'{
          set: entry_set[victim_entry],
          way: entry_way[victim_entry],
          mshr: MSHR_W'(victim_entry)
      };
    end
  end

  assign darray.vread_valid = vread_valid_q;
  assign darray.vread       = vread_q;

  assign darray.miss_valid  = miss_valid_q;
  assign darray.miss        = miss_q;

  // Rows sent to memory
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid_q <= 1'b0;
    end else if (stage_send_busy) begin
      xfer_valid_q <= 1'b1;
    end else if (wb.xfer_ready) begin
      xfer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_send_busy) begin
      wb.xfer_entry <= stage_entry_q;
      wb.xfer_line <= entry_line[stage_entry_q];
      wb.xfer_set <= entry_set[stage_entry_q];
      wb.xfer_way <= entry_way[stage_entry_q];
      wb.xfer_part <= entry_part[stage_entry_q];
      wb.xfer_lost <= kind_alloc[stage_entry_q];
      wb.xfer_corrected <= |buffer_merge_single;
      wb.xfer_uncorrectable <= |buffer_merge_double;
      wb.xfer_data <= buffer_merge;
    end
  end

  assign wb.xfer_valid = xfer_valid_q;

  assign xfer_done = (xfer_valid_q && wb.xfer_ready) ? (NUM_MSHRS'(1) << wb.xfer_entry) : '0;

  // ==========================================================================
  // Entry events
  // ==========================================================================
  logic [NUM_MSHRS-1:0] stage_onehot;

  assign stage_onehot        = NUM_MSHRS'(1) << stage_entry_q;
  assign victim_load_event   = victim_load ? victim_onehot : '0;
  assign fill_start_event    = read_grant[READ_FILL] ? fill_onehot : '0;
  assign fill_spoil_event    = (stage_fill_busy && stage_spoiled) ? stage_onehot : '0;
  assign send_start_event    = read_grant[READ_SEND] ? send_onehot : '0;

  assign stage_fill_check    = stage_fill_busy;
  assign stage_entry         = stage_entry_q;
  assign stage_corrected     = stage_fill_corrected | stage_merge_corrected;
  assign stage_uncorrectable = stage_fill_uncorrectable;
  assign stage_row_corrected = stage_send_busy ? (|buffer_merge_single) : stage_merge_corrected;

endmodule
