// ============================================================================
// tb_slice_router.sv : slice router unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_slice_router #(
    parameter int unsigned NUM_PORTS  = 4,
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_SETS   = 512
);
  import mnd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned NUM_INPUTS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned LANES = NUM_SLICES * NUM_PORTS;
  localparam int unsigned SLICE_BITS = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0;
  localparam int unsigned SET_BITS = $clog2(NUM_SETS);
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned PHASE_TIMEOUT = 200_000;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  bit          reset_req;
  longint      cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= ~reset_req;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  mnd_cfg_if cfg ();
  mnd_req_if port_req[NUM_INPUTS] ();
  mnd_slice_req_if slice_req[NUM_SLICES] ();
  mnd_rdata_if slice_rdata[LANES] ();
  mnd_wack_if slice_wack[LANES] ();
  mnd_rdata_if port_rdata[NUM_PORTS] ();
  mnd_wack_if port_wack[NUM_PORTS] ();
  mnd_req_if port_pf_req[NUM_PORTS] ();
  mnd_pf_evt_t [NUM_PORTS-1:0] pf_issue;
  mnd_pf_evt_t [NUM_PORTS-1:0] pf_drop;
  logic [1:0] pf_gen_busy;

  mnd_slice_router #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .port_req   (port_req),
      .slice_req  (slice_req),
      .slice_rdata(slice_rdata),
      .slice_wack (slice_wack),
      .port_rdata (port_rdata),
      .port_wack  (port_wack),
      .port_pf_req(port_pf_req),
      .pf_issue   (pf_issue),
      .pf_drop    (pf_drop),
      .pf_gen_busy(pf_gen_busy)
  );

  // Flat views of the interface arrays
  logic       [ NUM_INPUTS-1:0] in_valid;
  logic       [ NUM_INPUTS-1:0] in_ready;
  mnd_req_t                     in_req       [NUM_INPUTS];
  mnd_wdata_t                   in_wdata     [NUM_INPUTS];
  logic       [ NUM_SLICES-1:0] out_valid;
  mnd_req_t                     out_req      [NUM_SLICES];
  mnd_wdata_t                   out_wdata    [NUM_SLICES];
  logic       [NUM_CLASSES-1:0] out_credit   [NUM_SLICES];
  logic       [      LANES-1:0] lane_rvalid;
  logic       [      LANES-1:0] lane_rready;
  mnd_rdata_t                   lane_rbeat   [     LANES];
  logic       [      LANES-1:0] lane_wvalid;
  logic       [      LANES-1:0] lane_wready;
  mnd_wack_t                    lane_wack    [     LANES];
  logic       [  NUM_PORTS-1:0] p_rvalid;
  logic       [  NUM_PORTS-1:0] p_rready;
  mnd_rdata_t                   p_rbeat      [ NUM_PORTS];
  logic       [  NUM_PORTS-1:0] p_wvalid;
  logic       [  NUM_PORTS-1:0] p_wready;
  mnd_wack_t                    p_wack       [ NUM_PORTS];
  logic       [  NUM_PORTS-1:0] pf_in_valid;
  logic       [  NUM_PORTS-1:0] pf_in_ready;
  mnd_req_t                     pf_in_req    [ NUM_PORTS];
  logic       [ NUM_SLICES-1:0] out_prefetch;
  logic       [  MAX_PORTS-1:0] out_pf_credit[NUM_SLICES];

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_in
    assign port_req[i].valid = in_valid[i];
    assign port_req[i].req   = in_req[i];
    assign port_req[i].wdata = in_wdata[i];
    assign in_ready[i]       = port_req[i].ready;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_out
    assign out_valid[s]           = slice_req[s].valid;
    assign out_req[s]             = slice_req[s].req;
    assign out_wdata[s]           = slice_req[s].wdata;
    assign slice_req[s].credit    = out_credit[s];
    assign out_prefetch[s]        = slice_req[s].prefetch;
    assign slice_req[s].pf_credit = out_pf_credit[s];
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign slice_rdata[l].valid = lane_rvalid[l];
    assign slice_rdata[l].beat  = lane_rbeat[l];
    assign lane_rready[l]       = slice_rdata[l].ready;
    assign slice_wack[l].valid  = lane_wvalid[l];
    assign slice_wack[l].ack    = lane_wack[l];
    assign lane_wready[l]       = slice_wack[l].ready;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign p_rvalid[p]          = port_rdata[p].valid;
    assign p_rbeat[p]           = port_rdata[p].beat;
    assign port_rdata[p].ready  = p_rready[p];
    assign p_wvalid[p]          = port_wack[p].valid;
    assign p_wack[p]            = port_wack[p].ack;
    assign port_wack[p].ready   = p_wready[p];
    assign port_pf_req[p].valid = pf_in_valid[p];
    assign port_pf_req[p].req   = pf_in_req[p];
    assign port_pf_req[p].wdata = '0;
    assign pf_in_ready[p]       = port_pf_req[p].ready;
  end

  // ==========================================================================
  // Region table and the routing model
  // ==========================================================================
  mnd_region_t                   region     [NUM_REGIONS];
  logic        [NUM_REGIONS-1:0] pf_disable;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) cfg.region[r] = region[r];
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.part_cfg[p] = '0;
      cfg.max_age[p]  = '0;
    end
    for (int port = 0; port < MAX_PORTS; port++) begin
      for (int e = 0; e < QOS_MAP_ENTRIES; e++) cfg.qos_map[port][e] = '0;
    end
    cfg.part_en     = 1'b0;
    cfg.gen         = 1'b0;
    cfg.accept      = 1'b1;
    cfg.epoch_pulse = '0;
    for (int p = 0; p < NUM_PARTS; p++) cfg.pf_cfg[p] = '0;
    cfg.pf_disable  = pf_disable;
    cfg.part_change = '0;
  end

  // XOR fold: line bit b goes to slice bit b mod SLICE_BITS
  function automatic int unsigned model_hash(longint unsigned line);
    int unsigned fold;
    fold = 0;
    if (SLICE_BITS == 0) return 0;
    for (int b = 0; b < LINE_ADDR_W; b++) begin
      if ((line >> b) & 1) fold ^= 1 << (b % SLICE_BITS);
    end
    return fold;
  endfunction

  // The lowest enabled region holding the page, -1 for none
  function automatic int model_region(longint unsigned line);
    longint unsigned page;
    page = line >> 6;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (region[r].enable && page >= region[r].base && page <= region[r].limit) return r;
    end
    return -1;
  endfunction

  // The lowest enabled region holding the page decides
  function automatic int unsigned model_slice(longint unsigned line);
    longint unsigned page;
    page = line >> 6;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (region[r].enable && page >= region[r].base && page <= region[r].limit) begin
        return region[r].pinned ? int'(region[r].slice) : model_hash(line);
      end
    end
    return model_hash(line);
  endfunction

  // ==========================================================================
  // Port side: request drivers
  // ==========================================================================
  typedef struct {
    mnd_req_t   req;
    mnd_wdata_t wdata;
  } request_t;

  request_t    in_plan              [NUM_INPUTS][$];
  int unsigned in_gap_pct;
  int unsigned sent_count;
  longint      last_handshake_cycle;

  always @(posedge clk) begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (reset_req) begin
        in_valid[i] <= 1'b0;
      end else begin
        if (in_valid[i] && in_ready[i]) begin
          void'(in_plan[i].pop_front());
          sent_count++;
        end
        if (in_plan[i].size() != 0 && (!in_valid[i] || in_ready[i]) &&
            !(in_valid[i] && in_ready[i] && in_plan[i].size() == 0)) begin
          if ($urandom_range(99) >= in_gap_pct) begin
            in_valid[i] <= 1'b1;
            in_req[i]   <= in_plan[i][0].req;
            in_wdata[i] <= in_plan[i][0].wdata;
          end else begin
            in_valid[i] <= 1'b0;
          end
        end else if (!in_valid[i] || in_ready[i]) begin
          in_valid[i] <= 1'b0;
        end
      end
    end
  end

  int unsigned request_seq;

  function automatic request_t make_request(int unsigned input_index, longint unsigned line);
    request_t r;
    r.req                     = '0;
    r.req.line                = LINE_ADDR_W'(line);
    r.req.write               = 1'($urandom());
    r.req.beats               = 2'b11;
    r.req.port                = PORT_W'(input_index / NUM_CLASSES);
    r.req.stamp.cfg.lat_class = mnd_class_e'(input_index % NUM_CLASSES);
    r.req.tag                 = ROB_W'(request_seq);
    r.req.axi_id              = S_ID_W'(request_seq >> ROB_W);
    r.req.stamp.cfg.way_mask  = MAX_WAYS'(request_seq >> (ROB_W + S_ID_W));
    r.req.stamp.gen           = 1'($urandom());
    for (int w = 0; w < LINE_W / 32; w++) r.wdata.data[32*w+:32] = $urandom();
    r.wdata.be = {$urandom(), $urandom()};
    request_seq++;
    return r;
  endfunction

  // ==========================================================================
  // Port side: prefetch drivers
  // ==========================================================================
  // A prefetch is a read of one line with no tag, ID or write data. The way
  // mask carries a sequence number so that each one can be told apart.
  mnd_req_t    pf_plan    [NUM_PORTS] [$];
  int unsigned pf_gap_pct;
  int unsigned pf_sent    [NUM_PORTS];
  int unsigned pf_seq;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (reset_req) begin
        pf_in_valid[p] <= 1'b0;
      end else begin
        if (pf_in_valid[p] && pf_in_ready[p]) begin
          void'(pf_plan[p].pop_front());
          pf_sent[p]++;
        end
        if (pf_plan[p].size() != 0 && (!pf_in_valid[p] || pf_in_ready[p])) begin
          if ($urandom_range(99) >= pf_gap_pct) begin
            pf_in_valid[p] <= 1'b1;
            pf_in_req[p]   <= pf_plan[p][0];
          end else begin
            pf_in_valid[p] <= 1'b0;
          end
        end else if (!pf_in_valid[p] || pf_in_ready[p]) begin
          pf_in_valid[p] <= 1'b0;
        end
      end
    end
  end

  function automatic mnd_req_t make_prefetch(int unsigned port, longint unsigned line);
    mnd_req_t r;
    r                      = '0;
    r.line                 = LINE_ADDR_W'(line);
    r.beats                = 2'b11;
    r.port                 = PORT_W'(port);
    r.stamp.part           = PART_W'($urandom());
    r.stamp.gen            = 1'($urandom());
    r.stamp.part_en        = 1'($urandom());
    r.stamp.cfg.read_alloc = 1'b1;
    r.stamp.cfg.lat_class  = mnd_class_e'($urandom_range(NUM_CLASSES - 1));
    r.stamp.cfg.way_mask   = MAX_WAYS'(pf_seq);
    pf_seq++;
    return r;
  endfunction

  // ==========================================================================
  // Slice side: credits
  // ==========================================================================
  // Each delivered request takes a queue entry; an entry is freed after a
  // random delay and its credit returned, at most one pulse per class a cycle.
  longint      entry_free       [NUM_SLICES] [NUM_CLASSES] [$];
  int unsigned credit_delay_max;
  bit          credit_hold;
  int unsigned delivered        [NUM_SLICES];
  int unsigned set_count        [NUM_SLICES] [   NUM_SETS];
  longint      last_demand_at   [NUM_SLICES];

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (reset_req) begin
        out_credit[s] <= '0;
        for (int c = 0; c < NUM_CLASSES; c++) entry_free[s][c].delete();
      end else begin
        if (out_valid[s] && !out_prefetch[s]) begin
          entry_free[s][int'(out_req[s].stamp.cfg.lat_class)].push_back(cycle + $urandom_range(
                                                                        credit_delay_max));
          delivered[s]++;
          last_demand_at[s] = cycle;
          set_count[s][int'(out_req[s].line)%NUM_SETS]++;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (!credit_hold && entry_free[s][c].size() != 0 && entry_free[s][c][0] <= cycle) begin
            void'(entry_free[s][c].pop_front());
            out_credit[s][c] <= 1'b1;
          end else begin
            out_credit[s][c] <= 1'b0;
          end
        end
      end
    end
  end

  // Each port owns one prefetch entry per slice. A prefetch that arrives
  // while its port's entry is held had no credit.
  longint      pf_entry_free  [NUM_SLICES] [NUM_PORTS] [$];
  int unsigned pf_held        [NUM_SLICES] [NUM_PORTS];
  int unsigned pf_delivered   [NUM_SLICES] [NUM_PORTS];
  bit          pf_credit_hold;
  longint      first_pf_at    [NUM_SLICES];

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (reset_req) begin
        out_pf_credit[s] <= '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          pf_entry_free[s][p].delete();
          pf_held[s][p] = 0;
        end
      end else begin
        if (out_valid[s] && out_prefetch[s]) begin
          int unsigned p;
          p = int'(out_req[s].port);
          if (p >= NUM_PORTS) begin
            fail($sformatf("slice %0d got a prefetch of port %0d", s, p));
          end else begin
            if (pf_held[s][p] != 0) begin
              fail($sformatf("slice %0d got a second prefetch of port %0d without its credit", s, p
                   ));
            end
            pf_held[s][p]++;
            pf_delivered[s][p]++;
            if (first_pf_at[s] < 0) first_pf_at[s] = cycle;
            pf_entry_free[s][p].push_back(cycle + $urandom_range(credit_delay_max));
          end
        end
        out_pf_credit[s] <= '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!pf_credit_hold && pf_entry_free[s][p].size() != 0 &&
              pf_entry_free[s][p][0] <= cycle) begin
            void'(pf_entry_free[s][p].pop_front());
            pf_held[s][p]--;
            out_pf_credit[s][p] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Request crossbar model
  // ==========================================================================
  // Each cycle's inputs and outputs are logged. The model replays cycle g
  // once the slice registers of cycle g + 1 are known.
  class CycleLog;
    logic        [ NUM_INPUTS-1:0] valid;
    logic        [ NUM_INPUTS-1:0] ready;
    request_t                      offer        [NUM_INPUTS];
    logic        [ NUM_SLICES-1:0] out_valid;
    request_t                      out          [NUM_SLICES];
    logic        [NUM_CLASSES-1:0] credit       [NUM_SLICES];
    logic        [  NUM_PORTS-1:0] pf_valid;
    logic        [  NUM_PORTS-1:0] pf_ready;
    mnd_req_t                      pf_offer     [ NUM_PORTS];
    logic        [ NUM_SLICES-1:0] out_prefetch;
    logic        [  NUM_PORTS-1:0] pf_credit    [NUM_SLICES];
    logic        [NUM_REGIONS-1:0] pf_disable;
    mnd_pf_evt_t                   pf_issue     [ NUM_PORTS];
    mnd_pf_evt_t                   pf_drop      [ NUM_PORTS];
    logic        [            1:0] pf_gen_busy;
  endclass

  CycleLog                       history              [         $];
  longint                        history_base;

  bit                            stage_valid          [NUM_INPUTS];
  request_t                      stage                [NUM_INPUTS];
  bit                            skid_valid           [NUM_INPUTS];
  request_t                      skid                 [NUM_INPUTS];
  int unsigned                   stage_slice          [NUM_INPUTS];
  longint                        stage_cycle          [NUM_INPUTS];
  int unsigned                   stage_waited         [NUM_INPUTS];
  int                            credit_model         [NUM_SLICES] [NUM_CLASSES];
  int unsigned                   model_grants;
  longint                        latency_sum;
  int unsigned                   latency_min_count;

  // Prefetch stages, credits and the router's copy of PF_DISABLE
  bit                            pf_stage_valid       [ NUM_PORTS];
  mnd_req_t                      pf_stage             [ NUM_PORTS];
  bit                            pf_skid_valid        [ NUM_PORTS];
  mnd_req_t                      pf_skid              [ NUM_PORTS];
  int unsigned                   pf_stage_slice       [ NUM_PORTS];
  int                            pf_stage_region      [ NUM_PORTS];
  longint                        pf_stage_cycle       [ NUM_PORTS];
  longint                        pf_stage_taken       [ NUM_PORTS];
  longint                        pf_skid_taken        [ NUM_PORTS];
  int unsigned                   pf_waited            [ NUM_PORTS];
  int                            pf_credit_model      [NUM_SLICES] [  NUM_PORTS];
  logic        [NUM_REGIONS-1:0] pf_disable_model;
  int unsigned                   pf_grants;
  int unsigned                   pf_latency_min_count;
  int unsigned                   pf_issued            [ NUM_PORTS];
  int unsigned                   pf_dropped           [ NUM_PORTS];
  int unsigned                   pf_blocked;
  int unsigned                   pf_beside_uncredited;
  int unsigned                   pf_gen_seen          [         4];
  int unsigned                   pf_model_timeouts;
  int unsigned                   pf_sent_at_limit;

  function automatic void model_reset();
    history.delete();
    history_base = cycle;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      stage_valid[i]  = 1'b0;
      skid_valid[i]   = 1'b0;
      stage_waited[i] = 0;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) credit_model[s][c] = SLICE_QUEUE_DEPTH;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      pf_stage_valid[p] = 1'b0;
      pf_skid_valid[p]  = 1'b0;
      pf_waited[p]      = 0;
      for (int s = 0; s < NUM_SLICES; s++) pf_credit_model[s][p] = 1;
    end
    pf_disable_model = '0;
  endfunction

  // Generations the router held in cycle g, shown by pf_gen_busy in g + 1
  function automatic logic [1:0] model_gen_held(CycleLog now);
    logic [1:0] held;
    held = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pf_stage_valid[p]) held[pf_stage[p].stamp.gen] = 1'b1;
      if (pf_skid_valid[p]) held[pf_skid[p].stamp.gen] = 1'b1;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (now.out_valid[s] && now.out_prefetch[s]) held[now.out[s].req.stamp.gen] = 1'b1;
    end
    return held;
  endfunction

  // A prefetch is refused by the bit of its deciding region, as registered
  function automatic bit model_refused(int unsigned p);
    return pf_stage_valid[p] && pf_stage_region[p] >= 0 && pf_disable_model[pf_stage_region[p]];
  endfunction

  function automatic void model_step(CycleLog now, CycleLog next, longint g);
    bit         granted     [NUM_INPUTS];
    bit         pf_granted  [ NUM_PORTS];
    bit         refused     [ NUM_PORTS];
    bit         pf_candidate[ NUM_PORTS];
    int         pf_count;
    bit         uncredited;
    logic [1:0] held;
    int         best_class;
    int         winner;
    int         c;
    for (int i = 0; i < NUM_INPUTS; i++) granted[i] = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pf_granted[p] = 1'b0;
      refused[p]    = model_refused(p);
    end

    held = model_gen_held(now);
    if (next.pf_gen_busy !== held) begin
      fail($sformatf(
           "pf_gen_busy %b after cycle %0d, which held generations %b", next.pf_gen_busy, g, held));
    end
    pf_gen_seen[held]++;

    for (int s = 0; s < NUM_SLICES; s++) begin
      best_class = -1;
      uncredited = 1'b0;
      for (c = NUM_CLASSES - 1; c >= 0; c--) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          int i;
          i = p * NUM_CLASSES + c;
          if (stage_valid[i] && stage_slice[i] == s) begin
            if (credit_model[s][c] > 0) best_class = c;
            else uncredited = 1'b1;
          end
        end
      end
      pf_count = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        pf_candidate[p] = pf_stage_valid[p] && !refused[p] && pf_stage_slice[p] == s &&
            pf_credit_model[s][p] > 0;
        if (pf_candidate[p]) pf_count++;
      end
      if (best_class < 0 && pf_count == 0) begin
        if (next.out_valid[s]) fail($sformatf("slice %0d got a request with no candidate", s));
        continue;
      end
      if (!next.out_valid[s]) begin
        fail($sformatf(
             "slice %0d idle in cycle %0d with class %0d and %0d prefetches credited",
             s,
             g,
             best_class,
             pf_count
             ));
        continue;
      end

      // Prefetch: only with no credited demand, round robin among ports
      if (best_class < 0) begin
        int wp;
        if (!next.out_prefetch[s]) begin
          fail($sformatf("slice %0d got a demand request with none credited", s));
          continue;
        end
        wp = int'(next.out[s].req.port);
        if (wp >= NUM_PORTS || !pf_candidate[wp]) begin
          fail($sformatf("slice %0d got a prefetch of port %0d, which holds none for it", s, wp));
          continue;
        end
        if (next.out[s].req !== pf_stage[wp]) begin
          fail($sformatf("slice %0d prefetch differs from port %0d", s, wp));
        end
        if (pf_waited[wp] > NUM_PORTS - 1) begin
          fail($sformatf("port %0d prefetch waited %0d prefetch grants", wp, pf_waited[wp]));
        end
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (q != wp && pf_candidate[q]) pf_waited[q]++;
        end
        if (g == pf_stage_cycle[wp]) pf_latency_min_count++;
        if (g - pf_stage_taken[wp] == PF_FIFO_TIMEOUT) pf_sent_at_limit++;
        if (uncredited) pf_beside_uncredited++;
        pf_granted[wp] = 1'b1;
        pf_credit_model[s][wp]--;
        pf_grants++;
        continue;
      end
      if (next.out_prefetch[s]) begin
        fail($sformatf(
             "slice %0d got a prefetch while class %0d waited with a credit", s, best_class));
        continue;
      end
      if (pf_count != 0) pf_blocked++;
      winner = int'(next.out[s].req.port) * NUM_CLASSES + int'(next.out[s].req.stamp.cfg.lat_class);
      if (winner >= NUM_INPUTS || !stage_valid[winner] || stage_slice[winner] != s) begin
        fail($sformatf("slice %0d got a request from input %0d, which holds none for it", s, winner
             ));
        continue;
      end
      if (winner % NUM_CLASSES != best_class) begin
        fail($sformatf(
             "slice %0d granted class %0d while class %0d waited",
             s,
             winner % NUM_CLASSES,
             best_class
             ));
      end
      if (next.out[s].req !== stage[winner].req || next.out[s].wdata !== stage[winner].wdata) begin
        fail($sformatf("slice %0d request differs from input %0d", s, winner));
      end
      if (stage_waited[winner] > NUM_PORTS - 1) begin
        fail($sformatf("input %0d waited %0d grants of its class", winner, stage_waited[winner]));
      end
      // Round robin: every other input of this class and slice waited one more grant
      for (int p = 0; p < NUM_PORTS; p++) begin
        int i;
        i = p * NUM_CLASSES + (winner % NUM_CLASSES);
        if (i != winner && stage_valid[i] && stage_slice[i] == s) stage_waited[i]++;
      end
      if (g == stage_cycle[winner]) latency_min_count++;
      latency_sum += g - stage_cycle[winner] + 2;
      granted[winner] = 1'b1;
      credit_model[s][winner%NUM_CLASSES]--;
      model_grants++;
    end

    // Input ready: an empty skid register, whatever the stage and the grants
    // do in this cycle. A request moves into a free stage from the skid
    // first, else from the input; one taken while the stage stays busy waits
    // in the skid.
    for (int i = 0; i < NUM_INPUTS; i++) begin
      bit stage_free;
      bit accept;
      if (now.ready[i] !== !skid_valid[i]) begin
        fail($sformatf(
             "input %0d ready %0b in cycle %0d, skid %s",
             i,
             now.ready[i],
             g,
             skid_valid[i] ? "held" : "empty"
             ));
      end
      stage_free = !stage_valid[i] || granted[i];
      accept     = now.valid[i] && now.ready[i];
      if (stage_free) begin
        stage_valid[i] = 1'b0;
        if (skid_valid[i]) begin
          stage_valid[i] = 1'b1;
          stage[i]       = skid[i];
          skid_valid[i]  = 1'b0;
        end else if (accept) begin
          stage_valid[i] = 1'b1;
          stage[i]       = now.offer[i];
        end
        if (stage_valid[i]) begin
          stage_slice[i]  = model_slice(stage[i].req.line);
          stage_cycle[i]  = g + 1;
          stage_waited[i] = 0;
        end
      end else if (accept) begin
        skid_valid[i] = 1'b1;
        skid[i]       = now.offer[i];
      end
    end

    for (int s = 0; s < NUM_SLICES; s++) begin
      for (c = 0; c < NUM_CLASSES; c++) begin
        if (now.credit[s][c]) credit_model[s][c]++;
        if (credit_model[s][c] > SLICE_QUEUE_DEPTH) begin
          fail($sformatf("slice %0d class %0d returned more credits than it held", s, c));
        end
      end
    end

    // Prefetch stages as the demand stages, and a refused prefetch leaves
    // its stage. A prefetch whose wait, counted from the cycle after its
    // handshake, reaches PF_FIFO_TIMEOUT in this cycle leaves unless it was
    // sent. Both events follow one cycle later.
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit stage_free;
      bit accept;
      bit timed_out;
      bit dropped;
      mnd_pf_drop_e reason;
      if (pf_stage_valid[p] && g - pf_stage_taken[p] > PF_FIFO_TIMEOUT) begin
        fail($sformatf("model: port %0d prefetch held past its wait limit", p));
      end
      timed_out = pf_stage_valid[p] && !refused[p] && !pf_granted[p] &&
          g - pf_stage_taken[p] == PF_FIFO_TIMEOUT;
      dropped = refused[p] || timed_out;
      reason = refused[p] ? PF_DROP_REGION : PF_DROP_TIMEOUT;
      if (now.pf_ready[p] !== !pf_skid_valid[p]) begin
        fail($sformatf(
             "prefetch input %0d ready %0b in cycle %0d, skid %s",
             p,
             now.pf_ready[p],
             g,
             pf_skid_valid[p] ? "held" : "empty"
             ));
      end
      accept = now.pf_valid[p] && now.pf_ready[p];
      if (next.pf_issue[p].valid !== accept) begin
        fail($sformatf(
             "port %0d issue event %0b after cycle %0d, handshake %0b",
             p,
             next.pf_issue[p].valid,
             g,
             accept
             ));
      end else if (accept && (next.pf_issue[p].kind !== PF_EVT_ISSUED ||
                              next.pf_issue[p].part !== now.pf_offer[p].stamp.part)) begin
        fail($sformatf(
             "port %0d issue event kind %0d part %0d, expected part %0d",
             p,
             next.pf_issue[p].kind,
             next.pf_issue[p].part,
             now.pf_offer[p].stamp.part
             ));
      end
      if (next.pf_drop[p].valid !== dropped) begin
        fail($sformatf(
             "port %0d drop event %0b after cycle %0d, expected %0b (region %0b, wait %0d)",
             p,
             next.pf_drop[p].valid,
             g,
             dropped,
             refused[p],
             pf_stage_valid[p] ? g - pf_stage_taken[p] : 0
             ));
      end else if (dropped && (next.pf_drop[p].kind !== PF_EVT_DROPPED ||
                               next.pf_drop[p].reason !== reason ||
                               next.pf_drop[p].part !== pf_stage[p].stamp.part)) begin
        fail($sformatf(
             "port %0d drop event kind %0d reason %0d part %0d, expected reason %0d part %0d",
             p,
             next.pf_drop[p].kind,
             next.pf_drop[p].reason,
             next.pf_drop[p].part,
             reason,
             pf_stage[p].stamp.part
             ));
      end
      if (dropped) pf_dropped[p]++;
      if (timed_out) pf_model_timeouts++;

      stage_free = !pf_stage_valid[p] || pf_granted[p] || dropped;
      if (stage_free) begin
        pf_stage_valid[p] = 1'b0;
        if (pf_skid_valid[p]) begin
          pf_stage_valid[p] = 1'b1;
          pf_stage[p]       = pf_skid[p];
          pf_stage_taken[p] = pf_skid_taken[p];
          pf_skid_valid[p]  = 1'b0;
        end else if (accept) begin
          pf_stage_valid[p] = 1'b1;
          pf_stage[p]       = now.pf_offer[p];
          pf_stage_taken[p] = g;
        end
        if (pf_stage_valid[p]) begin
          pf_stage_slice[p]  = model_slice(pf_stage[p].line);
          pf_stage_region[p] = model_region(pf_stage[p].line);
          pf_stage_cycle[p]  = g + 1;
          pf_waited[p]       = 0;
        end
      end else if (accept) begin
        pf_skid_valid[p] = 1'b1;
        pf_skid[p]       = now.pf_offer[p];
        pf_skid_taken[p] = g;
      end

      for (int s = 0; s < NUM_SLICES; s++) begin
        if (now.pf_credit[s][p]) pf_credit_model[s][p]++;
        if (pf_credit_model[s][p] > 1) begin
          fail($sformatf("slice %0d returned a prefetch credit of port %0d it did not hold", s, p));
        end
      end
    end
    pf_disable_model = now.pf_disable;
  endfunction

  always @(posedge clk) begin
    CycleLog entry;
    if (reset_req) begin
      model_reset();
    end else begin
      entry           = new();
      entry.valid     = in_valid;
      entry.ready     = in_ready;
      entry.out_valid = out_valid;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        entry.offer[i].req   = in_req[i];
        entry.offer[i].wdata = in_wdata[i];
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        entry.out[s].req   = out_req[s];
        entry.out[s].wdata = out_wdata[s];
        entry.credit[s]    = out_credit[s];
        entry.pf_credit[s] = out_pf_credit[s][NUM_PORTS-1:0];
      end
      entry.pf_valid     = pf_in_valid;
      entry.pf_ready     = pf_in_ready;
      entry.out_prefetch = out_prefetch;
      entry.pf_disable   = pf_disable;
      entry.pf_gen_busy  = pf_gen_busy;
      for (int p = 0; p < NUM_PORTS; p++) begin
        entry.pf_offer[p] = pf_in_req[p];
        entry.pf_issue[p] = pf_issue[p];
        entry.pf_drop[p]  = pf_drop[p];
      end
      history.push_back(entry);
      if (history.size() >= 2) begin
        model_step(history[0], history[1], history_base);
        void'(history.pop_front());
        history_base++;
      end
    end
  end

  // ==========================================================================
  // Slice side: responses
  // ==========================================================================
  // A read line is one or two beats; data carries slice, port, sequence and
  // beat so the port side can tell where each beat came from.
  typedef struct {
    int unsigned seq;
    int unsigned beats;
    bit          split;
  } line_t;

  line_t       rline_plan     [LANES] [$];
  int unsigned rline_beat     [LANES];
  int unsigned rseq           [LANES];
  int unsigned wack_plan      [LANES] [$];
  int unsigned wseq           [LANES];
  int unsigned rsp_gap_pct;
  int unsigned port_ready_pct;
  longint      rbeat_taken    [LANES] [$];
  longint      wack_taken     [LANES] [$];

  function automatic logic [DATA_W-1:0] beat_data(int unsigned lane, int unsigned seq,
                                                  int unsigned beat);
    logic [DATA_W-1:0] d;
    d          = '0;
    d[31:0]    = lane;
    d[63:32]   = seq;
    d[95:64]   = beat;
    d[255:224] = lane * 32'h9E37_79B9 ^ seq * 32'h85EB_CA6B ^ beat;
    return d;
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (reset_req) begin
        lane_rvalid[l] <= 1'b0;
        lane_wvalid[l] <= 1'b0;
        rline_beat[l] = 0;
        rline_plan[l].delete();
        wack_plan[l].delete();
        rbeat_taken[l].delete();
        wack_taken[l].delete();
      end else begin
        // Read data
        if (lane_rvalid[l] && lane_rready[l]) begin
          rbeat_taken[l].push_back(cycle);
          rline_beat[l]++;
          if (rline_beat[l] == rline_plan[l][0].beats) begin
            void'(rline_plan[l].pop_front());
            rline_beat[l] = 0;
          end
        end
        if (lane_rvalid[l] && !lane_rready[l]) begin
          lane_rvalid[l] <= 1'b1;
        end else if (rline_plan[l].size() != 0 && (rline_beat[l] == 0 ? $urandom_range(
                99
            ) >= rsp_gap_pct : !rline_plan[l][0].split || $urandom_range(
                3
            ) == 0)) begin
          lane_rvalid[l]     <= 1'b1;
          lane_rbeat[l].port <= PORT_W'(l % NUM_PORTS);
          lane_rbeat[l].tag  <= ROB_W'(rline_plan[l][0].seq);
          lane_rbeat[l].beat <= 1'(rline_beat[l]);
          lane_rbeat[l].last <= (rline_beat[l] + 1 == rline_plan[l][0].beats);
          lane_rbeat[l].resp <= mnd_resp_e'(rline_plan[l][0].seq % 4);
          lane_rbeat[l].data <= beat_data(l, rline_plan[l][0].seq, rline_beat[l]);
        end else begin
          lane_rvalid[l] <= 1'b0;
        end

        // Write acknowledgements
        if (lane_wvalid[l] && lane_wready[l]) begin
          wack_taken[l].push_back(cycle);
          void'(wack_plan[l].pop_front());
        end
        if (lane_wvalid[l] && !lane_wready[l]) begin
          lane_wvalid[l] <= 1'b1;
        end else if (wack_plan[l].size() != 0 && $urandom_range(99) >= rsp_gap_pct) begin
          lane_wvalid[l]    <= 1'b1;
          lane_wack[l].port <= PORT_W'(l % NUM_PORTS);
          lane_wack[l].tag  <= ROB_W'(wack_plan[l][0]);
          lane_wack[l].resp <= mnd_resp_e'((wack_plan[l][0] >> ROB_W) % 4);
        end else begin
          lane_wvalid[l] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Port side: response checks
  // ==========================================================================
  int unsigned expect_rseq    [    LANES];
  int unsigned expect_rbeat   [    LANES];
  int unsigned expect_wseq    [    LANES];
  bit          rvalid_prev    [NUM_PORTS];
  bit          rtaken_prev    [NUM_PORTS];
  bit          wvalid_prev    [NUM_PORTS];
  bit          wtaken_prev    [NUM_PORTS];
  int unsigned rbeat_waited   [    LANES];
  int unsigned wack_waited    [    LANES];
  int unsigned rbeats_checked;
  int unsigned interleaved;
  int unsigned open_lane      [NUM_PORTS];
  bit          line_open      [NUM_PORTS];
  int unsigned wacks_checked;

  function automatic void check_port_rdata(int unsigned p);
    mnd_rdata_t  b;
    int unsigned lane;
    int unsigned s;
    b    = p_rbeat[p];
    lane = b.data[31:0];
    s    = lane / NUM_PORTS;
    if (lane >= LANES || lane % NUM_PORTS != p) begin
      fail($sformatf("port %0d got a beat of lane %0d", p, lane));
      return;
    end
    if (b.data !== beat_data(
            lane, expect_rseq[lane], expect_rbeat[lane]
        ) || b.beat !== 1'(expect_rbeat[lane])) begin
      fail($sformatf("port %0d: slice %0d beat out of order or corrupt", p, s));
    end
    // Beats are arbitrated one at a time: every other slice with a beat
    // waiting has waited one more beat
    if (rbeat_waited[lane] > NUM_SLICES - 1) begin
      fail($sformatf("port %0d: slice %0d waited %0d beats", p, s, rbeat_waited[lane]));
    end
    rbeat_waited[lane] = 0;
    for (int o = 0; o < NUM_SLICES; o++) begin
      int unsigned other;
      other = o * NUM_PORTS + p;
      if (o != s && lane_rvalid[other]) rbeat_waited[other]++;
    end
    // A split line must not hold the port against the other slices
    if (line_open[p] && open_lane[p] != lane) interleaved++;
    if (!b.last) begin
      line_open[p] = 1'b1;
      open_lane[p] = lane;
    end else if (open_lane[p] == lane) begin
      line_open[p] = 1'b0;
    end
    if (b.last) begin
      expect_rseq[lane]++;
      expect_rbeat[lane] = 0;
    end else begin
      expect_rbeat[lane]++;
    end
    rbeats_checked++;
  endfunction

  function automatic void check_port_wack(int unsigned p);
    mnd_wack_t   a;
    int unsigned lane;
    int unsigned s;
    a    = p_wack[p];
    lane = int'(a.tag % 8) * NUM_PORTS + p;
    s    = a.tag % 8;
    if (a.port !== PORT_W'(p) || s >= NUM_SLICES) begin
      fail($sformatf("port %0d got an ack for port %0d", p, a.port));
      return;
    end
    if (a.tag !== ROB_W'(expect_wseq[lane]) ||
        a.resp !== mnd_resp_e'((expect_wseq[lane] >> ROB_W) % 4)) begin
      fail($sformatf("port %0d: ack of slice %0d out of order or corrupt", p, s));
    end
    if (wack_waited[lane] > NUM_SLICES - 1) begin
      fail($sformatf("port %0d: slice %0d ack waited %0d acks", p, s, wack_waited[lane]));
    end
    wack_waited[lane] = 0;
    for (int o = 0; o < NUM_SLICES; o++) begin
      int unsigned other;
      other = o * NUM_PORTS + p;
      if (o != s && lane_wvalid[other]) wack_waited[other]++;
    end
    expect_wseq[lane] += 8;
    wacks_checked++;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (reset_req) begin
        p_rready[p] <= 1'b0;
        p_wready[p] <= 1'b0;
        rvalid_prev[p] = 1'b0;
        rtaken_prev[p] = 1'b0;
        wvalid_prev[p] = 1'b0;
        wtaken_prev[p] = 1'b0;
      end else begin
        // A beat shows at the port one cycle after it wins the arbiter. It
        // may have waited in its lane's skid register since its slice
        // handshake, but it never shows before it.
        if (p_rvalid[p] && (!rvalid_prev[p] || rtaken_prev[p])) begin
          int unsigned lane;
          lane = p_rbeat[p].data[31:0];
          if (lane < LANES) begin
            if (rbeat_taken[lane].size() == 0) begin
              fail($sformatf("port %0d beat of lane %0d never taken at the slice", p, lane));
            end else if (rbeat_taken[lane].pop_front() > cycle - 1) begin
              fail($sformatf("port %0d beat of lane %0d before its handshake", p, lane));
            end
          end
        end
        if (p_wvalid[p] && (!wvalid_prev[p] || wtaken_prev[p])) begin
          int unsigned lane;
          lane = int'(p_wack[p].tag % 8) * NUM_PORTS + p;
          if (lane < LANES) begin
            if (wack_taken[lane].size() == 0) begin
              fail($sformatf("port %0d ack of lane %0d never taken at the slice", p, lane));
            end else if (wack_taken[lane].pop_front() > cycle - 1) begin
              fail($sformatf("port %0d ack of lane %0d before its handshake", p, lane));
            end
          end
        end
        rvalid_prev[p] = p_rvalid[p];
        rtaken_prev[p] = p_rvalid[p] && p_rready[p];
        wvalid_prev[p] = p_wvalid[p];
        wtaken_prev[p] = p_wvalid[p] && p_wready[p];
        if (p_rvalid[p] && p_rready[p]) check_port_rdata(p);
        if (p_wvalid[p] && p_wready[p]) check_port_wack(p);
        p_rready[p] <= ($urandom_range(99) < port_ready_pct);
        p_wready[p] <= ($urandom_range(99) < port_ready_pct);
      end
    end
  end

  // ==========================================================================
  // Prefetch events
  // ==========================================================================
  // Every prefetch the router takes is counted once as issued, and it then
  // reaches a slice or is dropped for its region or its wait. The cycles of
  // the issue and time-out events are kept for the wait limit phase.
  int unsigned evt_issue         [NUM_PORTS];
  int unsigned evt_drop          [NUM_PORTS];
  int unsigned evt_region        [NUM_PORTS];
  int unsigned evt_timeout       [NUM_PORTS];
  longint      issue_at          [NUM_PORTS] [$];
  longint      timeout_at        [NUM_PORTS] [$];
  int unsigned drop_total;
  int unsigned timeout_total;
  bit          pf_disable_toggle;

  always @(posedge clk) begin
    if (rst_n && !reset_req) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pf_issue[p].valid === 1'b1) begin
          evt_issue[p]++;
          issue_at[p].push_back(cycle);
        end
        if (pf_drop[p].valid === 1'b1) begin
          evt_drop[p]++;
          if (pf_drop[p].reason == PF_DROP_TIMEOUT) begin
            evt_timeout[p]++;
            timeout_total++;
            timeout_at[p].push_back(cycle);
          end else begin
            evt_region[p]++;
            drop_total++;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (pf_disable_toggle && $urandom_range(15) == 0) pf_disable <= NUM_REGIONS'($urandom());
  end

  function automatic void clear_pf_counts();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pf_sent[p]     = 0;
      evt_issue[p]   = 0;
      evt_drop[p]    = 0;
      evt_region[p]  = 0;
      evt_timeout[p] = 0;
      issue_at[p].delete();
      timeout_at[p].delete();
      for (int s = 0; s < NUM_SLICES; s++) pf_delivered[s][p] = 0;
    end
  endfunction

  function automatic void check_pf_accounts(string name);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned reached;
      reached = 0;
      for (int s = 0; s < NUM_SLICES; s++) reached += pf_delivered[s][p];
      if (evt_issue[p] != pf_sent[p]) begin
        fail($sformatf(
             "%s: port %0d handed over %0d prefetches, %0d issue events",
             name,
             p,
             pf_sent[p],
             evt_issue[p]
             ));
      end
      if (evt_issue[p] != reached + evt_drop[p]) begin
        fail($sformatf(
             "%s: port %0d issued %0d prefetches, %0d reached a slice, %0d dropped",
             name,
             p,
             evt_issue[p],
             reached,
             evt_drop[p]
             ));
      end
    end
  endfunction

  // ==========================================================================
  // Phase control
  // ==========================================================================
  // The model's stages show the last logged cycle, so a request taken in
  // that cycle is not in them yet
  function automatic bit requests_idle();
    if (history.size() != 0 && (history[$].valid != '0 || history[$].pf_valid != '0)) return 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (in_plan[i].size() != 0 || in_valid[i] || stage_valid[i]) return 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pf_plan[p].size() != 0 || pf_in_valid[p] || pf_stage_valid[p] || pf_skid_valid[p])
        return 1'b0;
    end
    for (int s = 0; s < NUM_SLICES; s++) if (out_valid[s]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit responses_idle();
    for (int l = 0; l < LANES; l++) begin
      if (rline_plan[l].size() != 0 || wack_plan[l].size() != 0 || lane_rvalid[l] || lane_wvalid[l])
        return 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) if (p_rvalid[p] || p_wvalid[p]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_idle(string name);
    longint start;
    start = cycle;
    while (!requests_idle() || !responses_idle()) begin
      @(posedge clk);
      if (cycle - start > PHASE_TIMEOUT)
        $fatal(1, "%s: not idle after %0d cycles", name, PHASE_TIMEOUT);
    end
    repeat (4) @(posedge clk);

    // Every beat and ack the slices handed over has reached its port
    for (int l = 0; l < LANES; l++) begin
      if (rbeat_taken[l].size() != 0) begin
        fail($sformatf(
             "%s: %0d read beats of lane %0d never reached a port", name, rbeat_taken[l].size(), l
             ));
      end
      if (wack_taken[l].size() != 0) begin
        fail($sformatf(
             "%s: %0d acks of lane %0d never reached a port", name, wack_taken[l].size(), l));
      end
    end
    check_pf_accounts(name);
    $display("[%0d] %s done: %0d grants, %0d prefetches, %0d read beats, %0d acks", cycle, name,
             model_grants, pf_grants, rbeats_checked, wacks_checked);
  endtask

  task automatic clear_counts();
    for (int s = 0; s < NUM_SLICES; s++) begin
      delivered[s] = 0;
      for (int k = 0; k < NUM_SETS; k++) set_count[s][k] = 0;
    end
  endtask

  function automatic void clear_regions();
    for (int r = 0; r < NUM_REGIONS; r++) region[r] = '0;
  endfunction

  // Spread a stream over every input in turn
  task automatic send_stream(longint unsigned base, longint unsigned stride, int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      in_plan[k%NUM_INPUTS].push_back(make_request(k % NUM_INPUTS, base + k * stride));
    end
  endtask

  // ==========================================================================
  // Directed: hash distribution
  // ==========================================================================
  task automatic distribution_phase(string name, longint unsigned stride, bit uniform);
    int unsigned count;
    int unsigned expected;
    bit          stream_sets[NUM_SETS];
    count = NUM_SLICES * NUM_SETS;
    clear_counts();
    for (int k = 0; k < NUM_SETS; k++) stream_sets[k] = 1'b0;
    for (int unsigned k = 0; k < count; k++)
      stream_sets[int'(((64'h40_0000+k*stride))%NUM_SETS)] = 1'b1;
    send_stream(64'h40_0000, stride, count);
    wait_idle(name);
    expected = count / NUM_SLICES;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (uniform && delivered[s] != expected) begin
        fail($sformatf("%s: slice %0d got %0d lines, expected %0d", name, s, delivered[s], expected
             ));
      end
      for (int k = 0; k < NUM_SETS; k++) begin
        if (uniform && stream_sets[k] && set_count[s][k] == 0) begin
          fail($sformatf("%s: slice %0d never got set %0d", name, s, k));
          break;
        end
      end
    end
    // A stride that is not a power of two spreads as the fold allows; report it
    if (!uniform) begin
      string counts;
      counts = "";
      for (int s = 0; s < NUM_SLICES; s++) counts = {counts, $sformatf(" %0d", delivered[s])};
      $display("%s: lines per slice%s", name, counts);
    end
    if (stride == 1) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int k = 0; k < NUM_SETS; k++) begin
          if (set_count[s][k] != 1) begin
            fail($sformatf("%s: slice %0d set %0d got %0d lines", name, s, k, set_count[s][k]));
            break;
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Directed: regions
  // ==========================================================================
  task automatic region_phase();
    longint unsigned page;
    longint unsigned lines        [        $];
    int unsigned     expected_drop[NUM_PORTS];
    clear_regions();

    // With no region set, every bit of PF_DISABLE set refuses nothing
    @(negedge clk);
    pf_disable = '1;
    for (int k = 0; k < 8 * NUM_PORTS; k++) begin
      pf_plan[k%NUM_PORTS].push_back(make_prefetch(k % NUM_PORTS, {$urandom(), $urandom()}));
    end
    wait_idle("prefetches in no region");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (evt_region[p] != 0)
        fail($sformatf("port %0d: %0d prefetches in no region dropped", p, evt_region[p]));
    end
    clear_pf_counts();

    @(negedge clk);
    // Region 2 hashed over pages 100..199 hides region 5 pinned over 150..300
    region[2] = '{enable: 1'b1, pinned: 1'b0, slice: '0, base: 100, limit: 199};
    region[5] = '{
        enable: 1'b1,
        pinned: 1'b1,
        slice: SLICE_W'(NUM_SLICES - 1),
        base: 150,
        limit: 300
    };
    // Region 1, disabled, would pin everything to slice 0
    region[1] = '{enable: 1'b0, pinned: 1'b1, slice: '0, base: 0, limit: '1};
    // Region 7 pins one page
    region[7] = '{
        enable: 1'b1,
        pinned: 1'b1,
        slice: SLICE_W'(NUM_SLICES / 2),
        base: 400,
        limit: 400
    };
    foreach (region[r]) begin
      if (region[r].enable) begin
        for (int d = -1; d <= 1; d++) begin
          lines.push_back(((region[r].base + d) << 6) + $urandom_range(63));
          lines.push_back(((region[r].limit + d) << 6) + $urandom_range(63));
        end
      end
    end
    for (page = 90; page < 420; page++) lines.push_back((page << 6) + $urandom_range(63));
    foreach (lines[k]) in_plan[k%NUM_INPUTS].push_back(make_request(k % NUM_INPUTS, lines[k]));

    // Region 5 refuses prefetches but lies under region 2 on pages 150 to
    // 199, region 7 refuses its page, and the bit of disabled region 1 has
    // no effect
    pf_disable = '0;
    pf_disable[1] = 1'b1;
    pf_disable[5] = 1'b1;
    pf_disable[7] = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) expected_drop[p] = 0;
    foreach (lines[k]) begin
      int          r;
      int unsigned p;
      mnd_req_t    prefetch;
      p        = k % NUM_PORTS;
      prefetch = make_prefetch(p, lines[k]);
      r        = model_region(prefetch.line);
      if (r >= 0 && pf_disable[r]) expected_drop[p]++;
      pf_plan[p].push_back(prefetch);
    end
    wait_idle("regions, directed");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (evt_region[p] != expected_drop[p]) begin
        fail($sformatf(
             "port %0d: %0d region drops, expected %0d", p, evt_region[p], expected_drop[p]));
      end
    end

    // Random overlapping regions
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      for (int r = 0; r < NUM_REGIONS; r++) begin
        page             = $urandom_range(2000);
        region[r].enable = ($urandom_range(3) != 0);
        region[r].pinned = ($urandom_range(2) != 0);
        region[r].slice  = SLICE_W'($urandom_range(NUM_SLICES - 1));
        region[r].base   = page;
        region[r].limit  = page + $urandom_range(400);
      end
      for (int k = 0; k < 600; k++) begin
        in_plan[k%NUM_INPUTS].push_back(
            make_request(k % NUM_INPUTS, ($urandom_range(2600) << 6) + $urandom_range(63)));
      end
      for (int k = 0; k < 300; k++) begin
        pf_plan[k%NUM_PORTS].push_back(
            make_prefetch(k % NUM_PORTS, ($urandom_range(2600) << 6) + $urandom_range(63)));
      end
      pf_disable_toggle = 1'b1;
      wait_idle("regions, random");
      pf_disable_toggle = 1'b0;
    end
    @(negedge clk);
    pf_disable = '0;
    clear_regions();
  endtask

  // ==========================================================================
  // Directed: credits after reset
  // ==========================================================================
  task automatic credit_phase();
    longint unsigned line;
    int unsigned     sent;
    // One slice at a time, so no input stage waits on another slice's credits
    for (int s = 0; s < NUM_SLICES; s++) begin
      @(negedge clk);
      credit_hold = 1'b1;
      clear_counts();
      sent = 0;
      line = 64'h1000;
      while (sent < 2 * SLICE_QUEUE_DEPTH) begin
        if (model_hash(line) == s) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            int i;
            i = int'(sent % NUM_PORTS) * NUM_CLASSES + c;
            in_plan[i].push_back(make_request(i, line));
          end
          sent++;
        end
        line++;
      end
      repeat (100) @(posedge clk);
      if (delivered[s] != NUM_CLASSES * SLICE_QUEUE_DEPTH) begin
        fail($sformatf(
             "slice %0d took %0d requests on %0d credits",
             s,
             delivered[s],
             NUM_CLASSES * SLICE_QUEUE_DEPTH
             ));
      end
      credit_hold = 1'b0;
      wait_idle($sformatf("credits of slice %0d", s));
    end
  endtask

  // ==========================================================================
  // Directed: prefetch credits and priority
  // ==========================================================================
  function automatic longint unsigned line_of_slice(int unsigned s, longint unsigned from);
    longint unsigned line;
    line = from;
    while (model_slice(line) != s) line++;
    return line;
  endfunction

  // Every prefetch entry of the slices is free again
  task automatic wait_pf_credits();
    bit held;
    do begin
      @(posedge clk);
      held = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int p = 0; p < NUM_PORTS; p++) if (pf_held[s][p] != 0) held = 1'b1;
      end
    end while (held);
    repeat (4) @(posedge clk);
  endtask

  // With no credit returned, each port gets exactly one prefetch into each
  // slice. Each port's prefetches visit every slice in turn, so none waits
  // behind a prefetch of the same port for another slice until all slices
  // hold one.
  task automatic pf_credit_phase();
    longint unsigned line;
    wait_pf_credits();
    @(negedge clk);
    pf_credit_hold = 1'b1;
    clear_pf_counts();
    line = 64'h2000;
    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        line = line_of_slice(s, line + 1);
        for (int p = 0; p < NUM_PORTS; p++) pf_plan[p].push_back(make_prefetch(p, line));
      end
    end
    // Credits are held for less than the wait limit, so no prefetch times out
    repeat (PF_FIFO_TIMEOUT / 2) @(posedge clk);
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pf_delivered[s][p] != 1) begin
          fail($sformatf(
               "slice %0d took %0d prefetches of port %0d on one credit", s, pf_delivered[s][p], p
               ));
        end
      end
    end
    pf_credit_hold = 1'b0;
    wait_idle("prefetch credits");
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pf_delivered[s][p] != 3) begin
          fail($sformatf("slice %0d took %0d of 3 prefetches of port %0d", s, pf_delivered[s][p], p
               ));
        end
      end
    end
  endtask

  // Demand inputs that hold no credit do not hold prefetches back, and
  // credited demand always goes first
  task automatic pf_priority_phase(int unsigned s);
    longint unsigned line;
    int unsigned     delay_max;
    wait_pf_credits();
    @(negedge clk);
    credit_hold = 1'b1;
    clear_counts();
    clear_pf_counts();
    line = 64'h3000;
    for (int k = 0; k < 2 * SLICE_QUEUE_DEPTH; k++) begin
      line = line_of_slice(s, line + 1);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int i;
        i = int'(k % NUM_PORTS) * NUM_CLASSES + c;
        in_plan[i].push_back(make_request(i, line));
      end
    end
    repeat (20) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        line = line_of_slice(s, line + 1);
        pf_plan[p].push_back(make_prefetch(p, line));
      end
    end
    repeat (100) @(posedge clk);
    if (delivered[s] != NUM_CLASSES * SLICE_QUEUE_DEPTH) begin
      fail($sformatf(
           "slice %0d took %0d requests on %0d credits",
           s,
           delivered[s],
           NUM_CLASSES * SLICE_QUEUE_DEPTH
           ));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pf_delivered[s][p] != 2) begin
        fail($sformatf(
             "slice %0d took %0d of 2 prefetches of port %0d beside uncredited demand",
             s,
             pf_delivered[s][p],
             p
             ));
      end
    end
    credit_hold = 1'b0;
    wait_idle($sformatf("prefetches of slice %0d beside uncredited demand", s));

    // Credits return faster than one class uses them, so a credited demand
    // input targets the slice until the last demand request is sent. The
    // demand ends before the prefetches reach their wait limit.
    delay_max        = credit_delay_max;
    credit_delay_max = 0;
    in_gap_pct       = 0;
    pf_gap_pct       = 0;
    first_pf_at[s]   = -1;
    @(negedge clk);
    for (int k = 0; k < (PF_FIFO_TIMEOUT - 16) / NUM_INPUTS; k++) begin
      line = line_of_slice(s, line + 1);
      for (int i = 0; i < NUM_INPUTS; i++) in_plan[i].push_back(make_request(i, line));
    end
    for (int k = 0; k < 4; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        line = line_of_slice(s, line + 1);
        pf_plan[p].push_back(make_prefetch(p, line));
      end
    end
    wait_idle($sformatf("prefetches of slice %0d behind demand", s));
    if (first_pf_at[s] <= last_demand_at[s]) begin
      fail($sformatf(
           "slice %0d got a prefetch in cycle %0d, before its last demand in %0d",
           s,
           first_pf_at[s],
           last_demand_at[s]
           ));
    end
    credit_delay_max = delay_max;
  endtask

  // ==========================================================================
  // Directed: prefetch wait limit
  // ==========================================================================
  // Credited demand for slice s from every input, one grant a cycle
  task automatic demand_burst(int unsigned s, int unsigned count, inout longint unsigned line);
    for (int k = 0; k < count; k++) begin
      line = line_of_slice(s, line + 1);
      in_plan[k%NUM_INPUTS].push_back(make_request(k % NUM_INPUTS, line));
    end
  endtask

  // Demand keeps slice s busy well past the wait limit. Each port's first
  // prefetch takes the stage and its second the skid in the next cycle, and
  // both are dropped when their own waits reach the limit. The third takes
  // the stage as the second leaves and is sent once the demand ends.
  task automatic pf_timeout_phase(int unsigned s);
    longint unsigned line;
    int unsigned     delay_max;
    int unsigned     at_limit_before;
    wait_pf_credits();
    delay_max        = credit_delay_max;
    credit_delay_max = 0;
    in_gap_pct       = 0;
    pf_gap_pct       = 0;
    line             = 64'h5000;
    @(negedge clk);
    clear_counts();
    clear_pf_counts();
    demand_burst(s, 2 * PF_FIFO_TIMEOUT - 8, line);
    repeat (8) @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        line = line_of_slice(s, line + 1);
        pf_plan[p].push_back(make_prefetch(p, line));
      end
    end
    wait_idle($sformatf("prefetch wait limit, slice %0d", s));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (evt_timeout[p] != 2 || pf_delivered[s][p] != 1) begin
        fail($sformatf(
             "port %0d: %0d prefetches timed out and %0d sent, expected 2 and 1",
             p,
             evt_timeout[p],
             pf_delivered[s][p]
             ));
        continue;
      end
      if (issue_at[p][1] != issue_at[p][0] + 1) begin
        fail($sformatf(
             "port %0d: second prefetch taken %0d cycles after the first",
             p,
             issue_at[p][1] - issue_at[p][0]
             ));
      end
      for (int k = 0; k < 2; k++) begin
        if (timeout_at[p][k] - issue_at[p][k] != PF_FIFO_TIMEOUT) begin
          fail($sformatf(
               "port %0d: prefetch %0d timed out %0d cycles after its handshake, expected %0d",
               p,
               k,
               timeout_at[p][k] - issue_at[p][k],
               PF_FIFO_TIMEOUT
               ));
        end
      end
    end

    // The demand ends one cycle later in each round, so in one round the
    // prefetches reach their limit in the first cycle without credited
    // demand, and one of them is sent in that cycle
    at_limit_before = pf_sent_at_limit;
    for (int count = PF_FIFO_TIMEOUT - 8; count <= PF_FIFO_TIMEOUT + 24; count++) begin
      wait_pf_credits();
      @(negedge clk);
      clear_pf_counts();
      demand_burst(s, count, line);
      repeat (8) @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        line = line_of_slice(s, line + 1);
        pf_plan[p].push_back(make_prefetch(p, line));
      end
      wait_idle($sformatf("prefetch wait limit, %0d demand requests", count));
    end
    if (pf_sent_at_limit == at_limit_before) begin
      fail("no prefetch was sent in the cycle its wait reached the limit");
    end
    credit_delay_max = delay_max;
  endtask

  // ==========================================================================
  // Directed: request latency
  // ==========================================================================
  task automatic latency_phase();
    int unsigned grants_before;
    for (int k = 0; k < 20; k++) begin
      int i;
      i             = $urandom_range(NUM_INPUTS - 1);
      grants_before = latency_min_count;
      in_plan[i].push_back(make_request(i, $urandom()));
      wait_idle("latency");
      if (latency_min_count != grants_before + 1) begin
        fail("an uncontended request did not reach its slice two cycles after its handshake");
      end
    end
    for (int k = 0; k < 20; k++) begin
      int unsigned p;
      p             = $urandom_range(NUM_PORTS - 1);
      grants_before = pf_latency_min_count;
      pf_plan[p].push_back(make_prefetch(p, {$urandom(), $urandom()}));
      wait_idle("prefetch latency");
      if (pf_latency_min_count != grants_before + 1) begin
        fail("an uncontended prefetch did not reach its slice two cycles after its handshake");
      end
    end
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task automatic response_load(int unsigned lines, int unsigned acks, bit split);
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < lines; k++) begin
        rline_plan[l].push_back('{seq: rseq[l], beats: $urandom_range(1, 2), split: split});
        rseq[l]++;
      end
      for (int k = 0; k < acks; k++) begin
        wack_plan[l].push_back((wseq[l] & ~32'h7) | (l / NUM_PORTS));
        wseq[l] += 8;
      end
    end
  endtask

  // Prefetches run beside the demand traffic. No region is set, so whatever
  // PF_DISABLE holds, none is dropped.
  task automatic random_phase(string name, int unsigned count);
    int unsigned drops_before;
    @(negedge clk);
    pf_disable   = NUM_REGIONS'($urandom());
    drops_before = drop_total;
    for (int k = 0; k < count; k++) begin
      int i;
      i = $urandom_range(NUM_INPUTS - 1);
      in_plan[i].push_back(make_request(i, {$urandom(), $urandom()}));
      if (k % 3 == 0) begin
        i = $urandom_range(NUM_PORTS - 1);
        pf_plan[i].push_back(make_prefetch(i, {$urandom(), $urandom()}));
      end
    end
    wait_idle(name);
    if (drop_total != drops_before) begin
      fail($sformatf(
           "%s: %0d prefetches dropped with no region set", name, drop_total - drops_before));
    end
    @(negedge clk);
    pf_disable = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    reset_req = 1'b1;
    repeat (4) @(negedge clk);
    for (int i = 0; i < NUM_INPUTS; i++) in_plan[i].delete();
    for (int p = 0; p < NUM_PORTS; p++) pf_plan[p].delete();
    clear_pf_counts();
    for (int l = 0; l < LANES; l++) begin
      expect_rseq[l]  = rseq[l];
      expect_rbeat[l] = 0;
      expect_wseq[l]  = wseq[l];
      rbeat_waited[l] = 0;
      wack_waited[l]  = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) line_open[p] = 1'b0;
    reset_req = 1'b0;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors            = 0;
    request_seq       = 0;
    model_grants      = 0;
    latency_sum       = 0;
    latency_min_count = 0;
    rbeats_checked    = 0;
    interleaved       = 0;
    for (int p = 0; p < NUM_PORTS; p++) line_open[p] = 1'b0;
    wacks_checked        = 0;
    in_gap_pct           = 0;
    rsp_gap_pct          = 0;
    port_ready_pct       = 100;
    credit_delay_max     = 0;
    credit_hold          = 1'b0;
    pf_gap_pct           = 0;
    pf_credit_hold       = 1'b0;
    pf_disable           = '0;
    pf_disable_toggle    = 1'b0;
    pf_seq               = 0;
    pf_grants            = 0;
    pf_latency_min_count = 0;
    pf_blocked           = 0;
    pf_beside_uncredited = 0;
    drop_total           = 0;
    timeout_total        = 0;
    pf_model_timeouts    = 0;
    pf_sent_at_limit     = 0;
    for (int k = 0; k < 4; k++) pf_gen_seen[k] = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      first_pf_at[s]    = -1;
      last_demand_at[s] = -1;
    end
    clear_pf_counts();
    reset_req = 1'b1;
    rst_n     = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      // Write ack tags hold the slice in their low three bits
      wseq[l]        = l / NUM_PORTS;
      rseq[l]        = 0;
      expect_rseq[l] = 0;
      expect_wseq[l] = wseq[l];
    end
    clear_regions();
    clear_counts();
    repeat (4) @(negedge clk);
    reset_req = 1'b0;
    @(posedge clk);

    latency_phase();

    credit_delay_max = 3;
    distribution_phase("hash, sequential", 1, 1'b1);
    for (int k = 1; k <= 12; k++) begin
      distribution_phase($sformatf("hash, stride %0d", 1 << k), 64'd1 << k, 1'b1);
    end
    distribution_phase("hash, stride 3", 3, 1'b0);
    distribution_phase("hash, stride 17", 17, 1'b0);
    distribution_phase("hash, stride 129", 129, 1'b0);

    region_phase();

    do_reset();
    credit_phase();
    pf_credit_phase();
    pf_priority_phase(0);
    pf_priority_phase(NUM_SLICES - 1);
    pf_timeout_phase(NUM_SLICES - 1);

    in_gap_pct       = 30;
    pf_gap_pct       = 30;
    credit_delay_max = 12;
    port_ready_pct   = 100;
    rsp_gap_pct      = 0;
    response_load(40, 40, 1'b0);
    random_phase("random, busy slices", 3000);

    in_gap_pct       = 60;
    pf_gap_pct       = 60;
    credit_delay_max = 40;
    port_ready_pct   = 50;
    rsp_gap_pct      = 40;
    response_load(30, 30, 1'b1);
    random_phase("random, backpressure", 3000);

    in_gap_pct       = 0;
    pf_gap_pct       = 0;
    credit_delay_max = 2;
    port_ready_pct   = 100;
    rsp_gap_pct      = 0;
    response_load(60, 60, 1'b0);
    random_phase("random, saturated", 4000);

    if (NUM_SLICES > 1 && interleaved == 0) begin
      fail("no beat of another slice went between the beats of a split line");
    end

    // The prefetch cases were all met
    if (pf_blocked == 0) fail("no prefetch waited behind a credited demand");
    if (pf_beside_uncredited == 0) fail("no prefetch went beside an uncredited demand");
    if (drop_total == 0) fail("no prefetch was dropped for its region");
    if (timeout_total == 0) fail("no prefetch was dropped for its wait");
    if (timeout_total != pf_model_timeouts) begin
      fail($sformatf(
           "%0d time-out events, %0d time-outs in the model", timeout_total, pf_model_timeouts));
    end
    for (int k = 1; k < 4; k++) begin
      if (pf_gen_seen[k] == 0) fail($sformatf("generations %b never held together", 2'(k)));
    end
    $display("prefetches: %0d sent, %0d sent at the wait limit, %0d dropped, %0d timed out",
             pf_grants, pf_sent_at_limit, drop_total, timeout_total);
    $display("prefetches: %0d behind demand, %0d beside uncredited demand", pf_blocked,
             pf_beside_uncredited);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
