// ============================================================================
// mnd_pa_step.sv : next transfer offset inside a line
// ============================================================================

module mnd_pa_step
  import mnd_pkg::*;
(
    input  logic       [LINE_OFFSET_W-1:0] offset,
    input  logic       [       SIZE_W-1:0] size,
    input  mnd_burst_e                     mode,
    input  logic       [LINE_OFFSET_W-1:0] wrap_mask,
    output logic       [LINE_OFFSET_W-1:0] next_offset
);

  logic [LINE_OFFSET_W-1:0] size_bytes;
  logic [LINE_OFFSET_W-1:0] aligned;
  logic [LINE_OFFSET_W-1:0] sum;

  // Size is already limited to the bus width, so it fits the offset
  assign size_bytes = LINE_OFFSET_W'(1) << size;
  assign aligned    = offset & ~(size_bytes - 1'b1);
  assign sum        = aligned + size_bytes;

  always_comb begin
    case (mode)
      BURST_FIXED: next_offset = offset;
      BURST_WRAP:  next_offset = (offset & ~wrap_mask) | (sum & wrap_mask);
      default:     next_offset = sum;
    endcase
  end

endmodule
