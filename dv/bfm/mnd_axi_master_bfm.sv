// ============================================================================
// mnd_axi_master_bfm.sv : AXI4 requester model for one port
// ============================================================================

module mnd_axi_master_bfm
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
#(
    parameter int PORT_INDEX = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic [ S_ID_W-1:0] awid,
    output logic [ ADDR_W-1:0] awaddr,
    output logic [  LEN_W-1:0] awlen,
    output logic [ SIZE_W-1:0] awsize,
    output logic [BURST_W-1:0] awburst,
    output logic               awlock,
    output logic [        3:0] awcache,
    output logic [        2:0] awprot,
    output logic [  QOS_W-1:0] awqos,
    output logic [ USER_W-1:0] awuser,
    output logic               awvalid,
    input  logic               awready,
    output logic [ DATA_W-1:0] wdata,
    output logic [ STRB_W-1:0] wstrb,
    output logic               wlast,
    output logic               wvalid,
    input  logic               wready,
    input  logic [ S_ID_W-1:0] bid,
    input  logic [        1:0] bresp,
    input  logic               bvalid,
    output logic               bready,
    output logic [ S_ID_W-1:0] arid,
    output logic [ ADDR_W-1:0] araddr,
    output logic [  LEN_W-1:0] arlen,
    output logic [ SIZE_W-1:0] arsize,
    output logic [BURST_W-1:0] arburst,
    output logic               arlock,
    output logic [        3:0] arcache,
    output logic [        2:0] arprot,
    output logic [  QOS_W-1:0] arqos,
    output logic [ USER_W-1:0] aruser,
    output logic               arvalid,
    input  logic               arready,
    input  logic [ S_ID_W-1:0] rid,
    input  logic [ DATA_W-1:0] rdata,
    input  logic [        1:0] rresp,
    input  logic               rlast,
    input  logic               rvalid,
    output logic               rready
);

  mnd_axi_master_state state;
  mnd_axi_txn          ar_current;
  mnd_axi_txn          aw_current;
  mnd_axi_txn          w_current;
  mnd_axi_txn          read_txn;
  mnd_axi_txn          write_txn;
  mnd_axi_txn          w_queue    [      $];
  mnd_axi_txn          read_wait  [NUM_IDS] [$];
  mnd_axi_txn          write_wait [NUM_IDS] [$];
  int unsigned         w_beat;
  int unsigned         ar_gap;
  int unsigned         aw_gap;
  longint              cycle;

  initial begin
    state = get_master(PORT_INDEX);
    cycle = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Reset: the requester is reset with the block
  // ==========================================================================

  task automatic drop_everything();
    if (ar_current != null) state.abort(ar_current);
    if (aw_current != null) state.abort(aw_current);
    foreach (state.ar_queue[i]) state.abort(state.ar_queue[i]);
    foreach (state.aw_queue[i]) state.abort(state.aw_queue[i]);
    for (int id = 0; id < NUM_IDS; id++) begin
      for (int i = 0; i < read_wait[id].size(); i++) state.abort(read_wait[id][i]);
      for (int i = 0; i < write_wait[id].size(); i++) state.abort(write_wait[id][i]);
      read_wait[id].delete();
      write_wait[id].delete();
    end
    state.ar_queue.delete();
    state.aw_queue.delete();
    w_queue.delete();
    ar_current = null;
    aw_current = null;
    w_current  = null;
    w_beat     = 0;
    ar_gap     = 0;
    aw_gap     = 0;
  endtask

  // ==========================================================================
  // AR channel
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      if (state.pending != 0) drop_everything();
      arvalid <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        ar_current.accept_cycle = cycle;
        read_wait[ar_current.id].push_back(ar_current);
        ar_current = null;
        ar_gap     = state.ar_gap_max == 0 ? 0 : $urandom_range(state.ar_gap_max);
      end
      if (ar_current == null) begin
        if (ar_gap != 0) begin
          ar_gap--;
        end else if (state.ar_queue.size() != 0) begin
          ar_current = state.ar_queue.pop_front();
          arid    <= ar_current.id;
          araddr  <= ar_current.addr;
          arlen   <= ar_current.len;
          arsize  <= ar_current.size;
          arburst <= ar_current.burst;
          arlock  <= ar_current.lock;
          arcache <= ar_current.cache;
          arprot  <= ar_current.prot;
          arqos   <= ar_current.qos;
          aruser  <= ar_current.user;
        end
      end
      arvalid <= (ar_current != null);
    end
  end

  // ==========================================================================
  // AW channel; W follows in AW order once its AW is presented
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        aw_current.accept_cycle = cycle;
        write_wait[aw_current.id].push_back(aw_current);
        aw_current = null;
        aw_gap     = state.aw_gap_max == 0 ? 0 : $urandom_range(state.aw_gap_max);
      end
      if (aw_current == null) begin
        if (aw_gap != 0) begin
          aw_gap--;
        end else if (state.aw_queue.size() != 0) begin
          aw_current = state.aw_queue.pop_front();
          w_queue.push_back(aw_current);
          awid    <= aw_current.id;
          awaddr  <= aw_current.addr;
          awlen   <= aw_current.len;
          awsize  <= aw_current.size;
          awburst <= aw_current.burst;
          awlock  <= aw_current.lock;
          awcache <= aw_current.cache;
          awprot  <= aw_current.prot;
          awqos   <= aw_current.qos;
          awuser  <= aw_current.user;
        end
      end
      awvalid <= (aw_current != null);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      wlast  <= 1'b0;
    end else begin
      if (wvalid && wready) begin
        w_beat++;
        if (w_beat == w_current.beats()) begin
          w_current = null;
          w_beat    = 0;
        end
      end
      if (!wvalid || wready) begin
        if (w_current == null && w_queue.size() != 0) begin
          w_current = w_queue.pop_front();
          w_beat    = 0;
        end
        // A held W channel presents no new beat, and a beat already valid
        // stays valid until its handshake
        if (w_current != null && !state.w_hold && $urandom_range(99) >= state.w_gap_percent) begin
          wdata  <= w_current.wdata[w_beat];
          wstrb  <= w_current.wstrb[w_beat];
          wlast  <= (w_beat == w_current.beats() - 1);
          wvalid <= 1'b1;
        end else begin
          wvalid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // R and B channels
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
    end else begin
      if (rvalid && rready && read_wait[rid].size() != 0) begin
        read_txn = read_wait[rid][0];
        if (read_txn.beats_seen == 0) read_txn.first_cycle = cycle;
        if (read_txn.beats_seen < read_txn.beats()) begin
          read_txn.rdata[read_txn.beats_seen] = rdata;
          read_txn.rresp[read_txn.beats_seen] = mnd_resp_e'(rresp);
        end
        read_txn.beats_seen++;
        if (rlast || read_txn.beats_seen >= read_txn.beats()) begin
          void'(read_wait[rid].pop_front());
          state.complete(read_txn, cycle);
        end
      end
      rready <= ($urandom_range(99) < state.rready_percent);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      if (bvalid && bready && write_wait[bid].size() != 0) begin
        write_txn       = write_wait[bid].pop_front();
        write_txn.bresp = mnd_resp_e'(bresp);
        state.complete(write_txn, cycle);
      end
      bready <= ($urandom_range(99) < state.bready_percent);
    end
  end

endmodule
