// ============================================================================
// mnd_mem_if.sv : line-level memory channels between slice and memory port
// ============================================================================

interface mnd_mem_if;
  import mnd_pkg::*;

  // Read address
  logic               ar_valid;
  logic               ar_ready;
  mnd_mem_ar_t        ar;
  logic [SLICE_W-1:0] ar_slice;

  // Read data
  logic               r_valid;
  logic               r_ready;
  mnd_mem_r_t         r;
  logic [SLICE_W-1:0] r_slice;

  // Write address and line data
  logic               aw_valid;
  logic               aw_ready;
  mnd_mem_aw_t        aw;
  logic [SLICE_W-1:0] aw_slice;

  // Write response
  logic               b_valid;
  logic               b_ready;
  mnd_mem_b_t         b;
  logic [SLICE_W-1:0] b_slice;

  modport master(
      output ar_valid, output ar, output ar_slice, input ar_ready,
      input r_valid, input r, input r_slice, output r_ready,
      output aw_valid, output aw, output aw_slice, input aw_ready,
      input b_valid, input b, input b_slice, output b_ready
  );
  modport slave(
      input ar_valid, input ar, input ar_slice, output ar_ready,
      output r_valid, output r, output r_slice, input r_ready,
      input aw_valid, input aw, input aw_slice, output aw_ready,
      output b_valid, output b, output b_slice, input b_ready
  );
  modport mon(
      input ar_valid, input ar, input ar_slice, input ar_ready,
      input r_valid, input r, input r_slice, input r_ready,
      input aw_valid, input aw, input aw_slice, input aw_ready,
      input b_valid, input b, input b_slice, input b_ready
  );
endinterface
