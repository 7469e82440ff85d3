// ============================================================================
// mnd_ram_1rw.sv : single-port RAM, flops or tiled macros
// ============================================================================

module mnd_ram_1rw #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Macro catalogue
  // ==========================================================================
  // Single-port ASAP7 macros, with area in 0.001 um2 from their Liberty:
  //   kind  macro              area
  //   0     fakeram7_2048x39   3353857
  //   1     fakeram7_256x256   2751883
  //   2     fakeram7_64x256    1517411
  //   3     fakeram7_128x64     343985
  //   4     fakeram7_256x32     343985
  //   5     fakeram7_256x34     365484
  //   6     fakeram7_64x21       56435
  //   7     fakeram7_64x25       67185
  //   8     fakeram7_64x28       75247
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_KINDS = 9;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0:       return 2048;
      1:       return 256;
      2:       return 64;
      3:       return 128;
      4:       return 256;
      5:       return 256;
      6:       return 64;
      7:       return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0:       return 39;
      1:       return 256;
      2:       return 256;
      3:       return 64;
      4:       return 32;
      5:       return 34;
      6:       return 21;
      7:       return 25;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0:       return 3353857;
      1:       return 2751883;
      2:       return 1517411;
      3:       return 343985;
      4:       return 343985;
      5:       return 365484;
      6:       return 56435;
      7:       return 67185;
      default: return 75247;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  function automatic int unsigned tile_area(int unsigned kind);
    return tile_count(kind) * macro_area(kind);
  endfunction

  // Dense: the tiles use at least half of their bits
  function automatic bit dense(int unsigned kind);
    return 2 * DEPTH * WIDTH >= tile_count(kind) * macro_depth(kind) * macro_width(kind);
  endfunction

  // Dense kinds first, then fewest tiles, then least area
  function automatic bit better(int unsigned kind, int unsigned best);
    if (dense(kind) != dense(best)) return dense(kind);
    if (dense(kind) && tile_count(kind) != tile_count(best)) begin
      return tile_count(kind) < tile_count(best);
    end
    return tile_area(kind) < tile_area(best);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (better(kind, best)) best = kind;
    end
    return best;
  endfunction

  // ==========================================================================
  // Flop array
  // ==========================================================================
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory_q[addr] <= wdata;
        end else begin
          rdata <= memory_q[addr];
        end
      end
    end

  end else begin : g_macro

    // ========================================================================
    // Macro tiling
    // ========================================================================
    localparam int unsigned KIND = best_kind();
    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [   PADDED_W-1:0] padded_wdata;
    // Pad columns above WIDTH are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PADDED_W-1:0] row_rdata    [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign padded_wdata = PADDED_W'(wdata);

    // Address split
    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row       = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row       = '0;
    end

    // Row decode
    logic [ROWS-1:0] row_select;

    for (genvar r = 0; r < ROWS; r++) begin : g_decode
      assign row_select[r] = (row == ROW_W'(r));
    end

    // Output row select
    // The one-hot select moves only on a read, so rdata holds across idle and
    // write cycles as long as each macro holds its own read port. It is left
    // unreset because read data is undefined until the first read.
    logic [ROWS-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row_select;
      end
    end

    always_comb begin
      rdata = '0;
      for (int r = 0; r < ROWS; r++) begin
        rdata = rdata | ({WIDTH{read_row_q[r]}} & row_rdata[r][WIDTH-1:0]);
      end
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = en & row_select[r];

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        case (KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

  end

endmodule
