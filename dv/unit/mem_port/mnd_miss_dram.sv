// ============================================================================
// mnd_miss_dram.sv : AXI4 memory model with reordering and backpressure
// ============================================================================

module mnd_miss_dram
  import mnd_pkg::*;
  import mnd_miss_tb_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0,
    parameter int unsigned MEM_BITS   = 0
) (
    input logic clk,
    input logic rst_n,

    // Behaviour, changeable at any time
    input int unsigned ready_percent,
    input int unsigned response_percent,
    input int unsigned min_latency,
    input int unsigned max_latency,
    input bit          hold_writes,

    input  logic [ M_ID_W-1:0] awid,
    input  logic [ ADDR_W-1:0] awaddr,
    input  logic [  LEN_W-1:0] awlen,
    input  logic [ SIZE_W-1:0] awsize,
    input  logic [BURST_W-1:0] awburst,
    input  logic               awvalid,
    output logic               awready,
    input  logic [ DATA_W-1:0] wdata,
    input  logic [ STRB_W-1:0] wstrb,
    input  logic               wlast,
    input  logic               wvalid,
    output logic               wready,
    output logic [ M_ID_W-1:0] bid,
    output logic [        1:0] bresp,
    output logic               bvalid,
    input  logic               bready,
    input  logic [ M_ID_W-1:0] arid,
    input  logic [ ADDR_W-1:0] araddr,
    input  logic [  LEN_W-1:0] arlen,
    input  logic [ SIZE_W-1:0] arsize,
    input  logic [BURST_W-1:0] arburst,
    input  logic               arvalid,
    output logic               arready,
    output logic [ M_ID_W-1:0] rid,
    output logic [ DATA_W-1:0] rdata,
    output logic [        1:0] rresp,
    output logic               rlast,
    output logic               rvalid,
    input  logic               rready
);

  typedef struct {
    logic [M_ID_W-1:0] id;
    line_t             line;
    line_data_t        data;
    logic [1:0]        resp;
    longint unsigned   due;
    int unsigned       beat;
  } read_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    line_t             line;
  } address_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    line_t             line;
    line_data_t        data;
    line_be_t          be;
    longint unsigned   due;
  } write_t;

  read_t                        reads          [$];
  address_t                     write_addresses[$];
  logic            [DATA_W-1:0] write_beats    [$];
  logic            [STRB_W-1:0] write_strobes  [$];
  write_t                       writes         [$];
  longint unsigned              now;
  int                           read_current;

  // Counters for the testbench
  int unsigned                  reads_done;
  int unsigned                  writes_done;
  int unsigned                  interleaves;
  logic            [M_ID_W-1:0] last_rid;
  bit                           last_rlast;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic longint unsigned pick_due();
    return now + longint'($urandom_range(max_latency, min_latency));
  endfunction

  function automatic bit beat_held(read_t read);
    return read_beat_limit.exists(read.line) && read.beat >= read_beat_limit[read.line];
  endfunction

  function automatic bit own_line(line_t line);
    return mem_channel(line, MEM_BITS) == MEM_PORT_W'(PORT_INDEX);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      write_addresses.delete();
      write_beats.delete();
      write_strobes.delete();
      writes.delete();
      now <= 0;
      read_current = -1;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      reads_done  = 0;
      writes_done = 0;
      interleaves = 0;
      last_rlast  = 1'b1;
    end else begin
      now <= now + 1;

      // Read addresses
      if (arvalid && arready) begin
        read_t request;
        line_t line;
        line = araddr[ADDR_W-1:LINE_OFFSET_W];
        if (!own_line(line)) begin
          check_fail($sformatf("memory port %0d got a read of line %h", PORT_INDEX, line));
        end
        if (arlen != 1 || arsize != 5 || arburst != BURST_INCR ||
            araddr[LINE_OFFSET_W-1:0] != 0) begin
          check_fail($sformatf("memory port %0d: read %h is not a line burst", PORT_INDEX, araddr));
        end
        request.id   = arid;
        request.line = line;
        request.data = dram_read(line);
        request.resp = read_error_line(line) ? RESP_SLVERR : RESP_OKAY;
        request.due  = pick_due();
        request.beat = 0;
        reads.push_back(request);
      end

      // Read data: any due read may send its next beat, so bursts of
      // different IDs interleave
      if (rvalid && rready) begin
        if (rlast) begin
          reads.delete(read_current);
          reads_done++;
        end else begin
          reads[read_current].beat = 1;
        end
        if (last_rid != rid && !last_rlast) begin
          interleaves++;
        end
        last_rid   = rid;
        last_rlast = rlast;
        rvalid <= 1'b0;
      end
      if (!rvalid || rready) begin
        int ready_reads[$];
        ready_reads.delete();
        foreach (reads[index]) begin
          if (reads[index].due <= now && !beat_held(reads[index])) begin
            ready_reads.push_back(index);
          end
        end
        if (ready_reads.size() != 0 && chance(response_percent)) begin
          read_current = ready_reads[$urandom_range(ready_reads.size()-1)];
          rvalid <= 1'b1;
          rid    <= reads[read_current].id;
          rdata  <= reads[read_current].data[reads[read_current].beat*DATA_W+:DATA_W];
          rresp  <= reads[read_current].resp;
          rlast  <= (reads[read_current].beat == 1);
        end
      end

      // Write addresses and data, paired in order
      if (awvalid && awready) begin
        address_t address;
        address.id   = awid;
        address.line = awaddr[ADDR_W-1:LINE_OFFSET_W];
        if (!own_line(address.line)) begin
          check_fail($sformatf("memory port %0d got a write of line %h", PORT_INDEX, address.line));
        end
        if (awlen != 1 || awsize != 5 || awburst != BURST_INCR ||
            awaddr[LINE_OFFSET_W-1:0] != 0) begin
          check_fail($sformatf("memory port %0d: write %h is not a line burst", PORT_INDEX, awaddr
                     ));
        end
        write_addresses.push_back(address);
      end
      if (wvalid && wready) begin
        if (wlast != write_beats.size() % 2) begin
          check_fail($sformatf("memory port %0d: WLAST %b on the wrong beat", PORT_INDEX, wlast));
        end
        write_beats.push_back(wdata);
        write_strobes.push_back(wstrb);
      end
      if (write_addresses.size() != 0 && write_beats.size() >= 2) begin
        write_t   write;
        address_t address;
        address = write_addresses.pop_front();
        write.id = address.id;
        write.line = address.line;
        write.data = {write_beats[1], write_beats[0]};
        write.be = {write_strobes[1], write_strobes[0]};
        write.due = pick_due();
        void'(write_beats.pop_front());
        void'(write_beats.pop_front());
        void'(write_strobes.pop_front());
        void'(write_strobes.pop_front());
        writes.push_back(write);
      end

      // Write responses in any order; the write lands when its response is
      // offered. The testbench may hold every response back for a while.
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int ready_writes[$];
        ready_writes.delete();
        foreach (writes[index]) begin
          if (writes[index].due <= now) begin
            ready_writes.push_back(index);
          end
        end
        if (ready_writes.size() != 0 && !hold_writes && chance(response_percent)) begin
          int pick;
          pick = ready_writes[$urandom_range(ready_writes.size()-1)];
          dram_write(writes[pick].line, writes[pick].data, writes[pick].be);
          bvalid <= 1'b1;
          bid    <= writes[pick].id;
          bresp  <= write_error_line(writes[pick].line) ? RESP_SLVERR : RESP_OKAY;
          writes.delete(pick);
          writes_done++;
        end
      end

      awready <= chance(ready_percent);
      wready  <= chance(ready_percent);
      arready <= chance(ready_percent);
    end
  end

endmodule
