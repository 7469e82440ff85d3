// ============================================================================
// mnd_inject_pkg.sv : registry of RAM macro models for error injection
// ============================================================================

package mnd_inject_pkg;

  localparam int unsigned MACRO_MAX_W = 512;
  localparam int unsigned RAM_MAX_W = 1024;

  typedef logic [MACRO_MAX_W-1:0] macro_row_t;
  typedef logic [RAM_MAX_W-1:0] ram_row_t;

  // ==========================================================================
  // One macro tile, created by the tap bound into its model
  // ==========================================================================

  virtual class mnd_macro_handle;
    string       path;
    string       ram;
    int unsigned row_tile;
    int unsigned column_tile;
    int unsigned depth;
    int unsigned width;

    pure virtual function void flip(int unsigned row, macro_row_t mask);
    pure virtual function macro_row_t peek(int unsigned row);
  endclass

`ifdef VERILATOR
  // A hierarchical call from a class into a bound instance is not linked in
  // the Verilator build, so there the handles call the tap's exported
  // function through DPI in the tap's scope (mnd_inject_dpi.c, built for it
  // only)
  localparam int TAP_1RW = 0;
  localparam int TAP_1R1W = 1;

  import "DPI-C" context function int mnd_inject_access(
    input string scope,
    input int kind,
    input int unsigned row,
    input macro_row_t mask,
    input int peek,
    output macro_row_t value
  );

  class mnd_dpi_handle extends mnd_macro_handle;
    string scope;
    int    kind;

    function new(string tap_scope, int tap_kind);
      scope = tap_scope;
      kind  = tap_kind;
    endfunction

    function void flip(int unsigned row, macro_row_t mask);
      macro_row_t unused;
      if (mnd_inject_access(scope, kind, row, mask, 0, unused) == 0) begin
        $error("injection: no tap scope %s", scope);
      end
    endfunction

    function macro_row_t peek(int unsigned row);
      macro_row_t value;
      if (mnd_inject_access(scope, kind, row, '0, 1, value) == 0) begin
        $error("injection: no tap scope %s", scope);
        return 'x;
      end
      return value;
    endfunction
  endclass
`endif

  // ==========================================================================
  // Registry
  // ==========================================================================

  // Tiles by the path of the RAM wrapper they belong to. A wrapper tiles its
  // rows over g_row[] and its bits over g_column[], lowest first.
  mnd_macro_handle tiles[string][$];

  function automatic int find_text(string text, string pattern);
    for (int i = 0; i + pattern.len() <= text.len(); i++) begin
      if (text.substr(i, i + pattern.len() - 1) == pattern) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned index_after(string text, string pattern);
    int start = find_text(text, pattern);
    int unsigned value = 0;
    if (start < 0) return 0;
    for (int i = start + pattern.len(); i < text.len() && text[i] inside {["0" : "9"]}; i++) begin
      value = value * 10 + int'(text[i] - "0");
    end
    return value;
  endfunction

  function automatic void register(mnd_macro_handle handle);
    int split = find_text(handle.path, ".g_macro.");
    if (split < 0) begin
      handle.ram         = handle.path;
      handle.row_tile    = 0;
      handle.column_tile = 0;
    end else begin
      handle.ram         = handle.path.substr(0, split - 1);
      handle.row_tile    = index_after(handle.path, ".g_row[");
      handle.column_tile = index_after(handle.path, ".g_column[");
    end
    tiles[handle.ram].push_back(handle);
  endfunction

  function automatic bit ram_exists(string ram);
    return tiles.exists(ram);
  endfunction

  // Rows of the RAM, from its tiles
  function automatic int unsigned ram_depth(string ram);
    mnd_macro_handle ram_tiles[$];
    int unsigned depth = 0;
    if (!tiles.exists(ram)) return 0;
    ram_tiles = tiles[ram];
    foreach (ram_tiles[i]) begin
      if ((ram_tiles[i].row_tile + 1) * ram_tiles[i].depth > depth) begin
        depth = (ram_tiles[i].row_tile + 1) * ram_tiles[i].depth;
      end
    end
    return depth;
  endfunction

  // ==========================================================================
  // Logical rows
  // ==========================================================================

  // Flip the set bits of mask in one logical row; returns the number of
  // tiles touched, zero when the RAM or row does not exist
  function automatic int ram_flip(string ram, int unsigned row, ram_row_t mask);
    mnd_macro_handle ram_tiles[$];
    int touched = 0;
    if (!tiles.exists(ram)) return 0;
    ram_tiles = tiles[ram];
    foreach (ram_tiles[i]) begin
      mnd_macro_handle tile = ram_tiles[i];
      if (row / tile.depth == tile.row_tile) begin
        ram_row_t part = mask >> (tile.column_tile * tile.width);
        tile.flip(row % tile.depth, macro_row_t'(part));
        touched++;
      end
    end
    return touched;
  endfunction

  function automatic ram_row_t ram_peek(string ram, int unsigned row);
    mnd_macro_handle ram_tiles[$];
    ram_row_t value = '0;
    if (!tiles.exists(ram)) return 'x;
    ram_tiles = tiles[ram];
    foreach (ram_tiles[i]) begin
      mnd_macro_handle tile = ram_tiles[i];
      if (row / tile.depth == tile.row_tile) begin
        ram_row_t part = ram_row_t'(tile.peek(row % tile.depth));
        ram_row_t keep = (ram_row_t'(1) << tile.width) - 1;
        value |= (part & keep) << (tile.column_tile * tile.width);
      end
    end
    return value;
  endfunction

  function automatic void list(string prefix = "");
    string ram;
    if (tiles.first(ram)) begin
      do begin
        if (prefix == "" || find_text(ram, prefix) == 0) begin
          $display("ram %s: %0d tiles of %0dx%0d", ram, tiles[ram].size(), tiles[ram][0].depth,
                   tiles[ram][0].width);
        end
      end while (tiles.next(ram));
    end
  endfunction

endpackage
