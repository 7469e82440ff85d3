// ============================================================================
// mnd_chk_pa_stream.sv : stream table and prefetch queue rules
// ============================================================================

module mnd_chk_pa_stream
  import mnd_pkg::*;
#(
    parameter  int unsigned PORT_INDEX = 0,
    localparam int unsigned ENTRY_W    = $clog2(PF_ENTRIES)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 accept,
    input logic [NUM_PARTS-1:0] part_change,

    // Stream table
    input logic [ PF_ENTRIES-1:0] entry_valid,
    input logic [LINE_ADDR_W-1:0] entry_last [PF_ENTRIES],

    // Training request at the table compare
    input logic              cand_valid,
    input logic [PART_W-1:0] cand_part,

    // Queue slots, slot 0 offered to the router
    input logic [PF_QUEUE_DEPTH-1:0]              slot_valid,
    input logic [PF_QUEUE_DEPTH-1:0][ENTRY_W-1:0] slot_entry,
    input logic [PF_QUEUE_DEPTH-1:0][ PART_W-1:0] slot_part,
    input logic [PF_QUEUE_DEPTH-1:0]              slot_gen,
    input logic                                   push,
    input logic [  PF_QUEUE_DEPTH:0]              keep,

    // Router side
    input logic           pf_valid,
    input logic           pf_ready,
    input mnd_req_t       pf_req,
    input logic     [1:0] pf_gen_busy
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  localparam int unsigned MEMBER_W = $clog2(PF_ENTRIES_PER_PART);

  // ==========================================================================
  // Queue
  // ==========================================================================
  a_push_full :
  assert property (@(posedge clk) disable iff (reset) push |-> !slot_valid[PF_QUEUE_DEPTH-1])
  else $error("prefetch queued into a full queue");

  a_overflow :
  assert property (@(posedge clk) disable iff (reset) $countones(keep) <= PF_QUEUE_DEPTH)
  else $error("%0d prefetches kept in %0d slots", $countones($sampled(keep)), PF_QUEUE_DEPTH);

  a_slots_in_order :
  assert property (@(posedge clk) disable iff (reset) (slot_valid & (slot_valid + 1'b1)) == '0)
  else $error("queue slots %b leave a gap", $sampled(slot_valid));

  for (genvar s = 0; s < PF_QUEUE_DEPTH; s++) begin : g_slot
    a_owner :
    assert property (@(posedge clk) disable iff (reset) slot_valid[s] |->
                     slot_part[s] == slot_entry[s][ENTRY_W-1-:PART_W])
    else
      $error(
          "slot %0d stamped for partition %0d from stream entry %0d",
          s,
          $sampled(
              slot_part[s]
          ),
          $sampled(
              slot_entry[s]
          )
      );
  end

  // ==========================================================================
  // Prefetches to the router
  // ==========================================================================
  a_fixed_fields :
  assert property (@(posedge clk) disable iff (reset) pf_valid |->
                   !pf_req.write && pf_req.beats == '1 && !pf_req.first_beat && !pf_req.full &&
                   !pf_req.stash && pf_req.readers == '0 && pf_req.tag == '0 &&
                   pf_req.axi_id == '0 && pf_req.port == PORT_W'(PORT_INDEX))
  else $error("prefetch of line %h with wrong fixed fields", $sampled(pf_req.line));

  a_head_owner :
  assert property (@(posedge clk) disable iff (reset) pf_valid |->
                   pf_req.stamp.part == slot_entry[0][ENTRY_W-1-:PART_W])
  else
    $error(
        "prefetch of partition %0d from stream entry %0d",
        $sampled(
            pf_req.stamp.part
        ),
        $sampled(
            slot_entry[0]
        )
    );

  // A prefetch offered after a cycle with accept low was already waiting
  a_held_port :
  assert property (@(posedge clk) disable iff (reset) pf_valid && $past(
      !accept
  ) |-> $past(
      pf_valid && !pf_ready
  ))
  else $error("prefetch offered while the port is held");

  a_held_no_push :
  assert property (@(posedge clk) disable iff (reset) !accept |-> !push)
  else $error("prefetch issued while the port is held");

  a_held_clear :
  assert property (@(posedge clk) disable iff (reset) !accept |=> entry_valid == '0 &&
                   slot_valid[PF_QUEUE_DEPTH-1:1] == '0)
  else $error("stream table or queue not cleared while the port is held");

  // ==========================================================================
  // Generation flags
  // ==========================================================================
  for (genvar g = 0; g < 2; g++) begin : g_gen
    logic held;
    logic held_q;

    assign held = |(slot_valid & (slot_gen ~^{PF_QUEUE_DEPTH{1'(g)}}));

    always_ff @(posedge clk) begin
      held_q <= held;
    end

    a_gen_busy :
    assert property (@(posedge clk) disable iff (reset) pf_gen_busy[g] == held_q)
    else $error("pf_gen_busy[%0d] does not show the queue of the cycle before", g);
  end

  // ==========================================================================
  // Partition ownership
  // ==========================================================================
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    logic [PF_ENTRIES_PER_PART-1:0] part_valid;
    logic [PF_QUEUE_DEPTH-1:1] part_queued;

    assign part_valid = entry_valid[p*PF_ENTRIES_PER_PART+:PF_ENTRIES_PER_PART];

    for (genvar s = 1; s < PF_QUEUE_DEPTH; s++) begin : g_queued
      assign part_queued[s] = slot_valid[s] & (slot_part[s] == PART_W'(p));
    end

    a_change_clear :
    assert property (@(posedge clk) disable iff (reset) part_change[p] |=>
                     part_valid == '0 && part_queued == '0)
    else $error("partition %0d kept stream entries or prefetches at its settings change", p);
  end

  // An entry takes a new line only from a request of its own partition
  // The previous cycle's entry and request are kept in registers of the
  // checker, so both simulators compare the same sampled values.
  for (genvar e = 0; e < PF_ENTRIES; e++) begin : g_entry
    logic                   seen_valid_q;
    logic [LINE_ADDR_W-1:0] seen_last_q;
    logic                   owner_request_q;
    logic [     PART_W-1:0] request_part_q;

    always_ff @(posedge clk) begin
      seen_valid_q    <= entry_valid[e];
      seen_last_q     <= entry_last[e];
      owner_request_q <= cand_valid && cand_part == PART_W'(e >> MEMBER_W);
      request_part_q  <= cand_part;
    end

    a_trained_by_owner :
    assert property (@(posedge clk) disable iff (reset)
                     entry_valid[e] && (!seen_valid_q || entry_last[e] != seen_last_q) |-> owner_request_q)
    else $error("stream entry %0d trained by a request of partition %0d", e, request_part_q);
  end

  // ==========================================================================
  // Stamp window
  // ==========================================================================
  // The pushed prefetch lands behind the slots kept in its cycle, so its
  // partition is read there one cycle later. The checker keeps its own
  // window of the last PF_WINDOW stamps.
  localparam int unsigned RANK_W = $clog2(PF_QUEUE_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(PF_WINDOW + 1);

  logic                 push_q;
  logic [   RANK_W-1:0] push_rank_q;
  logic [PF_WINDOW-1:0] seen_valid;
  logic [   PART_W-1:0] seen_part   [PF_WINDOW];
  logic [   PART_W-1:0] stamp_part;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push;
    end
    push_rank_q <= RANK_W'($countones(keep[PF_QUEUE_DEPTH-1:0]));
  end

  assign stamp_part = slot_part[push_rank_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid <= '0;
    end else begin
      seen_valid <= {seen_valid[PF_WINDOW-2:0], push_q};
    end
    seen_part[0] <= stamp_part;
    for (int i = 1; i < PF_WINDOW; i++) begin
      seen_part[i] <= seen_part[i-1];
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_window
    logic [COUNT_W-1:0] count;

    // Stamps of the partition in the PF_WINDOW cycles up to this one
    always_comb begin
      count = COUNT_W'(push_q && stamp_part == PART_W'(p));
      for (int i = 0; i < PF_WINDOW - 1; i++) begin
        count += COUNT_W'(seen_valid[i] && seen_part[i] == PART_W'(p));
      end
    end

    a_window_limit :
    assert property (@(posedge clk) disable iff (reset) count <= COUNT_W'(PF_WINDOW_LIMIT))
    else
      $error("partition %0d stamped %0d prefetches in %0d cycles", p, $sampled(count), PF_WINDOW);
  end

  // ==========================================================================
  // No line issued twice
  // ==========================================================================
  // Within one life of an entry its pointer never moves back, so the lines
  // that leave for it run strictly one way. A change of the last line is
  // taken as the same life only when the entry must have matched it: a
  // step of one or two, or a line at or behind one it has already sent.
  // Anything else starts a new life, and prefetches still queued from the
  // old life are marked and left out.
  logic [    PF_ENTRIES-1:0] life_end;
  logic [    PF_ENTRIES-1:0] sent_valid_q;
  logic [    PF_ENTRIES-1:0] sent_dir_q;
  logic [    PF_ENTRIES-1:0] sent_up_q;
  logic [   LINE_ADDR_W-1:0] sent_line_q   [PF_ENTRIES];
  logic [   LINE_ADDR_W-1:0] last_q        [PF_ENTRIES];
  logic [    PF_ENTRIES-1:0] valid_q;
  logic [PF_QUEUE_DEPTH-1:0] slot_old;
  logic [PF_QUEUE_DEPTH-1:0] slot_old_q;
  logic [PF_QUEUE_DEPTH-1:0] slot_old_next;

  for (genvar e = 0; e < PF_ENTRIES; e++) begin : g_life
    logic [LINE_ADDR_W-1:0] step;
    logic [LINE_ADDR_W-1:0] reach;
    logic                   kept;
    logic                   leave;
    logic [LINE_ADDR_W-1:0] line;
    logic                   beyond;

    // Distance of the new last line and of the furthest sent line
    assign step = sent_up_q[e] ? entry_last[e] - last_q[e] : last_q[e] - entry_last[e];
    assign reach = sent_up_q[e] ? sent_line_q[e] - last_q[e] : last_q[e] - sent_line_q[e];
    assign kept  = sent_dir_q[e] && step != '0 &&
        (step <= LINE_ADDR_W'(2) || (reach < (LINE_ADDR_W'(1) << PAGE_LINES_W) && step <= reach));

    assign life_end[e] = valid_q[e] != entry_valid[e] ||
        (entry_valid[e] && last_q[e] != entry_last[e] && !kept);

    assign line = pf_req.line;
    assign leave = pf_valid && pf_ready && slot_entry[0] == ENTRY_W'(e) && !slot_old[0];
    assign beyond = sent_up_q[e] ? line > sent_line_q[e] : line < sent_line_q[e];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[e]      <= 1'b0;
        sent_valid_q[e] <= 1'b0;
        sent_dir_q[e]   <= 1'b0;
      end else begin
        valid_q[e] <= entry_valid[e];
        if (life_end[e]) begin
          sent_valid_q[e] <= 1'b0;
          sent_dir_q[e]   <= 1'b0;
        end else if (leave) begin
          sent_valid_q[e] <= 1'b1;
          sent_dir_q[e]   <= sent_dir_q[e] | sent_valid_q[e];
        end
      end
    end

    always_ff @(posedge clk) begin
      last_q[e] <= entry_last[e];
      if (leave && !life_end[e]) begin
        sent_line_q[e] <= line;
        if (!sent_dir_q[e]) begin
          sent_up_q[e] <= line > sent_line_q[e];
        end
      end
    end

    a_no_repeat :
    assert property (@(posedge clk) disable iff (reset) leave && !life_end[e] && sent_valid_q[e] |->
                     line != sent_line_q[e] && (!sent_dir_q[e] || beyond))
    else
      $error(
          "stream entry %0d sent line %h again or behind line %h",
          e,
          $sampled(
              line
          ),
          $sampled(
              sent_line_q[e]
          )
      );
  end

  // Marks of queued prefetches move with the slots
  always_comb begin
    int unsigned rank;
    for (int s = 0; s < PF_QUEUE_DEPTH; s++) begin
      slot_old[s] = slot_old_q[s] | life_end[slot_entry[s]];
    end
    slot_old_next = '0;
    rank = 0;
    for (int s = 0; s < PF_QUEUE_DEPTH; s++) begin
      if (keep[s]) begin
        slot_old_next[rank] = slot_old[s];
        rank++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_old_q <= '0;
    end else begin
      slot_old_q <= slot_old_next;
    end
  end

endmodule
