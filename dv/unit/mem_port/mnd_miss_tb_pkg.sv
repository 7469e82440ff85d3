// ============================================================================
// mnd_miss_tb_pkg.sv : memory image and checks for miss-path testbenches
// ============================================================================

package mnd_miss_tb_pkg;
  import mnd_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BE_W-1:0] line_be_t;

  // ==========================================================================
  // Error accounting
  // ==========================================================================
  int unsigned errors = 0;

  function automatic void check_fail(string text);
    errors++;
    if (errors <= 30) begin
      $error("%s", text);
    end
  endfunction

  // ==========================================================================
  // Memory image shared by every memory model
  // ==========================================================================
  // Lines nobody has written hold a value computed from the address.
  line_data_t dram_image[line_t];

  function automatic line_data_t initial_line(line_t line);
    line_data_t data;
    logic [63:0] mix;
    for (int word = 0; word < LINE_BYTES / 8; word++) begin
      mix = 64'(line) * 64'h9E37_79B9_7F4A_7C15 + 64'(word + 1) * 64'hC2B2_AE3D_27D4_EB4F;
      mix = mix ^ (mix >> 31);
      mix = mix * 64'h94D0_49BB_1331_11EB;
      data[word*64+:64] = mix ^ (mix >> 29);
    end
    return data;
  endfunction

  function automatic line_data_t dram_read(line_t line);
    if (dram_image.exists(line)) begin
      return dram_image[line];
    end
    return initial_line(line);
  endfunction

  function automatic void dram_write(line_t line, line_data_t data, line_be_t be);
    line_data_t value;
    value = dram_read(line);
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (be[byte_index]) begin
        value[byte_index*8+:8] = data[byte_index*8+:8];
      end
    end
    dram_image[line] = value;
  endfunction

  function automatic line_data_t merge_line(line_data_t base, line_data_t data, line_be_t be);
    line_data_t value;
    value = base;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (be[byte_index]) begin
        value[byte_index*8+:8] = data[byte_index*8+:8];
      end
    end
    return value;
  endfunction

  // ==========================================================================
  // Lines that the memory models refuse
  // ==========================================================================
  // A read of such a line returns SLVERR on both beats, and a write to it
  // returns SLVERR in B although the data still lands. Each test sets the
  // flags it needs, while nothing is in flight.
  bit read_errors_on = 1'b0;
  bit write_errors_on = 1'b0;

  function automatic bit read_error_line(line_t line);
    return read_errors_on && (line[11:8] == 4'hA);
  endfunction

  function automatic bit write_error_line(line_t line);
    return write_errors_on && (line[11:8] == 4'h5);
  endfunction

  // ==========================================================================
  // Reads held back by the memory models
  // ==========================================================================
  // A read of a listed line sends no more beats than its count until the
  // count is raised or the line is deleted. Beats of other reads pass it.
  int unsigned read_beat_limit[line_t];

endpackage
