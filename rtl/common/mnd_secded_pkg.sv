// ============================================================================
// mnd_secded_pkg.sv : extended Hamming code geometry
// ============================================================================

package mnd_secded_pkg;

  // ==========================================================================
  // Code size
  // ==========================================================================
  // Hamming bits r: the smallest r with 2**r >= data + r + 1.
  function automatic int unsigned hamming_width(int unsigned data_width);
    int unsigned width;
    width = 1;
    for (int unsigned step = 0; step < 31; step++) begin
      if ((32'd1 << width) < data_width + width + 1) begin
        width = width + 1;
      end
    end
    return width;
  endfunction

  // Hamming bits plus the overall parity bit
  function automatic int unsigned check_width(int unsigned data_width);
    return hamming_width(data_width) + 1;
  endfunction

  // ==========================================================================
  // Bit placement
  // ==========================================================================
  // Codeword positions count from 1. Hamming bit c sits at position 2**c and
  // data bits fill the remaining positions in order.
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned power = 0; power < 31; power++) begin
      if ((32'd1 << power) <= position) begin
        position = position + 1;
      end
    end
    return position;
  endfunction

  // Last codeword position in use, excluding the overall parity bit
  function automatic int unsigned last_position(int unsigned data_width);
    return data_width + hamming_width(data_width);
  endfunction

endpackage
