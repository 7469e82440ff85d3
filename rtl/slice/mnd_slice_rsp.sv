// ============================================================================
// mnd_slice_rsp.sv : per-port read data and write ack queues
// ============================================================================

module mnd_slice_rsp
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = DEF_PORTS,
    parameter int unsigned HIT_DEPTH  = 8,
    parameter int unsigned MISS_DEPTH = 4,
    parameter int unsigned WACK_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    mnd_rsp_credit_if.rsp credit,

    // Producers
    mnd_rdata_if.dst hit_rdata,
    mnd_rdata_if.dst miss_rdata,
    mnd_wack_if.dst  wack_in,

    // Per-port outputs to the router
    mnd_rdata_if.src port_rdata[NUM_PORTS],
    mnd_wack_if.src  port_wack [NUM_PORTS]
);

  localparam int unsigned HIT_COUNT_W = $clog2(HIT_DEPTH + 1);
  localparam int unsigned MISS_COUNT_W = $clog2(MISS_DEPTH + 1);
  localparam int unsigned WACK_COUNT_W = $clog2(WACK_DEPTH + 1);
  localparam int unsigned READ_RES_W = $clog2(HIT_DEPTH + 1) + 2;
  localparam int unsigned WRITE_RES_W = $clog2(WACK_DEPTH + 1) + 2;
  localparam int unsigned LINE_RESERVE = BEATS;

  // Hit data is never refused: its space was reserved when the read issued.
  assign hit_rdata.ready = 1'b1;
  assign wack_in.ready   = 1'b1;

  logic [NUM_PORTS-1:0] miss_ready;

  always_comb begin
    miss_rdata.ready = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (miss_rdata.beat.port == PORT_W'(port)) begin
        miss_rdata.ready = miss_ready[port];
      end
    end
  end

  logic [MAX_PORTS-1:0] read_space;
  logic [MAX_PORTS-1:0] write_space;

  assign credit.rd_space = read_space;
  assign credit.wr_space = write_space;

  if (NUM_PORTS < MAX_PORTS) begin : g_unused_ports
    assign read_space[MAX_PORTS-1:NUM_PORTS]  = '0;
    assign write_space[MAX_PORTS-1:NUM_PORTS] = '0;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    // ========================================================================
    // Read data queues
    // ========================================================================
    logic                          hit_arrive;
    logic                          hit_push;
    logic                          hit_pop_valid;
    logic                          hit_pop;
    mnd_rdata_t                    hit_head;
    logic       [ HIT_COUNT_W-1:0] hit_count;
    logic                          hit_empty;
    logic                          hit_bypass;
    logic                          hit_room;

    logic                          miss_arrive;
    logic                          miss_push;
    logic                          miss_pop_valid;
    logic                          miss_pop;
    mnd_rdata_t                    miss_head;
    logic       [MISS_COUNT_W-1:0] miss_count;
    logic                          miss_empty;
    logic                          miss_bypass;

    assign hit_arrive = hit_rdata.valid & (hit_rdata.beat.port == PORT_W'(port));
    assign miss_arrive = miss_rdata.valid & miss_rdata.ready &
        (miss_rdata.beat.port == PORT_W'(port));

    /* verilator lint_off PINCONNECTEMPTY */
    // Space for hit data is reserved, so the push side needs no ready.
    mnd_fifo #(
        .WIDTH($bits(mnd_rdata_t)),
        .DEPTH(HIT_DEPTH)
    ) u_hit_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(hit_push),
        .push_ready(hit_room),
        .push_data (hit_rdata.beat),
        .pop_valid (hit_pop_valid),
        .pop_ready (hit_pop),
        .pop_data  (hit_head),
        .count     (hit_count),
        .empty     (hit_empty),
        .full      ()
    );

    mnd_fifo #(
        .WIDTH($bits(mnd_rdata_t)),
        .DEPTH(MISS_DEPTH)
    ) u_miss_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(miss_push),
        .push_ready(miss_ready[port]),
        .push_data (miss_rdata.beat),
        .pop_valid (miss_pop_valid),
        .pop_ready (miss_pop),
        .pop_data  (miss_head),
        .count     (miss_count),
        .empty     (miss_empty),
        .full      ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // ========================================================================
    // Output choice
    // ========================================================================
    // A beat arriving at an empty queue goes straight out. Lines alternate
    // between the two queues, and a line holds the output until its last beat.
    logic       hit_available;
    logic       miss_line_ready;
    logic       miss_available;
    logic       select_miss;
    logic       out_fire;
    logic       lock_q;
    logic       lock_miss_q;
    logic       offer_q;
    logic       offer_miss_q;
    logic       turn_miss_q;
    mnd_rdata_t out_beat;

    // The router keeps the port with this slice from the first beat of a
    // line to its last. A missed line therefore starts only once its last
    // beat is queued or arriving, so that it never waits behind another port
    // in the MSHR file. Beats of one line reach the queue back to back.
    assign miss_line_ready = miss_head.last | (miss_count > MISS_COUNT_W'(1)) |
        (miss_arrive & miss_rdata.beat.last);

    assign hit_available = hit_pop_valid | (hit_empty & hit_arrive);
    assign miss_available = (miss_pop_valid & miss_line_ready) |
        (miss_empty & miss_arrive & miss_rdata.beat.last);

    // An offered beat stays offered until it is taken
    always_comb begin
      if (lock_q) begin
        select_miss = lock_miss_q;
      end else if (offer_q) begin
        select_miss = offer_miss_q;
      end else begin
        select_miss = miss_available & (~hit_available | turn_miss_q);
      end
    end

    assign out_beat = select_miss ? (miss_pop_valid ? miss_head : miss_rdata.beat) :
                                    (hit_pop_valid ? hit_head : hit_rdata.beat);

    assign port_rdata[port].valid = select_miss ? miss_available : hit_available;
    assign port_rdata[port].beat = out_beat;

    assign out_fire = port_rdata[port].valid & port_rdata[port].ready;
    assign hit_pop = out_fire & ~select_miss & hit_pop_valid;
    assign hit_bypass = out_fire & ~select_miss & ~hit_pop_valid;
    assign miss_pop = out_fire & select_miss & miss_pop_valid;
    assign miss_bypass = out_fire & select_miss & ~miss_pop_valid;
    assign hit_push = hit_arrive & ~hit_bypass;
    assign miss_push = miss_arrive & ~miss_bypass;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lock_q      <= 1'b0;
        lock_miss_q <= 1'b0;
        turn_miss_q <= 1'b0;
      end else if (out_fire) begin
        lock_q      <= ~out_beat.last;
        lock_miss_q <= select_miss;
        if (out_beat.last) begin
          turn_miss_q <= ~select_miss;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        offer_q      <= 1'b0;
        offer_miss_q <= 1'b0;
      end else begin
        offer_q      <= port_rdata[port].valid & ~port_rdata[port].ready;
        offer_miss_q <= select_miss;
      end
    end

    // ========================================================================
    // Read reservations
    // ========================================================================
    // A read reserves two beats at issue. The reservation turns into queue
    // occupancy with the line's last hit beat, or is given back on a miss.
    logic [READ_RES_W-1:0] read_reserved_q;
    logic                  read_take;
    logic                  read_give;
    logic                  read_used;

    assign read_take = credit.take_valid & credit.take_read & (credit.take_port == PORT_W'(port));
    assign read_give = credit.give_valid & credit.give_read & (credit.give_port == PORT_W'(port));
    assign read_used = hit_arrive & hit_rdata.beat.last;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_reserved_q <= '0;
      end else begin
        read_reserved_q <= read_reserved_q + (read_take ? READ_RES_W'(LINE_RESERVE) : '0) -
            (read_give ? READ_RES_W'(LINE_RESERVE) : '0) -
            (read_used ? READ_RES_W'(LINE_RESERVE) : '0);
      end
    end

    // Space is registered from the next reservation and queue count, so the
    // scheduler's issue choice starts from a flop. The take of this cycle
    // arrives late and only selects between two precomputed answers.
    logic [READ_RES_W-1:0] read_held_next;
    logic                  read_space_q;

    assign read_held_next = read_reserved_q + READ_RES_W'(hit_count) -
        (read_give ? READ_RES_W'(LINE_RESERVE) : '0) -
        (read_used ? READ_RES_W'(LINE_RESERVE) : '0) +
        READ_RES_W'(hit_push & hit_room) - READ_RES_W'(hit_pop);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_space_q <= (LINE_RESERVE <= HIT_DEPTH);
      end else if (read_take) begin
        read_space_q <= (read_held_next + READ_RES_W'(2 * LINE_RESERVE)) <= READ_RES_W'(HIT_DEPTH);
      end else begin
        read_space_q <= (read_held_next + READ_RES_W'(LINE_RESERVE)) <= READ_RES_W'(HIT_DEPTH);
      end
    end

    assign read_space[port] = read_space_q;

    // ========================================================================
    // Write acknowledgements
    // ========================================================================
    logic                         wack_arrive;
    logic                         wack_push;
    logic                         wack_pop_valid;
    logic                         wack_pop;
    logic                         wack_bypass;
    mnd_wack_t                    wack_head;
    logic      [WACK_COUNT_W-1:0] wack_count;
    logic                         wack_empty;
    logic                         wack_room;
    logic      [ WRITE_RES_W-1:0] write_reserved_q;
    logic                         write_take;
    logic                         write_give;

    assign wack_arrive = wack_in.valid & (wack_in.ack.port == PORT_W'(port));

    /* verilator lint_off PINCONNECTEMPTY */
    mnd_fifo #(
        .WIDTH($bits(mnd_wack_t)),
        .DEPTH(WACK_DEPTH)
    ) u_wack_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(wack_push),
        .push_ready(wack_room),
        .push_data (wack_in.ack),
        .pop_valid (wack_pop_valid),
        .pop_ready (wack_pop),
        .pop_data  (wack_head),
        .count     (wack_count),
        .empty     (wack_empty),
        .full      ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign port_wack[port].valid = wack_pop_valid | (wack_empty & wack_arrive);
    assign port_wack[port].ack = wack_pop_valid ? wack_head : wack_in.ack;
    assign wack_pop = wack_pop_valid & port_wack[port].ready;
    assign wack_bypass = ~wack_pop_valid & wack_arrive & port_wack[port].ready;
    assign wack_push = wack_arrive & ~wack_bypass;

    assign write_take = credit.take_valid & ~credit.take_read & (credit.take_port == PORT_W'(port));
    assign write_give = credit.give_valid & ~credit.give_read & (credit.give_port == PORT_W'(port));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_reserved_q <= '0;
      end else begin
        write_reserved_q <= write_reserved_q + WRITE_RES_W'(write_take) -
            WRITE_RES_W'(write_give) - WRITE_RES_W'(wack_arrive);
      end
    end

    // Registered like the read space
    logic [WRITE_RES_W-1:0] write_held_next;
    logic                   write_space_q;

    assign write_held_next = write_reserved_q + WRITE_RES_W'(wack_count) -
        WRITE_RES_W'(write_give) - WRITE_RES_W'(wack_arrive) +
        WRITE_RES_W'(wack_push & wack_room) - WRITE_RES_W'(wack_pop);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_space_q <= (WACK_DEPTH >= 1);
      end else if (write_take) begin
        write_space_q <= (write_held_next + WRITE_RES_W'(2)) <= WRITE_RES_W'(WACK_DEPTH);
      end else begin
        write_space_q <= (write_held_next + WRITE_RES_W'(1)) <= WRITE_RES_W'(WACK_DEPTH);
      end
    end

    assign write_space[port] = write_space_q;

  end

endmodule
