// ============================================================================
// mnd_pkg.sv : shared parameters, types and structures
// ============================================================================

package mnd_pkg;

  // ==========================================================================
  // Fixed geometry
  // ==========================================================================

  localparam int unsigned ADDR_W        = 40;
  localparam int unsigned DATA_W        = 256;
  localparam int unsigned STRB_W        = DATA_W / 8;
  localparam int unsigned LINE_BYTES    = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned BEATS         = 2;
  localparam int unsigned BEAT_W        = 1;
  localparam int unsigned LINE_W        = LINE_BYTES * 8;
  localparam int unsigned LINE_BE_W     = LINE_BYTES;
  localparam int unsigned LINE_ADDR_W   = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned WORD_W        = 64;
  localparam int unsigned WORDS_PER_BEAT = DATA_W / WORD_W;
  localparam int unsigned ECC_WORD_W    = 72;
  localparam int unsigned BANK_ROW_W    = WORDS_PER_BEAT * ECC_WORD_W;
  localparam int unsigned LINE_WORDS    = BEATS * WORDS_PER_BEAT;
  // Words of a line with its byte enables (mnd_wdata_t)
  localparam int unsigned WDATA_WORDS   = LINE_WORDS + LINE_BE_W / WORD_W;

  localparam int unsigned NUM_PARTS     = 8;
  localparam int unsigned PART_W        = 3;
  localparam int unsigned NUM_REGIONS   = 16;
  localparam int unsigned REGION_W      = 4;
  localparam int unsigned NUM_CLASSES   = 3;
  localparam int unsigned CLASS_W       = 2;

  // Upper bounds of the build parameters; struct fields are sized by these
  localparam int unsigned MAX_PORTS     = 4;
  localparam int unsigned PORT_W        = 2;
  localparam int unsigned MAX_SLICES    = 8;
  localparam int unsigned SLICE_W       = 3;
  localparam int unsigned MAX_MEM_PORTS = 4;
  localparam int unsigned MEM_PORT_W    = 2;
  localparam int unsigned MAX_WAYS      = 16;
  localparam int unsigned WAY_W         = 4;
  localparam int unsigned MAX_SETS      = 512;
  localparam int unsigned SET_W         = 9;
  localparam int unsigned MIN_SETS      = 2;
  localparam int unsigned MAX_MSHRS     = 32;
  localparam int unsigned MSHR_W        = 5;
  localparam int unsigned MAX_WSLOTS    = 64;
  localparam int unsigned WSLOT_W       = 6;

  // Full-size defaults
  localparam int unsigned DEF_PORTS     = 4;
  localparam int unsigned DEF_SLICES    = 8;
  localparam int unsigned DEF_MEM_PORTS = 4;
  localparam int unsigned DEF_SETS      = 512;
  localparam int unsigned DEF_WAYS      = 16;
  localparam int unsigned DEF_MSHRS     = 32;
  localparam int unsigned DEF_WSLOTS    = 64;

  // Port adapter limits
  localparam int unsigned ROB_LINES     = 64;
  localparam int unsigned ROB_W         = 6;
  localparam int unsigned RD_TXNS       = 64;
  localparam int unsigned WR_TXNS       = 32;
  localparam int unsigned WR_TXN_W      = 5;
  localparam int unsigned QOS_W         = 4;
  localparam int unsigned PART_ID_W     = 3;
  localparam int unsigned QOS_MAP_ENTRIES = 1 << (PART_ID_W + QOS_W);

  // Slice input queues, one per latency class; the router holds one credit per entry
  localparam int unsigned SLICE_QUEUE_DEPTH = 4;
  localparam int unsigned CREDIT_W          = 3;

  // AXI4 widths
  localparam int unsigned S_ID_W        = 8;
  localparam int unsigned MEM_ID_W      = WSLOT_W;
  localparam int unsigned M_ID_W        = SLICE_W + MEM_ID_W;
  localparam int unsigned USER_W        = 6;
  localparam int unsigned LEN_W         = 8;
  localparam int unsigned SIZE_W        = 3;
  localparam int unsigned BURST_W       = 2;

  // APB4
  localparam int unsigned APB_ADDR_W    = 16;
  localparam int unsigned APB_DATA_W    = 32;

  // Replacement and protection
  localparam int unsigned RRPV_W        = 2;
  localparam int unsigned READERS_W     = 2;
  localparam int unsigned AGE_W         = 4;
  localparam int unsigned PROT_CAP_W    = 4;
  localparam int unsigned MAX_PROT_CAP  = 8;
  localparam int unsigned EPOCH_W       = 16;
  localparam int unsigned MERGE_COUNT_W = 3;

  // Tag entry: tag is sized for the layout build's 64 sets. Unit tests with
  // fewer sets keep their addresses below 2^(34 + log2(sets)) so that tags
  // do not alias.
  localparam int unsigned TAG_W         = LINE_ADDR_W - 6;
  localparam int unsigned TAG_DATA_W    = TAG_W + PART_W + 2;
  localparam int unsigned TAG_CHECK_W   = 7;
  localparam int unsigned TAG_ENTRY_W   = TAG_DATA_W + TAG_CHECK_W;
  localparam int unsigned STATE_DATA_W  = RRPV_W + 3 + READERS_W + AGE_W;
  localparam int unsigned STATE_CHECK_W = 5;
  localparam int unsigned STATE_ENTRY_W = STATE_DATA_W + STATE_CHECK_W;

  // Poison table per slice
  localparam int unsigned POISON_ENTRIES = 4;

  // Stream prefetcher: stream table and queue per port, FIFO per slice
  localparam int unsigned PF_ENTRIES_PER_PART = 4;
  localparam int unsigned PF_ENTRIES          = NUM_PARTS * PF_ENTRIES_PER_PART;
  localparam int unsigned PF_QUEUE_DEPTH      = 4;
  localparam int unsigned PF_DIST_W           = 6;
  localparam int unsigned PF_MAX_DIST         = 32;
  localparam int unsigned PF_FIFO_TIMEOUT     = 64;
  // Stamps of one partition at one port in any window of PF_WINDOW cycles
  localparam int unsigned PF_WINDOW           = 88;
  localparam int unsigned PF_WINDOW_LIMIT     = 24;
  localparam int unsigned PAGE_LINES_W        = 6;

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [CLASS_W-1:0] {
    CLASS_CRIT = 2'd0,
    CLASS_RT   = 2'd1,
    CLASS_BULK = 2'd2
  } mnd_class_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } mnd_resp_e;

  typedef enum logic [BURST_W-1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } mnd_burst_e;

  // Operations that enter the lookup pipeline
  typedef enum logic [2:0] {
    OP_READ  = 3'd0,
    OP_WRITE = 3'd1,
    OP_FIXUP = 3'd2,
    OP_MAINT = 3'd3,
    OP_SWEEP    = 3'd4,
    OP_SCRUB    = 3'd5,
    OP_PREFETCH = 3'd6
  } mnd_op_e;

  // Fix-up operations injected by units outside the pipeline
  typedef enum logic [2:0] {
    FIXUP_FILL_DONE  = 3'd0,
    FIXUP_FILL_ERROR = 3'd1,
    FIXUP_REFETCH    = 3'd2,
    FIXUP_INVALIDATE = 3'd3,
    FIXUP_TAG_REPAIR = 3'd4
  } mnd_fixup_e;

  typedef enum logic [1:0] {
    MAINT_CLEAN     = 2'd0,
    MAINT_INVALIDATE = 2'd1,
    MAINT_CLEAN_INV = 2'd2
  } mnd_maint_op_e;

  typedef enum logic [1:0] {
    MAINT_BY_RANGE   = 2'd0,
    MAINT_BY_PART    = 2'd1,
    MAINT_BY_SET_WAY = 2'd2,
    MAINT_RECLAIM    = 2'd3
  } mnd_maint_kind_e;

  // Outcome of a serialized request, as seen on the serialization interface
  typedef enum logic [2:0] {
    SER_HIT        = 3'd0,
    SER_MISS_ALLOC = 3'd1,
    SER_MISS_MERGE = 3'd2,
    SER_BYPASS     = 3'd3,
    SER_POISONED   = 3'd4,
    SER_OTHER      = 3'd5
  } mnd_ser_outcome_e;

  // Requests from the pipeline's S5 to the MSHR file. MSHR_WRITEBACK takes
  // a write-back-only entry, as MSHR_CLEAN does, for the dirty victim of a
  // no-fill allocation; the data array's replace operation reads the victim
  // out, so the MSHR file issues no victim read for it.
  typedef enum logic [3:0] {
    MSHR_ALLOC_FILL   = 4'd0,
    MSHR_ALLOC_NOFILL = 4'd1,
    MSHR_BYPASS_READ  = 4'd2,
    MSHR_BYPASS_WRITE = 4'd3,
    MSHR_MERGE        = 4'd4,
    MSHR_RETIRE       = 4'd5,
    MSHR_REFETCH      = 4'd6,
    MSHR_CLEAN        = 4'd7,
    MSHR_WRITEBACK    = 4'd8
  } mnd_mshr_cmd_e;

  // Issue levels of the slice scheduler, lower value wins. Fix-ups go ahead
  // of replayed, woken and queued requests because each one completes a fill
  // and frees the MSHR and line that those requests wait for. Only aged slots
  // go first, which keeps the 64-cycle bound of the aging threshold.
  typedef enum logic [2:0] {
    LEVEL_AGED   = 3'd0,
    LEVEL_FIXUP  = 3'd1,
    LEVEL_REPLAY = 3'd2,
    LEVEL_WOKEN  = 3'd3,
    LEVEL_CRIT   = 3'd4,
    LEVEL_RT     = 3'd5,
    LEVEL_BULK   = 3'd6,
    LEVEL_INJECT = 3'd7
  } mnd_sched_level_e;

  // Error log record types
  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_DATA_CORR     = 4'd1,
    ERR_TAG_CORR      = 4'd2,
    ERR_DATA_UNCORR_CLEAN = 4'd3,
    ERR_DATA_UNCORR_DIRTY = 4'd4,
    ERR_TAG_UNCORR    = 4'd5,
    ERR_POISON_ENTER  = 4'd6,
    ERR_POISON_FULL   = 4'd7,
    ERR_FILL_RESP     = 4'd8,
    ERR_WB_RESP       = 4'd9,
    ERR_MERGE_LOST    = 4'd10,
    ERR_MEM_RESP      = 4'd11
  } mnd_err_e;

  // Prefetch events for the counters. ISSUED comes from the router's input
  // stage, the others from the router's region check, the slice FIFO and S5.
  typedef enum logic [2:0] {
    PF_EVT_ISSUED       = 3'd0,
    PF_EVT_PRESENT      = 3'd1,
    PF_EVT_FILLED       = 3'd2,
    PF_EVT_DROPPED      = 3'd3,
    PF_EVT_USEFUL_HIT   = 3'd4,
    PF_EVT_USEFUL_MERGE = 3'd5
  } mnd_pf_evt_e;

  // Reason of a dropped prefetch, first match in this order within S4
  typedef enum logic [3:0] {
    PF_DROP_NONE        = 4'd0,
    PF_DROP_REGION      = 4'd1,
    PF_DROP_TIMEOUT     = 4'd2,
    PF_DROP_POISON      = 4'd3,
    PF_DROP_NO_ALLOC    = 4'd4,
    PF_DROP_NO_VICTIM   = 4'd5,
    PF_DROP_MSHR_FREE   = 4'd6,
    PF_DROP_MSHR_WAITER = 4'd7,
    PF_DROP_SLICE_CAP   = 4'd8,
    PF_DROP_PART_CAP    = 4'd9
  } mnd_pf_drop_e;

  // ==========================================================================
  // Settings
  // ==========================================================================

  typedef struct packed {
    logic [MAX_WAYS-1:0]   way_mask;
    logic                  read_alloc;
    logic                  write_alloc;
    logic                  stash_en;
    logic [PROT_CAP_W-1:0] prot_cap;
    logic [AGE_W-1:0]      max_age;
    mnd_class_e            lat_class;
  } mnd_part_cfg_t;

  // Prefetcher settings of a partition; distance is 1 to PF_MAX_DIST lines
  typedef struct packed {
    logic                 enable;
    logic [PF_DIST_W-1:0] distance;
  } mnd_pf_cfg_t;

  // Settings that travel with every line request of a transaction
  typedef struct packed {
    logic [PART_W-1:0] part;
    mnd_part_cfg_t     cfg;
    logic              part_en;
    logic              gen;
  } mnd_stamp_t;

  // Region entry: bounds are 4 KiB page numbers, limit inclusive
  typedef struct packed {
    logic                      enable;
    logic                      pinned;
    logic [SLICE_W-1:0]        slice;
    logic [ADDR_W-12-1:0]      base;
    logic [ADDR_W-12-1:0]      limit;
  } mnd_region_t;

  // ==========================================================================
  // Line requests: port adapter -> router -> slice
  // ==========================================================================

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic                   write;
    logic [BEATS-1:0]       beats;
    logic                   first_beat;
    logic                   full;
    logic                   stash;
    logic [READERS_W-1:0]   readers;
    logic [PORT_W-1:0]      port;
    logic [ROB_W-1:0]       tag;
    logic [S_ID_W-1:0]      axi_id;
    mnd_stamp_t             stamp;
  } mnd_req_t;

  typedef struct packed {
    logic [LINE_W-1:0]    data;
    logic [LINE_BE_W-1:0] be;
  } mnd_wdata_t;

  // ==========================================================================
  // Responses: slice -> router -> port adapter
  // ==========================================================================

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [ROB_W-1:0]  tag;
    logic              beat;
    logic              last;
    mnd_resp_e         resp;
    logic [DATA_W-1:0] data;
  } mnd_rdata_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [ROB_W-1:0]  tag;
    mnd_resp_e         resp;
  } mnd_wack_t;

  // ==========================================================================
  // Memory side: slice -> memory crossbar -> memory port
  // ==========================================================================

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [MSHR_W-1:0]      id;
  } mnd_mem_ar_t;

  typedef struct packed {
    logic [MSHR_W-1:0] id;
    logic              last;
    mnd_resp_e         resp;
    logic [DATA_W-1:0] data;
  } mnd_mem_r_t;

  // One whole line per transfer; the memory port sends it as two W beats
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [WSLOT_W-1:0]     id;
    logic [LINE_W-1:0]      data;
    logic [LINE_BE_W-1:0]   be;
  } mnd_mem_aw_t;

  typedef struct packed {
    logic [WSLOT_W-1:0] id;
    mnd_resp_e          resp;
  } mnd_mem_b_t;

  // Response that a memory port dropped or whose RLAST it overrode
  typedef struct packed {
    logic               valid;
    logic               several;
    logic [SLICE_W-1:0] slice;
  } mnd_mem_err_t;

  // ==========================================================================
  // Tag and state entries
  // ==========================================================================

  typedef struct packed {
    logic              valid;
    logic              dirty;
    logic [PART_W-1:0] owner;
    logic [TAG_W-1:0]  tag;
  } mnd_tag_t;

  typedef struct packed {
    logic [RRPV_W-1:0]    rrpv;
    logic                 pending;
    logic                 prot;
    logic [READERS_W-1:0] readers;
    logic [AGE_W-1:0]     age;
    logic                 prefetched;
  } mnd_state_t;

  // ==========================================================================
  // Slice internals shared across unit boundaries
  // ==========================================================================

  // Operation injected into the scheduler by a unit outside the pipeline
  typedef struct packed {
    mnd_op_e               op;
    mnd_fixup_e            fixup;
    mnd_maint_op_e         maint_op;
    logic [LINE_ADDR_W-1:0] line;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [MSHR_W-1:0]     mshr;
    // Fill done: merged writes make the line dirty. Refetch: the refetched
    // hit is a store, whose bytes go to the MSHR.
    logic                  dirty;
    logic [PART_W-1:0]     part;
    // Aging sweep: partitions whose protected lines age by one
    logic [NUM_PARTS-1:0]  sweep_parts;
    // Fill done: reads of other partitions merged after the owner's stash
    logic [MERGE_COUNT_W-1:0] merged_reads;
    // Fill done: a prefetch's fill that no demand request merged into
    logic                  prefetched;
  } mnd_inject_t;

  // S5 command to the MSHR file
  typedef struct packed {
    mnd_mshr_cmd_e          cmd;
    logic [MSHR_W-1:0]      id;
    logic [LINE_ADDR_W-1:0] line;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
    logic                   victim_dirty;
    logic [LINE_ADDR_W-1:0] victim_line;
    logic [PART_W-1:0]      victim_owner;
    // MSHR_ALLOC_FILL of a prefetch, which has no target
    logic                   prefetch;
    mnd_req_t               req;
    mnd_wdata_t             wdata;
  } mnd_mshr_cmd_t;

  // S5 hit operation to the data array
  typedef struct packed {
    logic                   write;
    logic                   scrub;
    logic                   poisoned;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
    logic [BEATS-1:0]       beats;
    logic                   first_beat;
    logic [PORT_W-1:0]      port;
    logic [ROB_W-1:0]       tag;
    logic [LINE_ADDR_W-1:0] line;
    logic [PART_W-1:0]      part;
    logic                   dirty;
    logic [2:0]             inflight;
    // No-fill allocation over a dirty victim: the line is read out to the
    // write-back unit for this MSHR before the new line is written
    logic                   replace;
    logic [MSHR_W-1:0]      mshr;
    mnd_wdata_t             wdata;
  } mnd_darray_hit_t;

  // Fill write from the MSHR file to the data array
  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] data;
  } mnd_darray_miss_t;

  // Victim read from the MSHR file to the data array
  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [MSHR_W-1:0] mshr;
  } mnd_darray_vread_t;

  // Victim line read out of the data array
  typedef struct packed {
    logic [MSHR_W-1:0]  mshr;
    logic [LINE_W-1:0]  data;
    logic               corrected;
    logic               uncorrectable;
  } mnd_victim_t;

  // Serialization record, one per operation that leaves S4 without replay or park
  typedef struct packed {
    mnd_op_e                op;
    mnd_ser_outcome_e       outcome;
    logic [LINE_ADDR_W-1:0] line;
    logic                   write;
    logic                   full;
    logic                   stash;
    logic [PORT_W-1:0]      port;
    logic [S_ID_W-1:0]      axi_id;
    logic [ROB_W-1:0]       tag;
    logic [PART_W-1:0]      part;
    logic [WAY_W-1:0]       way;
    logic [NUM_PARTS-1:0]   sweep_parts;
  } mnd_ser_t;

  // Per-slice event record for counters and the error log
  typedef struct packed {
    logic              valid;
    logic [PART_W-1:0] part;
    logic              hit;
    logic              miss;
    logic              bypass;
    logic              prot_overflow;
  } mnd_count_evt_t;

  // Prefetch counter event
  typedef struct packed {
    logic              valid;
    mnd_pf_evt_e       kind;
    mnd_pf_drop_e      reason;
    logic [PART_W-1:0] part;
  } mnd_pf_evt_t;

  typedef struct packed {
    logic                   valid;
    mnd_err_e               kind;
    logic [PART_W-1:0]      part;
    logic [LINE_ADDR_W-1:0] line;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
  } mnd_err_evt_t;

  // Error events of one slice in one cycle: counts by partition, the kinds
  // seen, and whether more than the logged record occurred. Units report on
  // ERR_SOURCES records, so a count never exceeds ERR_SOURCES.
  localparam int unsigned ERR_SOURCES = 8;
  localparam int unsigned ERR_COUNT_W = 4;
  localparam int unsigned ERR_KINDS   = 16;

  typedef struct packed {
    logic                                   several;
    logic [ERR_KINDS-1:0]                   kinds;
    logic [NUM_PARTS-1:0][ERR_COUNT_W-1:0]  corrected;
    logic [NUM_PARTS-1:0][ERR_COUNT_W-1:0]  uncorrectable;
  } mnd_err_sum_t;

  // Maintenance command to a slice walker
  typedef struct packed {
    mnd_maint_op_e          op;
    mnd_maint_kind_e        kind;
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_ADDR_W-1:0] limit;
    logic [PART_W-1:0]      part;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
  } mnd_maint_cmd_t;

  // Lines that a walk selects, compared in the lookup pipeline
  typedef struct packed {
    mnd_maint_kind_e        kind;
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_ADDR_W-1:0] limit;
    logic [PART_W-1:0]      part;
    logic [WAY_W-1:0]       way;
  } mnd_maint_sel_t;

  // ==========================================================================
  // Address functions
  // ==========================================================================

  // XOR fold of the line address into slice_bits-wide groups
  function automatic logic [SLICE_W-1:0] slice_hash(input logic [LINE_ADDR_W-1:0] line,
                                                    input int unsigned slice_bits);
    logic [SLICE_W-1:0] fold;
    fold = '0;
    for (int unsigned bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      if (slice_bits != 0) begin
        fold[bit_index%slice_bits] ^= line[bit_index];
      end
    end
    return fold;
  endfunction

  // Memory channel: XOR fold of addr[39:8] into mem_bits-wide groups (256-byte interleave)
  function automatic logic [MEM_PORT_W-1:0] mem_channel(input logic [LINE_ADDR_W-1:0] line,
                                                        input int unsigned mem_bits);
    logic [MEM_PORT_W-1:0] fold;
    fold = '0;
    for (int unsigned bit_index = 2; bit_index < LINE_ADDR_W; bit_index++) begin
      if (mem_bits != 0) begin
        fold[(bit_index-2)%mem_bits] ^= line[bit_index];
      end
    end
    return fold;
  endfunction

  function automatic logic [SET_W-1:0] line_set(input logic [LINE_ADDR_W-1:0] line,
                                                input int unsigned set_bits);
    logic [SET_W-1:0] set_mask;
    set_mask = SET_W'((1 << set_bits) - 1);
    return line[SET_W-1:0] & set_mask;
  endfunction

  function automatic logic [TAG_W-1:0] line_tag(input logic [LINE_ADDR_W-1:0] line,
                                                input int unsigned set_bits);
    return TAG_W'(line >> set_bits);
  endfunction

  // ==========================================================================
  // Prefetch MSHR limits of a slice
  // ==========================================================================

  // A prefetch allocates only while at least this many MSHRs are free (8 of
  // 32), never the last two, so the refetch spare stays untouched
  function automatic int unsigned pf_min_free(input int unsigned num_mshrs);
    return (num_mshrs / 4 > 2) ? num_mshrs / 4 : 2;
  endfunction

  // MSHRs that may hold prefetches at once, in the slice and per partition
  function automatic int unsigned pf_slice_cap(input int unsigned num_mshrs);
    return (num_mshrs / 4 > 1) ? num_mshrs / 4 : 1;
  endfunction

  function automatic int unsigned pf_part_cap(input int unsigned num_mshrs);
    return (num_mshrs / 8 > 1) ? num_mshrs / 8 : 1;
  endfunction

  // ==========================================================================
  // Error classes
  // ==========================================================================

  function automatic logic err_is_corrected(input mnd_err_e kind);
    return kind == ERR_DATA_CORR || kind == ERR_TAG_CORR;
  endfunction

  function automatic logic err_is_uncorrectable(input mnd_err_e kind);
    return kind == ERR_DATA_UNCORR_CLEAN || kind == ERR_DATA_UNCORR_DIRTY || kind == ERR_TAG_UNCORR;
  endfunction

endpackage
