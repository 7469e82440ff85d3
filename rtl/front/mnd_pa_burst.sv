// ============================================================================
// mnd_pa_burst.sv : line segment of an AXI burst
// ============================================================================

module mnd_pa_burst
  import mnd_pkg::*;
(
    input  logic       [       ADDR_W-1:0] addr,
    input  logic       [          LEN_W:0] remaining,
    input  logic       [       SIZE_W-1:0] size,
    input  logic       [      BURST_W-1:0] burst,
    input  logic       [        LEN_W-1:0] len,
    output logic       [  LINE_ADDR_W-1:0] line,
    output logic       [        BEATS-1:0] beats,
    output logic       [          LEN_W:0] count,
    output logic                           last,
    output logic       [       ADDR_W-1:0] next_addr,
    output logic       [          LEN_W:0] next_remaining,
    output mnd_burst_e                     step_mode,
    output logic       [       SIZE_W-1:0] step_size,
    output logic       [LINE_OFFSET_W-1:0] wrap_mask
);

  // ==========================================================================
  // Transfer size
  // ==========================================================================
  // A size wider than the data bus is illegal; it is clamped so that the
  // offsets below stay inside one line.
  localparam int unsigned SPAN_W = LINE_OFFSET_W + 1;
  localparam int unsigned WRAP_W = LINE_OFFSET_W + 3;
  localparam logic [SIZE_W-1:0] MAX_SIZE = SIZE_W'($clog2(STRB_W));
  localparam logic [SPAN_W-1:0] LINE_SPAN = SPAN_W'(LINE_BYTES);

  logic [       SIZE_W-1:0] eff_size;
  logic [       SPAN_W-1:0] size_bytes;
  logic [LINE_OFFSET_W-1:0] offset;
  logic [LINE_OFFSET_W-1:0] aligned;

  assign eff_size   = (size > MAX_SIZE) ? MAX_SIZE : size;
  assign size_bytes = SPAN_W'(1) << eff_size;
  assign offset     = addr[LINE_OFFSET_W-1:0];
  assign aligned    = offset & ~LINE_OFFSET_W'(size_bytes - 1'b1);

  // ==========================================================================
  // Wrap container
  // ==========================================================================
  logic [2:0] len_log2;
  logic [3:0] wrap_log2;
  logic       is_wrap;
  logic       wrap_in_line;
  logic       one_segment;

  always_comb begin
    if (len[3]) begin
      len_log2 = 3'd4;
    end else if (len[2]) begin
      len_log2 = 3'd3;
    end else if (len[1]) begin
      len_log2 = 3'd2;
    end else begin
      len_log2 = 3'd1;
    end
  end

  assign wrap_log2    = 4'(eff_size) + 4'(len_log2);
  assign is_wrap      = (burst == BURST_WRAP);
  assign wrap_in_line = is_wrap && (wrap_log2 <= 4'(LINE_OFFSET_W));
  assign one_segment  = (burst == BURST_FIXED) || wrap_in_line;

  // ==========================================================================
  // Transfers in this line
  // ==========================================================================
  logic [SPAN_W-1:0] in_line;
  logic [LEN_W:0] line_count;
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] end_offset;

  assign in_line    = (LINE_SPAN - SPAN_W'(aligned)) >> eff_size;
  assign line_count = ((LEN_W + 1)'(in_line) < remaining) ? (LEN_W + 1)'(in_line) : remaining;
  assign count      = one_segment ? remaining : line_count;
  assign last       = (count == remaining);
  assign span       = SPAN_W'(line_count) << eff_size;
  assign end_offset = SPAN_W'(aligned) + span - 1'b1;

  always_comb begin
    if (burst == BURST_FIXED) begin
      beats = offset[LINE_OFFSET_W-1] ? 2'b10 : 2'b01;
    end else if (wrap_in_line) begin
      if (wrap_log2 == 4'(LINE_OFFSET_W)) begin
        beats = 2'b11;
      end else begin
        beats = offset[LINE_OFFSET_W-1] ? 2'b10 : 2'b01;
      end
    end else begin
      beats = {end_offset[LINE_OFFSET_W-1], ~aligned[LINE_OFFSET_W-1]};
    end
  end

  // ==========================================================================
  // Next segment
  // ==========================================================================
  // Wrap containers larger than a line are line aligned, so the next segment
  // starts on a line boundary inside the container.
  logic [LINE_ADDR_W-1:0] line_next;
  logic [     ADDR_W-1:0] incr_next;
  logic [     WRAP_W-1:0] container_mask;

  assign line           = addr[ADDR_W-1:LINE_OFFSET_W];
  assign line_next      = line + 1'b1;
  assign incr_next      = {line_next, {LINE_OFFSET_W{1'b0}}};
  assign container_mask = WRAP_W'((WRAP_W + 1)'(1) << wrap_log2) - 1'b1;

  always_comb begin
    if (is_wrap) begin
      next_addr = {
        addr[ADDR_W-1:WRAP_W],
        (addr[WRAP_W-1:0] & ~container_mask) | (incr_next[WRAP_W-1:0] & container_mask)
      };
    end else begin
      next_addr = incr_next;
    end
  end

  // Only a segment that is not the last leaves a remainder, and its count is
  // the whole line, so the remainder skips the compare with the length.
  assign next_remaining = remaining - (LEN_W + 1)'(in_line);

  // ==========================================================================
  // Per-transfer step inside the line
  // ==========================================================================
  always_comb begin
    if (burst == BURST_FIXED) begin
      step_mode = BURST_FIXED;
    end else if (wrap_in_line) begin
      step_mode = BURST_WRAP;
    end else begin
      step_mode = BURST_INCR;
    end
  end

  assign step_size = eff_size;
  assign wrap_mask = container_mask[LINE_OFFSET_W-1:0];

  // Wrap lengths are 2, 4, 8 or 16 transfers
  logic unused;
  assign unused = ^{len[LEN_W-1:4], len[0]};

endmodule
