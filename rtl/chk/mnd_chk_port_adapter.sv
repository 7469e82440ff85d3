// ============================================================================
// mnd_chk_port_adapter.sv : AXI slave rules of one port adapter
// ============================================================================

module mnd_chk_port_adapter
  import mnd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept,

    input logic [S_ID_W-1:0] s_awid,
    input logic [ LEN_W-1:0] s_awlen,
    input logic              s_awvalid,
    input logic              s_awready,
    input logic              s_wlast,
    input logic              s_wvalid,
    input logic              s_wready,
    input logic [S_ID_W-1:0] s_bid,
    input logic [       1:0] s_bresp,
    input logic              s_bvalid,
    input logic              s_bready,
    input logic [S_ID_W-1:0] s_arid,
    input logic [ LEN_W-1:0] s_arlen,
    input logic              s_arvalid,
    input logic              s_arready,
    input logic [S_ID_W-1:0] s_rid,
    input logic [DATA_W-1:0] s_rdata,
    input logic [       1:0] s_rresp,
    input logic              s_rlast,
    input logic              s_rvalid,
    input logic              s_rready,

    // Address registers holding a transaction that cannot leave this cycle
    input logic ar_wait,
    input logic aw_wait,

    // Line requests per class
    input logic [NUM_CLASSES-1:0]            req_valid,
    input logic [NUM_CLASSES-1:0]            req_write,
    input logic [NUM_CLASSES-1:0]            req_first_beat,
    input logic [NUM_CLASSES-1:0][BEATS-1:0] req_beats,

    // Line data arriving at the reorder buffer
    input logic                 rsp_valid,
    input logic [    ROB_W-1:0] rsp_tag,
    input logic                 rsp_beat,
    input logic [ROB_LINES-1:0] rob_busy,
    input logic [    BEATS-1:0] rob_arrived[ROB_LINES]
);

  // Reset and the two edges after it
  logic reset;

  mnd_chk_reset_window u_reset_window (
      .clk  (clk),
      .rst_n(rst_n),
      .reset(reset)
  );

  localparam int unsigned IDS = 1 << S_ID_W;

  // ==========================================================================
  // Outstanding transactions
  // ==========================================================================
  // Reads keep a queue of burst lengths per ID. Writes keep their AW records
  // in order for WLAST, and per ID the number of bursts whose data is in.
  typedef struct {
    int unsigned id;
    int unsigned len;
  } write_burst_t;

  int unsigned  read_len        [IDS] [$];
  int unsigned  read_beat       [IDS];
  write_burst_t write_burst     [  $];
  int unsigned  write_beat;
  int unsigned  write_data_done [IDS];
  int unsigned  read_total;
  int unsigned  write_total;

  logic         r_id_known;
  logic         r_last_expected;
  logic         w_has_aw;
  logic         w_last_expected;
  logic         b_id_known;

  always_comb begin
    r_id_known      = (read_len[s_rid].size() != 0);
    r_last_expected = r_id_known && (read_beat[s_rid] + 1 == read_len[s_rid][0]);
    w_has_aw        = (write_burst.size() != 0);
    w_last_expected = w_has_aw && (write_beat + 1 == write_burst[0].len);
    b_id_known      = (write_data_done[s_bid] != 0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        read_len[id].delete();
        read_beat[id]       <= 0;
        write_data_done[id] <= 0;
      end
      write_burst.delete();
      write_beat  <= 0;
      read_total  <= 0;
      write_total <= 0;
    end else begin
      // Reads
      if (s_arvalid && s_arready) begin
        read_len[s_arid].push_back(int'(s_arlen) + 1);
      end
      if (s_rvalid && s_rready) begin
        if (s_rlast) begin
          if (r_id_known) begin
            void'(read_len[s_rid].pop_front());
          end
          read_beat[s_rid] <= 0;
        end else begin
          read_beat[s_rid] <= read_beat[s_rid] + 1;
        end
      end
      read_total <= read_total + int'(s_arvalid && s_arready) -
          int'(s_rvalid && s_rready && s_rlast);

      // Writes
      if (s_awvalid && s_awready) begin
        write_burst.push_back('{id: int'(s_awid), len: int'(s_awlen) + 1});
      end
      if (s_wvalid && s_wready && w_has_aw) begin
        write_beat <= w_last_expected ? 0 : write_beat + 1;
      end
      for (int id = 0; id < IDS; id++) begin
        write_data_done[id] <= write_data_done[id] +
            int'(s_wvalid && s_wready && w_last_expected && (write_burst[0].id == id)) -
            int'(s_bvalid && s_bready && b_id_known && (int'(s_bid) == id));
      end
      if (s_wvalid && s_wready && w_last_expected) begin
        void'(write_burst.pop_front());
      end
      write_total <= write_total + int'(s_awvalid && s_awready) - int'(s_bvalid && s_bready);
    end
  end

  // ==========================================================================
  // Reset and accept gating
  // ==========================================================================
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_arready && !s_awready && !s_wready &&
                   !s_rvalid && !s_bvalid)
  else $error("port active while in reset");

  a_no_accept :
  assert property (@(posedge clk) disable iff (reset) !accept |-> !s_arready && !s_awready)
  else $error("AR or AW ready while accept is low");

  // ==========================================================================
  // Handshake rules on the adapter's outputs
  // ==========================================================================
  a_handshake_known :
  assert property (@(posedge clk) disable iff (reset) !$isunknown(
      {s_arready, s_awready, s_wready, s_rvalid, s_bvalid}
  ))
  else
    $error(
        "handshake output unknown: ARREADY %b AWREADY %b WREADY %b RVALID %b BVALID %b",
        $sampled(
            s_arready
        ),
        $sampled(
            s_awready
        ),
        $sampled(
            s_wready
        ),
        $sampled(
            s_rvalid
        ),
        $sampled(
            s_bvalid
        )
    );

  // A transaction waiting in an address register holds its channel
  a_ar_wait_holds :
  assert property (@(posedge clk) disable iff (reset) ar_wait |-> !s_arready)
  else $error("AR accepted while the address register could not empty");

  a_aw_wait_holds :
  assert property (@(posedge clk) disable iff (reset) aw_wait |-> !s_awready)
  else $error("AW accepted while the address register could not empty");

  a_r_held :
  assert property (@(posedge clk) disable iff (reset) s_rvalid && !s_rready |=> s_rvalid && $stable(
      s_rid
  ) && $stable(
      s_rdata
  ) && $stable(
      s_rresp
  ) && $stable(
      s_rlast
  ))
  else $error("R changed before RREADY");

  a_b_held :
  assert property (@(posedge clk) disable iff (reset) s_bvalid && !s_bready |=> s_bvalid && $stable(
      s_bid
  ) && $stable(
      s_bresp
  ))
  else $error("B changed before BREADY");

  // ==========================================================================
  // Responses match outstanding transactions
  // ==========================================================================
  a_rid_outstanding :
  assert property (@(posedge clk) disable iff (reset) s_rvalid |-> r_id_known)
  else $error("RID %0h has no outstanding read", s_rid);

  a_rlast :
  assert property (@(posedge clk) disable iff (reset) s_rvalid |-> (s_rlast == r_last_expected))
  else $error("RLAST %0b wrong for RID %0h", s_rlast, s_rid);

  a_bid_outstanding :
  assert property (@(posedge clk) disable iff (reset) s_bvalid |-> b_id_known)
  else $error("BID %0h has no write with complete data", s_bid);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (reset) s_wvalid && s_wready |-> w_has_aw)
  else $error("W beat taken before its AW");

  a_wlast :
  assert property (@(posedge clk) disable iff (reset) s_wvalid && s_wready |->
                   (s_wlast == w_last_expected))
  else $error("WLAST does not match AWLEN");

  // ==========================================================================
  // Limits
  // ==========================================================================
  a_read_limit :
  assert property (@(posedge clk) disable iff (reset) read_total <= RD_TXNS)
  else $error("%0d reads outstanding", read_total);

  a_write_limit :
  assert property (@(posedge clk) disable iff (reset) write_total <= WR_TXNS)
  else $error("%0d writes outstanding", write_total);

  // ==========================================================================
  // Line requests
  // ==========================================================================
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    a_first_beat_wanted :
    assert property (@(posedge clk) disable iff (reset) req_valid[c] && !req_write[c] |->
                     req_beats[c][req_first_beat[c]])
    else
      $error(
          "class %0d read request leads with beat %0d of beats %b",
          c,
          $sampled(
              req_first_beat[c]
          ),
          $sampled(
              req_beats[c]
          )
      );
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================
  a_rsp_slot_reserved :
  assert property (@(posedge clk) disable iff (reset) rsp_valid |-> rob_busy[rsp_tag])
  else $error("line data for free slot %0d", rsp_tag);

  a_rsp_beat_once :
  assert property (@(posedge clk) disable iff (reset) rsp_valid |-> !rob_arrived[rsp_tag][rsp_beat])
  else $error("beat %0d of slot %0d arrived twice", rsp_beat, rsp_tag);

endmodule
