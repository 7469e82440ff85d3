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

    assign held = |(slot_valid & (slot_gen ~^{PF_QUEUE_DEPTH{1'(g)}}));

    a_gen_busy :
    assert property (@(posedge clk) disable iff (reset) pf_gen_busy[g] == $past(held))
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
  for (genvar e = 0; e < PF_ENTRIES; e++) begin : g_entry
    logic [LINE_ADDR_W-1:0] last;

    assign last = entry_last[e];

    a_trained_by_owner :
    assert property (@(posedge clk) disable iff (reset) entry_valid[e] && (!$past(
        entry_valid[e]
    ) || last != $past(
        last
    )) |-> $past(
        cand_valid && cand_part == PART_W'(e >> MEMBER_W)
    ))
    else $error("stream entry %0d trained by a request of partition %0d", e, $past(cand_part));
  end

endmodule
