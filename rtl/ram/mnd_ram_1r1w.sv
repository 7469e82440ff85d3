// ============================================================================
// mnd_ram_1r1w.sv : one-read one-write RAM, flops or tiled macros
// ============================================================================

module mnd_ram_1r1w #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // ==========================================================================
  // Macro catalogue
  // ==========================================================================
  // Two-port ASAP7 register-file macros, with area in 0.001 um2 from their
  // Liberty:
  //   kind  macro                area
  //   0     fakeregfile_128x64   275188
  //   1     fakeregfile_64x64    229324
  //   2     fakeregfile_32x46     82413
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_KINDS = 3;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0:       return 275188;
      1:       return 229324;
      default: return 82413;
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
  // A read and a write of one address in the same cycle return the old data.
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wen) begin
        memory_q[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        rdata <= memory_q[raddr];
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

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [      ROW_W-1:0] read_row;
    logic [      ROW_W-1:0] write_row;
    logic [   PADDED_W-1:0] padded_wdata;
    // Pad columns above WIDTH are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PADDED_W-1:0] row_rdata    [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign padded_wdata = PADDED_W'(wdata);

    // Address split
    if (ROWS > 1) begin : g_rows
      assign tile_raddr = raddr[TILE_ADDR_W-1:0];
      assign tile_waddr = waddr[TILE_ADDR_W-1:0];
      assign read_row   = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row  = waddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_raddr = TILE_ADDR_W'(raddr);
      assign tile_waddr = TILE_ADDR_W'(waddr);
      assign read_row   = '0;
      assign write_row  = '0;
    end

    // Row decode
    logic [ROWS-1:0] read_select;
    logic [ROWS-1:0] write_select;

    for (genvar r = 0; r < ROWS; r++) begin : g_decode
      assign read_select[r]  = (read_row == ROW_W'(r));
      assign write_select[r] = (write_row == ROW_W'(r));
    end

    // Output row select
    // The one-hot select moves only on a read, so rdata holds until the next
    // read as long as each macro holds its own read port. It is left unreset
    // because read data is undefined until the first read.
    logic [ROWS-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (ren) begin
        read_row_q <= read_select;
      end
    end

    always_comb begin
      rdata = '0;
      for (int r = 0; r < ROWS; r++) begin
        rdata = rdata | ({WIDTH{read_row_q[r]}} & row_rdata[r][WIDTH-1:0]);
      end
    end

    // Tiles
    // The wrapper has no write mask, so every macro mask bit is tied high.
    // Each row of macros takes its own copy of the addresses, because one net
    // to the address pins of every macro is too slow for a late read address.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic                   row_read;
      logic                   row_write;
      (* dont_touch *)
      logic [TILE_ADDR_W-1:0] row_raddr;
      (* dont_touch *)
      logic [TILE_ADDR_W-1:0] row_waddr;

      assign row_read  = ren & read_select[r];
      assign row_write = wen & write_select[r];
      assign row_raddr = tile_raddr;
      assign row_waddr = tile_waddr;

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read),
                .raddr_in (row_raddr),
                .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (row_waddr),
                .wdata_in (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read),
                .raddr_in (row_raddr),
                .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (row_waddr),
                .wdata_in (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1)
            );
          end
          2: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_read),
                .raddr_in (row_raddr),
                .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (row_waddr),
                .wdata_in (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

  end

endmodule
