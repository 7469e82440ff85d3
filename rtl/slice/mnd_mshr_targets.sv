// ============================================================================
// mnd_mshr_targets.sv : merged read targets and fill beat delivery
// ============================================================================

module mnd_mshr_targets
  import mnd_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = DEF_MSHRS,
    parameter  int unsigned NUM_PORTS = DEF_PORTS,
    localparam int unsigned INDEX_W   = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1,
    localparam int unsigned TARGETS   = 4,
    localparam int unsigned SLOT_W    = 2,
    localparam int unsigned COUNT_W   = 3
) (
    input logic clk,
    input logic rst_n,

    // New read target from S5
    input logic               push_valid,
    input logic [INDEX_W-1:0] push_entry,
    input logic [ PORT_W-1:0] push_port,
    input logic [  ROB_W-1:0] push_tag,
    input logic [  BEATS-1:0] push_beats,
    input logic               push_after_write,

    // Fill beats held in the buffer
    input logic      [NUM_MSHRS-1:0][BEATS-1:0] beat_present,
    input mnd_resp_e                            beat_resp   [NUM_MSHRS][BEATS],

    // Memory read beat arriving this cycle
    input logic                    arrive_valid,
    input logic      [INDEX_W-1:0] arrive_entry,
    input logic                    arrive_beat,
    input mnd_resp_e               arrive_resp,
    input logic      [ DATA_W-1:0] arrive_data,

    // Buffer read port, data one cycle after the grant
    output logic                         read_valid,
    input  logic                         read_grant,
    output logic       [    INDEX_W-1:0] read_entry,
    input  logic       [     LINE_W-1:0] read_fill,
    input  logic       [ LINE_WORDS-1:0] read_fill_single,
    input  logic       [ LINE_WORDS-1:0] read_fill_double,
    input  mnd_wdata_t                   read_merge,
    input  logic       [WDATA_WORDS-1:0] read_merge_single,
    input  logic       [WDATA_WORDS-1:0] read_merge_double,

    // Targets held per entry
    output logic [NUM_MSHRS-1:0][COUNT_W-1:0] target_count,

    // Errors in the buffered beat sent this cycle
    output logic               check_valid,
    output logic [INDEX_W-1:0] check_entry,
    output logic               check_corrected,
    output logic               check_uncorrectable,
    output logic               check_dirty,
    output logic               check_row_corrected,

    // Beats toward the slice response unit
    output logic       out_valid,
    input  logic       out_ready,
    output mnd_rdata_t out_beat
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [ROB_W-1:0]  tag;
    logic [BEATS-1:0]  beats;
    logic              after_write;
  } target_t;

  // ==========================================================================
  // Target lists
  // ==========================================================================
  target_t                              list_q      [NUM_MSHRS] [TARGETS];
  logic    [NUM_MSHRS-1:0][ SLOT_W-1:0] head_q;
  logic    [NUM_MSHRS-1:0][COUNT_W-1:0] count_q;
  logic    [NUM_MSHRS-1:0]              second_q;

  target_t                              head_target [NUM_MSHRS];
  logic    [NUM_MSHRS-1:0]              cursor_beat;
  logic    [NUM_MSHRS-1:0]              cursor_last;

  // The cursor walks the beats of the head target in order. second_q marks
  // that beat 0 of a two-beat target has been sent.
  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_cursor
    assign head_target[entry] = list_q[entry][head_q[entry]];
    assign cursor_beat[entry] = (head_target[entry].beats == 2'b10) |
        ((head_target[entry].beats == 2'b11) & second_q[entry]);
    assign cursor_last[entry] = (head_target[entry].beats != 2'b11) | second_q[entry];
  end

  assign target_count = count_q;

  // ==========================================================================
  // Port locks
  // ==========================================================================
  // The two beats of one line stay together on a port, so a port that has
  // seen beat 0 of a line takes nothing else from this unit until beat 1.
  logic [NUM_PORTS-1:0]              lock_valid_q;
  logic [NUM_PORTS-1:0][INDEX_W-1:0] lock_entry_q;
  logic [NUM_MSHRS-1:0]              lock_ok;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      lock_ok[entry] = 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (head_target[entry].port == PORT_W'(port)) begin
          lock_ok[entry] = ~lock_valid_q[port] | (lock_entry_q[port] == INDEX_W'(entry));
        end
      end
    end
  end

  // ==========================================================================
  // Output queue space
  // ==========================================================================
  logic                         queue_push;
  mnd_rdata_t                   queue_push_beat;
  logic                         queue_ready;
  logic       [OUT_COUNT_W-1:0] queue_count;
  logic                         stage_valid_q;
  logic                         direct_room;
  logic                         buffered_room;

  // A buffered read pushes one cycle after its grant, so its room counts the
  // beat already in flight.
  assign direct_room   = ~stage_valid_q & queue_ready;
  assign buffered_room = (queue_count + OUT_COUNT_W'(stage_valid_q)) < OUT_COUNT_W'(OUT_DEPTH);

  // ==========================================================================
  // Direct delivery of an arriving beat
  // ==========================================================================
  // A beat goes straight from memory to the output when it is the next beat
  // of its entry's head target and that target wants unmerged fill data. The
  // terms are formed for every entry and the arriving entry picks its own, so
  // the decode of the beat's ID runs beside them.
  logic [NUM_MSHRS-1:0] has_target;
  logic [NUM_MSHRS-1:0] direct_ok;
  logic [NUM_MSHRS-1:0] arrive_onehot;
  logic [NUM_MSHRS-1:0] arrive_match;
  logic                 direct_fire;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_direct
    assign has_target[entry] = (count_q[entry] != '0);
    assign direct_ok[entry]  = has_target[entry] & ~head_target[entry].after_write & lock_ok[entry];
  end

  assign arrive_onehot = NUM_MSHRS'(1) << arrive_entry;
  assign arrive_match  = arrive_onehot & direct_ok & (arrive_beat ? cursor_beat : ~cursor_beat);
  assign direct_fire   = arrive_valid & direct_room & (|arrive_match);

  // ==========================================================================
  // Delivery from the buffer
  // ==========================================================================
  logic [NUM_MSHRS-1:0] eligible;
  logic [NUM_MSHRS-1:0] next_onehot;
  logic [  INDEX_W-1:0] next_index;
  logic                 next_any;
  logic                 pick_valid_q;
  logic [NUM_MSHRS-1:0] pick_onehot_q;
  logic [  INDEX_W-1:0] pick_index_q;
  logic                 pick_eligible;
  logic                 pick_load;
  logic                 buffered_fire;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_eligible
    assign eligible[entry] = has_target[entry] & beat_present[entry][cursor_beat[entry]] &
        lock_ok[entry];
  end

  // The entry to read is picked a cycle ahead and checked again when it is
  // read, so the buffer address leaves a flop. A pick that is no longer
  // eligible is dropped, and one that waits for the buffer port is kept.
  // The held pick is also the round-robin pointer: the next pick is the
  // first eligible entry above it, else the first one.
  logic [NUM_MSHRS-1:0] above_pick;
  logic [NUM_MSHRS-1:0] upper_onehot;
  logic [  INDEX_W-1:0] upper_index;
  logic                 upper_any;
  logic [NUM_MSHRS-1:0] base_onehot;
  logic [  INDEX_W-1:0] base_index;

  assign above_pick[0] = 1'b0;
  for (genvar entry = 1; entry < NUM_MSHRS; entry++) begin : g_above_pick
    assign above_pick[entry] = |pick_onehot_q[entry-1:0];
  end

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_pick_upper (
      .bits  (eligible & above_pick),
      .onehot(upper_onehot),
      .index (upper_index),
      .valid (upper_any)
  );

  mnd_prio_enc #(
      .N(NUM_MSHRS)
  ) u_pick_base (
      .bits  (eligible),
      .onehot(base_onehot),
      .index (base_index),
      .valid (next_any)
  );

  assign next_onehot   = upper_any ? upper_onehot : base_onehot;
  assign next_index    = upper_any ? upper_index : base_index;

  assign pick_eligible = pick_valid_q & (|(pick_onehot_q & eligible));
  assign pick_load     = ~pick_eligible | read_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_onehot_q <= '0;
      pick_index_q  <= '0;
    end else if (pick_load) begin
      pick_valid_q  <= next_any;
      pick_onehot_q <= next_onehot;
      pick_index_q  <= next_index;
    end
  end

  // The request does not wait for the arriving beat's outcome, which would
  // put the ID decode in front of the buffer address. A grant in a cycle
  // with a direct delivery is dropped, the row read goes unused and the
  // pick moves on.
  assign read_valid    = pick_eligible & buffered_room;
  assign buffered_fire = read_grant & ~direct_fire;
  assign read_entry    = pick_index_q;

  // ==========================================================================
  // Cursor advance
  // ==========================================================================
  logic                 issue_fire;
  logic [  INDEX_W-1:0] issue_entry;
  logic [NUM_MSHRS-1:0] issue_onehot;
  logic                 issue_last;
  logic [NUM_PORTS-1:0] issue_port_hit;

  assign issue_fire   = direct_fire | buffered_fire;
  assign issue_entry  = direct_fire ? arrive_entry : pick_index_q;
  assign issue_onehot = direct_fire ? arrive_onehot : pick_onehot_q;

  // The lock update selects with the one-hot issue vector rather than the
  // index, because the arriving beat decides between the two sources late.
  assign issue_last   = |(issue_onehot & cursor_last);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_issue_port
    logic [NUM_MSHRS-1:0] head_on_port;

    for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_entry
      assign head_on_port[entry] = (head_target[entry].port == PORT_W'(port));
    end

    assign issue_port_hit[port] = issue_fire & (|(issue_onehot & head_on_port));
  end

  // The buffered stage loads only without a direct delivery, so its fields
  // come from the pick alone.
  logic [PORT_W-1:0] pick_port;
  logic [ ROB_W-1:0] pick_tag;
  logic              pick_after_write;
  logic              pick_beat;
  logic              pick_last;

  assign pick_port        = head_target[pick_index_q].port;
  assign pick_tag         = head_target[pick_index_q].tag;
  assign pick_after_write = head_target[pick_index_q].after_write;
  assign pick_beat        = cursor_beat[pick_index_q];
  assign pick_last        = cursor_last[pick_index_q];

  logic [NUM_MSHRS-1:0]              push_onehot;
  logic [NUM_MSHRS-1:0]              pop_onehot;
  logic [NUM_MSHRS-1:0]              step_onehot;
  logic [NUM_MSHRS-1:0][COUNT_W-1:0] count_kept;
  logic [NUM_MSHRS-1:0][COUNT_W-1:0] count_popped;

  assign push_onehot = push_valid ? (NUM_MSHRS'(1) << push_entry) : '0;

  // Each entry's own cursor decides its pop, which keeps the issue mux off
  // the count update. A direct step needs only the entry's own match bit,
  // and both next counts are formed before the pop is known.
  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_step
    assign step_onehot[entry] = (arrive_valid & direct_room & arrive_match[entry]) |
        (buffered_fire & pick_onehot_q[entry]);
    assign pop_onehot[entry] = step_onehot[entry] & cursor_last[entry];
    assign count_kept[entry] = count_q[entry] + COUNT_W'(push_onehot[entry]);
    assign count_popped[entry] = count_kept[entry] - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q   <= '0;
      count_q  <= '0;
      second_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        count_q[entry] <= pop_onehot[entry] ? count_popped[entry] : count_kept[entry];
        if (pop_onehot[entry]) begin
          head_q[entry]   <= head_q[entry] + 1'b1;
          second_q[entry] <= 1'b0;
        end else if (step_onehot[entry]) begin
          second_q[entry] <= 1'b1;
        end
      end
    end
  end

  // List storage
  // A push lands behind the current targets. A full list never takes a push,
  // so the slot written is never the one being sent. Each entry forms its own
  // tail slot, so only the one-hot push reaches the write enables late.
  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_list
    logic [SLOT_W-1:0] tail;

    assign tail = head_q[entry] + SLOT_W'(count_q[entry]);

    always_ff @(posedge clk) begin
      if (push_onehot[entry]) begin
        list_q[entry][tail] <= target_t'{
            port: push_port,
            tag: push_tag,
            beats: push_beats,
            after_write: push_after_write
        };
      end
    end
  end

  // Lock update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid_q <= '0;
      lock_entry_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (issue_port_hit[port]) begin
          lock_valid_q[port] <= ~issue_last;
          lock_entry_q[port] <= issue_entry;
        end
      end
    end
  end

  // ==========================================================================
  // Buffered read stage
  // ==========================================================================
  mnd_rdata_t               stage_beat_q;
  logic                     stage_after_write_q;
  logic       [INDEX_W-1:0] stage_entry_q;
  logic       [ DATA_W-1:0] stage_fill;
  logic       [ DATA_W-1:0] stage_written;
  logic       [ STRB_W-1:0] stage_enables;
  logic       [ DATA_W-1:0] stage_data;
  mnd_resp_e                stage_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= buffered_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (buffered_fire) begin
      stage_beat_q <= mnd_rdata_t'{
          port: pick_port,
          tag: pick_tag,
          beat: pick_beat,
          last: pick_last,
          resp: beat_resp[pick_index_q][pick_beat],
          data: '0
      };
      stage_after_write_q <= pick_after_write;
      stage_entry_q <= pick_index_q;
    end
  end

  assign stage_fill    = read_fill[stage_beat_q.beat*DATA_W+:DATA_W];
  assign stage_written = read_merge.data[stage_beat_q.beat*DATA_W+:DATA_W];
  assign stage_enables = read_merge.be[stage_beat_q.beat*STRB_W+:STRB_W];

  always_comb begin
    stage_data = stage_fill;
    if (stage_after_write_q) begin
      for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
        if (stage_enables[byte_index]) begin
          stage_data[byte_index*8+:8] = stage_written[byte_index*8+:8];
        end
      end
    end
  end

  // Buffer errors of the beat
  // Fill words wholly overwritten by merged bytes are not used. Merged words
  // count only for a target behind a write, and then the byte enable word too.
  logic [WORDS_PER_BEAT-1:0] fill_used;
  logic [WORDS_PER_BEAT-1:0] fill_single;
  logic [WORDS_PER_BEAT-1:0] fill_double;
  logic [WORDS_PER_BEAT-1:0] merge_single;
  logic [WORDS_PER_BEAT-1:0] merge_double;
  logic                      merge_corrected;
  logic                      merge_uncorrectable;

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_fill_used
    assign fill_used[word] = ~stage_after_write_q | ~&stage_enables[word*WORD_BYTES+:WORD_BYTES];
  end

  assign fill_single = read_fill_single[stage_beat_q.beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
  assign fill_double = read_fill_double[stage_beat_q.beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
  assign merge_single = read_merge_single[1+stage_beat_q.beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
  assign merge_double = read_merge_double[1+stage_beat_q.beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
  assign merge_corrected = stage_after_write_q & (read_merge_single[0] | (|merge_single));
  assign merge_uncorrectable = stage_after_write_q & (read_merge_double[0] | (|merge_double));

  assign check_valid = stage_valid_q;
  assign check_entry = stage_entry_q;
  assign check_corrected = stage_valid_q & (merge_corrected | (|(fill_single & fill_used)));
  assign check_uncorrectable = stage_valid_q & (merge_uncorrectable | (|(fill_double & fill_used)));
  assign check_dirty = merge_uncorrectable;
  assign check_row_corrected = stage_valid_q & merge_corrected;

  // An uncorrectable word answers SLVERR, unless memory already failed the
  // beat. A beat wholly written by bytes merged ahead of the target uses no
  // fill data, so a failed fill does not fail it.
  logic stage_covered;

  assign stage_covered = stage_after_write_q & (&stage_enables);
  assign stage_resp = (check_uncorrectable && !stage_beat_q.resp[1]) ? RESP_SLVERR :
      (stage_covered && !check_uncorrectable) ? RESP_OKAY : stage_beat_q.resp;

  // ==========================================================================
  // Output queue
  // ==========================================================================
  always_comb begin
    queue_push_beat = stage_beat_q;
    queue_push_beat.data = stage_data;
    queue_push_beat.resp = stage_resp;
    if (direct_fire) begin
      queue_push_beat = mnd_rdata_t'{
          port: head_target[arrive_entry].port,
          tag: head_target[arrive_entry].tag,
          beat: arrive_beat,
          last: cursor_last[arrive_entry],
          resp: arrive_resp,
          data: arrive_data
      };
    end
  end

  assign queue_push = direct_fire | stage_valid_q;

  // The room checks above use the count, so the flags stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  mnd_fifo #(
      .WIDTH($bits(mnd_rdata_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_ready),
      .push_data (queue_push_beat),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (out_beat),
      .count     (queue_count),
      .empty     (),
      .full      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
