// ============================================================================
// mnd_mem_port.sv : AXI4 master for one memory channel
// ============================================================================

module mnd_mem_port
  import mnd_pkg::*;
#(
    parameter int unsigned NUM_SLICES  = DEF_SLICES,
    parameter int unsigned NUM_MSHRS   = DEF_MSHRS,
    parameter int unsigned WRITE_SLOTS = DEF_WSLOTS
) (
    input logic clk,
    input logic rst_n,

    mnd_mem_if.slave mem,

    // Dropped or corrected responses to the register file
    output mnd_mem_err_t err,

    // Write address
    output logic [ M_ID_W-1:0] m_awid,
    output logic [ ADDR_W-1:0] m_awaddr,
    output logic [  LEN_W-1:0] m_awlen,
    output logic [ SIZE_W-1:0] m_awsize,
    output logic [BURST_W-1:0] m_awburst,
    output logic               m_awlock,
    output logic [        3:0] m_awcache,
    output logic [        2:0] m_awprot,
    output logic [  QOS_W-1:0] m_awqos,
    output logic               m_awvalid,
    input  logic               m_awready,

    // Write data
    output logic [DATA_W-1:0] m_wdata,
    output logic [STRB_W-1:0] m_wstrb,
    output logic              m_wlast,
    output logic              m_wvalid,
    input  logic              m_wready,

    // Write response
    input  logic [M_ID_W-1:0] m_bid,
    input  logic [       1:0] m_bresp,
    input  logic              m_bvalid,
    output logic              m_bready,

    // Read address
    output logic [ M_ID_W-1:0] m_arid,
    output logic [ ADDR_W-1:0] m_araddr,
    output logic [  LEN_W-1:0] m_arlen,
    output logic [ SIZE_W-1:0] m_arsize,
    output logic [BURST_W-1:0] m_arburst,
    output logic               m_arlock,
    output logic [        3:0] m_arcache,
    output logic [        2:0] m_arprot,
    output logic [  QOS_W-1:0] m_arqos,
    output logic               m_arvalid,
    input  logic               m_arready,

    // Read data
    input  logic [M_ID_W-1:0] m_rid,
    input  logic [DATA_W-1:0] m_rdata,
    input  logic [       1:0] m_rresp,
    input  logic              m_rlast,
    input  logic              m_rvalid,
    output logic              m_rready
);

  // ==========================================================================
  // Fixed attributes
  // ==========================================================================
  // Every transfer is one whole line: two 32-byte beats, modifiable and
  // bufferable, unprivileged, secure, normal access.
  localparam logic [LEN_W-1:0] LINE_LEN = LEN_W'(BEATS - 1);
  localparam logic [SIZE_W-1:0] BEAT_SIZE = SIZE_W'($clog2(STRB_W));
  localparam logic [3:0] LINE_CACHE = 4'b0011;

  // ==========================================================================
  // Read address
  // ==========================================================================
  // The crossbar's address register drives the pins straight through. One
  // that ARREADY does not take is held in the skid register, and the ready
  // toward the crossbar is that register's empty flag.
  logic                      ar_skid_valid_q;
  mnd_mem_ar_t               ar_skid_q;
  logic        [SLICE_W-1:0] ar_skid_slice_q;
  mnd_mem_ar_t               ar_out;
  logic        [SLICE_W-1:0] ar_out_slice;

  assign mem.ar_ready = ~ar_skid_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_skid_valid_q <= 1'b0;
    end else if (!ar_skid_valid_q && mem.ar_valid && !m_arready) begin
      ar_skid_valid_q <= 1'b1;
    end else if (m_arready) begin
      ar_skid_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!ar_skid_valid_q && mem.ar_valid) begin
      ar_skid_q       <= mem.ar;
      ar_skid_slice_q <= mem.ar_slice;
    end
  end

  assign ar_out       = ar_skid_valid_q ? ar_skid_q : mem.ar;
  assign ar_out_slice = ar_skid_valid_q ? ar_skid_slice_q : mem.ar_slice;

  assign m_arvalid    = rst_n & (ar_skid_valid_q | mem.ar_valid);
  assign m_arid       = {ar_out_slice, MEM_ID_W'(ar_out.id)};
  assign m_araddr     = {ar_out.line, LINE_OFFSET_W'(0)};
  assign m_arlen      = LINE_LEN;
  assign m_arsize     = BEAT_SIZE;
  assign m_arburst    = BURST_INCR;
  assign m_arlock     = 1'b0;
  assign m_arcache    = LINE_CACHE;
  assign m_arprot     = 3'b000;
  assign m_arqos      = '0;

  // ==========================================================================
  // Write address and data
  // ==========================================================================
  // A line is held until both its AW and its two W beats have left. The
  // channels run independently. Lines wait in a queue of two, whose full
  // flag is the ready toward the crossbar, so the next line is at the head
  // in the cycle after the last one completes.
  localparam int unsigned LINE_DEPTH = 2;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    mnd_mem_aw_t        aw;
  } line_entry_t;

  logic                      line_valid;
  line_entry_t               line_head;
  mnd_mem_aw_t               line_aw;
  logic        [SLICE_W-1:0] line_slice;
  logic                      address_done_q;
  logic                      data_done_q;
  logic                      beat_q;
  logic                      address_fire;
  logic                      data_fire;
  logic                      address_sent;
  logic                      data_sent;
  logic                      line_finish;

  assign address_fire = m_awvalid & m_awready;
  assign data_fire    = m_wvalid & m_wready;
  assign address_sent = address_done_q | address_fire;
  assign data_sent    = data_done_q | (data_fire & beat_q);
  assign line_finish  = line_valid & address_sent & data_sent;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the handshakes of the queue are used.
  mnd_fifo #(
      .WIDTH($bits(line_entry_t)),
      .DEPTH(LINE_DEPTH)
  ) u_line_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mem.aw_valid),
      .push_ready(mem.aw_ready),
      .push_data ({mem.aw_slice, mem.aw}),
      .pop_valid (line_valid),
      .pop_ready (line_finish),
      .pop_data  (line_head),
      .count     (),
      .empty     (),
      .full      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign line_aw    = line_head.aw;
  assign line_slice = line_head.slice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_done_q <= 1'b0;
      data_done_q    <= 1'b0;
      beat_q         <= 1'b0;
    end else if (line_finish) begin
      address_done_q <= 1'b0;
      data_done_q    <= 1'b0;
      beat_q         <= 1'b0;
    end else begin
      if (address_fire) begin
        address_done_q <= 1'b1;
      end
      if (data_fire) begin
        if (beat_q) begin
          data_done_q <= 1'b1;
        end else begin
          beat_q <= 1'b1;
        end
      end
    end
  end

  assign m_awvalid = rst_n & line_valid & ~address_done_q;
  assign m_awid    = {line_slice, line_aw.id};
  assign m_awaddr  = {line_aw.line, LINE_OFFSET_W'(0)};
  assign m_awlen   = LINE_LEN;
  assign m_awsize  = BEAT_SIZE;
  assign m_awburst = BURST_INCR;
  assign m_awlock  = 1'b0;
  assign m_awcache = LINE_CACHE;
  assign m_awprot  = 3'b000;
  assign m_awqos   = '0;

  // A beat with no byte enabled is still sent, with WSTRB zero.
  assign m_wvalid  = rst_n & line_valid & ~data_done_q;
  assign m_wdata   = line_aw.data[beat_q*DATA_W+:DATA_W];
  assign m_wstrb   = line_aw.be[beat_q*STRB_W+:STRB_W];
  assign m_wlast   = beat_q;

  // ==========================================================================
  // Outstanding operations
  // ==========================================================================
  // One flag per read ID and per write ID, set by the address handshake at
  // the pins and looked up from the ID at the pins in the cycle a response
  // is accepted. A read also keeps the beat it expects next.
  typedef logic [NUM_SLICES-1:0][NUM_MSHRS-1:0] read_flags_t;
  typedef logic [NUM_SLICES-1:0][WRITE_SLOTS-1:0] write_flags_t;

  logic                       ar_fire;
  logic                       aw_fire;
  logic                       r_fire;
  logic                       b_fire;

  logic         [SLICE_W-1:0] ar_slice;
  logic         [ MSHR_W-1:0] ar_mshr;
  logic         [SLICE_W-1:0] aw_slice;
  logic         [WSLOT_W-1:0] aw_slot;
  logic         [SLICE_W-1:0] r_slice;
  logic         [ MSHR_W-1:0] r_mshr;
  logic                       r_pad;
  logic         [SLICE_W-1:0] b_slice;
  logic         [WSLOT_W-1:0] b_slot;

  read_flags_t                read_open_q;
  read_flags_t                read_second_q;
  write_flags_t               write_open_q;
  read_flags_t                read_start;
  read_flags_t                read_match;
  write_flags_t               write_start;
  write_flags_t               write_match;

  logic                       r_known;
  logic                       r_second;
  logic                       r_pass;
  logic                       r_error;
  logic                       b_known;
  logic                       b_pass;
  logic                       b_error;

  assign ar_fire  = m_arvalid & m_arready;
  assign aw_fire  = m_awvalid & m_awready;
  assign r_fire   = m_rvalid & m_rready;
  assign b_fire   = m_bvalid & m_bready;

  assign ar_slice = m_arid[M_ID_W-1-:SLICE_W];
  assign ar_mshr  = m_arid[MSHR_W-1:0];
  assign aw_slice = m_awid[M_ID_W-1-:SLICE_W];
  assign aw_slot  = m_awid[WSLOT_W-1:0];
  assign r_slice  = m_rid[M_ID_W-1-:SLICE_W];
  assign r_mshr   = m_rid[MSHR_W-1:0];
  assign r_pad    = |m_rid[MEM_ID_W-1:MSHR_W];
  assign b_slice  = m_bid[M_ID_W-1-:SLICE_W];
  assign b_slot   = m_bid[WSLOT_W-1:0];

  // ID decode
  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
        read_start[slice][entry] = ar_slice == SLICE_W'(slice) && ar_mshr == MSHR_W'(entry);
        read_match[slice][entry] = r_slice == SLICE_W'(slice) && r_mshr == MSHR_W'(entry);
      end
      for (int unsigned slot = 0; slot < WRITE_SLOTS; slot++) begin
        write_start[slice][slot] = aw_slice == SLICE_W'(slice) && aw_slot == WSLOT_W'(slot);
        write_match[slice][slot] = b_slice == SLICE_W'(slice) && b_slot == WSLOT_W'(slot);
      end
    end
  end

  // Lookup
  // A read ID with the bit between slice and MSHR set is never issued, so
  // it matches no flag.
  assign r_known  = ~r_pad & |(read_match & read_open_q);
  assign r_second = |(read_match & read_second_q);
  assign r_pass   = r_fire & r_known;
  assign r_error  = r_fire & (~r_known | (m_rlast != r_second));
  assign b_known  = |(write_match & write_open_q);
  assign b_pass   = b_fire & b_known;
  assign b_error  = b_fire & ~b_known;

  // Flag update
  // Each flag steps on its own value whenever a response names it, so the
  // update does not wait for the lookup. A flag that is not outstanding
  // stays clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q   <= '0;
      read_second_q <= '0;
      write_open_q  <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
          if (ar_fire && read_start[slice][entry]) begin
            read_open_q[slice][entry]   <= 1'b1;
            read_second_q[slice][entry] <= 1'b0;
          end else if (r_fire && !r_pad && read_match[slice][entry]) begin
            read_open_q[slice][entry] <= read_open_q[slice][entry] & ~read_second_q[slice][entry];
            read_second_q[slice][entry] <= read_open_q[slice][entry] & ~read_second_q[slice][entry];
          end
        end
        for (int unsigned slot = 0; slot < WRITE_SLOTS; slot++) begin
          if (aw_fire && write_start[slice][slot]) begin
            write_open_q[slice][slot] <= 1'b1;
          end else if (b_fire && write_match[slice][slot]) begin
            write_open_q[slice][slot] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Error report
  // ==========================================================================
  // The slice of an R error is reported ahead of that of a B error in the
  // same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '0;
    end else begin
      err.valid   <= r_error | b_error;
      err.several <= r_error & b_error;
      err.slice   <= r_error ? r_slice : b_slice;
    end
  end

  // ==========================================================================
  // Read data and write responses
  // ==========================================================================
  // Both are registered on entry. READY drops only while the register holds
  // a beat or response that the crossbar's lane does not take in that cycle,
  // which happens when the lane is full behind a slice that another memory
  // port delivers to. A response that matches no outstanding operation is
  // accepted and leaves the register empty.
  logic                   r_valid_q;
  // The bit between slice and MSHR is zero in every read passed on
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [M_ID_W-1:0] r_id_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [DATA_W-1:0] r_data_q;
  mnd_resp_e              r_resp_q;
  logic                   r_last_q;
  logic                   b_valid_q;
  logic      [M_ID_W-1:0] b_id_q;
  mnd_resp_e              b_resp_q;

  assign m_rready = rst_n & (~r_valid_q | mem.r_ready);
  assign m_bready = rst_n & (~b_valid_q | mem.b_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (r_pass) begin
        r_valid_q <= 1'b1;
      end else if (mem.r_ready) begin
        r_valid_q <= 1'b0;
      end
      if (b_pass) begin
        b_valid_q <= 1'b1;
      end else if (mem.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // The data registers load on every handshake, so their enable does not
  // wait for the lookup. LAST comes from the port's own count.
  always_ff @(posedge clk) begin
    if (r_fire) begin
      r_id_q   <= m_rid;
      r_data_q <= m_rdata;
      r_resp_q <= mnd_resp_e'(m_rresp);
      r_last_q <= r_second;
    end
    if (b_fire) begin
      b_id_q   <= m_bid;
      b_resp_q <= mnd_resp_e'(m_bresp);
    end
  end

  assign mem.r_valid = r_valid_q;
  assign mem.r_slice = r_id_q[M_ID_W-1-:SLICE_W];
  assign mem.r = mnd_mem_r_t'{
          id: r_id_q[MSHR_W-1:0],
          data: r_data_q,
          resp: r_resp_q,
          last: r_last_q
      };
  assign mem.b_valid = b_valid_q;
  assign mem.b_slice = b_id_q[M_ID_W-1-:SLICE_W];
  assign mem.b = mnd_mem_b_t'{id: b_id_q[WSLOT_W-1:0], resp: b_resp_q};

endmodule
