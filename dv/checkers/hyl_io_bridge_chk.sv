// Bound checker for hyl_io_bridge
`include "hyl_defs.vh"

// The checker reads single fields of wide buses
/* verilator lint_off UNUSEDSIGNAL */

module hyl_io_bridge_chk #(
    parameter int REQ_DEPTH  = 4,
    parameter int URSP_DEPTH = 2,
    parameter int SRSP_DEPTH = 4,
    parameter int UDAT_DEPTH = 4,
    parameter int DRSP_DEPTH = 4,
    parameter int DDAT_DEPTH = 8
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        s_io_awvalid,
    input logic                        s_io_awready,
    input logic [    `HYL_IO_ID_W-1:0] s_io_awid,
    input logic [       `HYL_PA_W-1:0] s_io_awaddr,
    input logic [                 7:0] s_io_awlen,
    input logic [                 2:0] s_io_awsize,
    input logic [                 1:0] s_io_awburst,
    input logic                        s_io_awlock,
    input logic                        s_io_wvalid,
    input logic                        s_io_wready,
    input logic [  `HYL_IO_DATA_W-1:0] s_io_wdata,
    input logic [`HYL_IO_DATA_W/8-1:0] s_io_wstrb,
    input logic                        s_io_wlast,
    input logic                        s_io_bvalid,
    input logic                        s_io_bready,
    input logic [    `HYL_IO_ID_W-1:0] s_io_bid,
    input logic [                 1:0] s_io_bresp,
    input logic                        s_io_arvalid,
    input logic                        s_io_arready,
    input logic [    `HYL_IO_ID_W-1:0] s_io_arid,
    input logic [       `HYL_PA_W-1:0] s_io_araddr,
    input logic [                 7:0] s_io_arlen,
    input logic [                 2:0] s_io_arsize,
    input logic [                 1:0] s_io_arburst,
    input logic                        s_io_arlock,
    input logic                        s_io_rvalid,
    input logic                        s_io_rready,
    input logic [    `HYL_IO_ID_W-1:0] s_io_rid,
    input logic [  `HYL_IO_DATA_W-1:0] s_io_rdata,
    input logic [                 1:0] s_io_rresp,
    input logic                        s_io_rlast,
    input logic                        m_req_valid,
    input logic [      `HYL_REQ_W-1:0] m_req_flit,
    input logic                        m_req_credit,
    input logic                        m_ursp_valid,
    input logic [     `HYL_URSP_W-1:0] m_ursp_flit,
    input logic                        m_ursp_credit,
    input logic                        m_srsp_valid,
    input logic [     `HYL_SRSP_W-1:0] m_srsp_flit,
    input logic                        m_srsp_credit,
    input logic                        m_udat_valid,
    input logic [     `HYL_UDAT_W-1:0] m_udat_flit,
    input logic                        m_udat_credit,
    input logic                        s_drsp_valid,
    input logic [     `HYL_DRSP_W-1:0] s_drsp_flit,
    input logic                        s_drsp_credit,
    input logic                        s_ddat_valid,
    input logic [     `HYL_DDAT_W-1:0] s_ddat_flit,
    input logic                        s_ddat_credit
);

  localparam int IDS = 1 << `HYL_IO_ID_W;
  localparam int TXIDS = 1 << `HYL_TXID_W;
  localparam int HANDLES = 1 << (`HYL_SLICE_W + `HYL_ENTRY_W);
  localparam int READS_WAITING = 16;

  wire aw_take = s_io_awvalid && s_io_awready;
  wire w_take = s_io_wvalid && s_io_wready;
  wire ar_take = s_io_arvalid && s_io_arready;
  wire b_take = s_io_bvalid && s_io_bready;
  wire r_take = s_io_rvalid && s_io_rready;

  // ---------------------------------------------------------------------------
  // Handshakes

  a_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !s_io_awready && !s_io_wready && !s_io_arready && !s_io_bvalid && !s_io_rvalid)
  else $error("hyl_io_bridge: AXI ready or valid high in reset");

  a_b_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_io_bvalid && !s_io_bready |=> rst || s_io_bvalid && $stable(
      {s_io_bid, s_io_bresp}
  ))
  else $error("hyl_io_bridge: B changed before it was taken");

  a_r_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_io_rvalid && !s_io_rready |=> rst || s_io_rvalid && $stable(
      {s_io_rid, s_io_rdata, s_io_rresp, s_io_rlast}
  ))
  else $error("hyl_io_bridge: R changed before it was taken");

  a_error_data_zero :
  assert property (@(posedge clk) disable iff (rst)
      s_io_rvalid && (s_io_rresp == 2'b10) |-> (s_io_rdata == '0))
  else $error("hyl_io_bridge: SLVERR beat with data");

  a_no_exokay :
  assert property (@(posedge clk) disable iff (rst)
      (s_io_rvalid |-> s_io_rresp != 2'b01) and (s_io_bvalid |-> s_io_bresp != 2'b01))
  else $error("hyl_io_bridge: EXOKAY from a bridge without exclusive monitors");

  // The master's side, so a bad testbench shows up as such. A master may drop
  // VALID when reset arrives.
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_io_awvalid && !s_io_awready |=> rst || s_io_awvalid && $stable(
      {s_io_awid, s_io_awaddr, s_io_awlen, s_io_awsize, s_io_awburst, s_io_awlock}
  ))
  else $error("hyl_io_bridge: the master changed AW before it was taken");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_io_wvalid && !s_io_wready |=> rst || s_io_wvalid && $stable(
      {s_io_wdata, s_io_wstrb, s_io_wlast}
  ))
  else $error("hyl_io_bridge: the master changed W before it was taken");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_io_arvalid && !s_io_arready |=> rst || s_io_arvalid && $stable(
      {s_io_arid, s_io_araddr, s_io_arlen, s_io_arsize, s_io_arburst, s_io_arlock}
  ))
  else $error("hyl_io_bridge: the master changed AR before it was taken");

  // Nothing is accepted before the fabric hands out the first credits
  logic link_seen;

  always_ff @(posedge clk) begin
    if (rst) link_seen <= 1'b0;
    else if (m_req_credit) link_seen <= 1'b1;
  end

  a_closed_until_credits :
  assert property (@(posedge clk) disable iff (rst)
      !link_seen |-> !s_io_awready && !s_io_wready && !s_io_arready)
  else $error("hyl_io_bridge: AXI ready before the first credits");

  // ---------------------------------------------------------------------------
  // Credits, both ways

  int req_credits;
  int ursp_credits;
  int srsp_credits;
  int udat_credits;
  int drsp_free;
  int ddat_free;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_credits  <= 0;
      ursp_credits <= 0;
      srsp_credits <= 0;
      udat_credits <= 0;
      drsp_free    <= 0;
      ddat_free    <= 0;
    end else begin
      req_credits  <= req_credits + int'(m_req_credit) - int'(m_req_valid);
      ursp_credits <= ursp_credits + int'(m_ursp_credit) - int'(m_ursp_valid);
      srsp_credits <= srsp_credits + int'(m_srsp_credit) - int'(m_srsp_valid);
      udat_credits <= udat_credits + int'(m_udat_credit) - int'(m_udat_valid);
      drsp_free    <= drsp_free + int'(s_drsp_credit) - int'(s_drsp_valid);
      ddat_free    <= ddat_free + int'(s_ddat_credit) - int'(s_ddat_valid);
    end
  end

  a_req_credit :
  assert property (@(posedge clk) disable iff (rst)
      (m_req_valid |-> req_credits > 0) and req_credits <= REQ_DEPTH)
  else $error("hyl_io_bridge: request credits at %0d", req_credits);

  a_ursp_credit :
  assert property (@(posedge clk) disable iff (rst)
      (m_ursp_valid |-> ursp_credits > 0) and ursp_credits <= URSP_DEPTH)
  else $error("hyl_io_bridge: response credits at %0d", ursp_credits);

  a_srsp_credit :
  assert property (@(posedge clk) disable iff (rst)
      (m_srsp_valid |-> srsp_credits > 0) and srsp_credits <= SRSP_DEPTH)
  else $error("hyl_io_bridge: snoop-response credits at %0d", srsp_credits);

  a_udat_credit :
  assert property (@(posedge clk) disable iff (rst)
      (m_udat_valid |-> udat_credits > 0) and udat_credits <= UDAT_DEPTH)
  else $error("hyl_io_bridge: data credits at %0d", udat_credits);

  a_drsp_credit :
  assert property (@(posedge clk) disable iff (rst)
      (s_drsp_valid |-> drsp_free > 0) and drsp_free <= DRSP_DEPTH)
  else $error("hyl_io_bridge: downstream response credits at %0d", drsp_free);

  a_ddat_credit :
  assert property (@(posedge clk) disable iff (rst)
      (s_ddat_valid |-> ddat_free > 0) and ddat_free <= DDAT_DEPTH)
  else $error("hyl_io_bridge: downstream data credits at %0d", ddat_free);

  // ---------------------------------------------------------------------------
  // Accepted read bursts until RLAST is taken

  int reads_waiting;

  always_ff @(posedge clk) begin
    if (rst) reads_waiting <= 0;
    else reads_waiting <= reads_waiting + int'(ar_take) - int'(r_take && s_io_rlast);
  end

  a_reads_waiting :
  assert property (@(posedge clk) disable iff (rst) reads_waiting <= READS_WAITING)
  else $error("hyl_io_bridge: %0d read bursts accepted and waiting for R", reads_waiting);

  a_ar_closed_when_full :
  assert property (@(posedge clk) disable iff (rst)
      reads_waiting == READS_WAITING |-> !s_io_arready)
  else $error("hyl_io_bridge: ARREADY with %0d read bursts waiting", READS_WAITING);

  // ---------------------------------------------------------------------------
  // Per-ID order of R and B, and the write data of every burst

  int unsigned r_left[IDS][$];
  int unsigned w_bursts[$];
  int unsigned w_beat;
  int unsigned w_complete[IDS];
  int unsigned b_count[IDS];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < IDS; i++) begin
        r_left[i].delete();
        w_complete[i] = 0;
        b_count[i] = 0;
      end
      w_bursts.delete();
      w_beat = 0;
    end else begin
      if (ar_take) r_left[s_io_arid].push_back(int'(s_io_arlen) + 1);
      if (aw_take) w_bursts.push_back({s_io_awid, s_io_awlen});

      if (r_take) begin
        if (r_left[s_io_rid].size() == 0) begin
          $error("hyl_io_bridge: R beat for ID %0h with no read outstanding", s_io_rid);
        end else begin
          if (s_io_rlast != (r_left[s_io_rid][0] == 1))
            $error(
                "hyl_io_bridge: RLAST %0b with %0d beats left for ID %0h",
                s_io_rlast,
                r_left[s_io_rid][0],
                s_io_rid
            );
          r_left[s_io_rid][0]--;
          if (r_left[s_io_rid][0] == 0) void'(r_left[s_io_rid].pop_front());
        end
      end

      // W follows AW order, so its beats name their burst
      if (w_take) begin
        if (w_bursts.size() == 0) begin
          $error("hyl_io_bridge: W beat taken before its AW");
        end else begin
          if (s_io_wlast != (w_beat == w_bursts[0][7:0]))
            $error(
                "hyl_io_bridge: the master's WLAST %0b at beat %0d of %0d",
                s_io_wlast,
                w_beat,
                w_bursts[0][7:0] + 1
            );
          if (w_beat == w_bursts[0][7:0]) begin
            w_complete[w_bursts[0][15:8]]++;
            void'(w_bursts.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      if (b_take) begin
        if (b_count[s_io_bid] >= w_complete[s_io_bid])
          $error("hyl_io_bridge: B for ID %0h before the data of its burst", s_io_bid);
        b_count[s_io_bid]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transaction IDs: unique from the request to its CompAck or IoDone

  bit txid_busy[TXIDS];
  bit txid_write[TXIDS];
  int ack_txid[HANDLES];

  wire [`HYL_REQ_OP_W-1:0] req_op = m_req_flit[`HYL_REQ_OP];
  wire [`HYL_TXID_W-1:0] req_txid = m_req_flit[`HYL_REQ_TXID];
  wire [`HYL_TXID_W-1:0] drsp_txid = s_drsp_flit[`HYL_DRSP_TXID];
  wire [`HYL_TXID_W-1:0] ddat_txid = s_ddat_flit[`HYL_DDAT_TXID];
  wire [`HYL_SLICE_W+`HYL_ENTRY_W-1:0] ddat_handle = {
    s_ddat_flit[`HYL_DDAT_SLICE], s_ddat_flit[`HYL_DDAT_ENTRY]
  };
  wire [`HYL_SLICE_W+`HYL_ENTRY_W-1:0] ack_handle = {
    m_srsp_flit[`HYL_SRSP_SLICE], m_srsp_flit[`HYL_SRSP_ENTRY]
  };

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int t = 0; t < TXIDS; t++) begin
        txid_busy[t]  = 1'b0;
        txid_write[t] = 1'b0;
      end
      for (int h = 0; h < HANDLES; h++) ack_txid[h] = -1;
    end else begin
      if (m_req_valid) begin
        if (!(req_op inside {`HYL_REQ_IO_READ, `HYL_REQ_IO_WRITE_PART, `HYL_REQ_IO_WRITE_FULL}))
          $error("hyl_io_bridge: request opcode %0d", req_op);
        if (m_req_flit[`HYL_REQ_COS] != '0)
          $error("hyl_io_bridge: request with a class of service");
        if (txid_busy[req_txid]) $error("hyl_io_bridge: txid %0d reused while in flight", req_txid);
        txid_busy[req_txid]  = 1'b1;
        txid_write[req_txid] = (req_op != `HYL_REQ_IO_READ);
      end
      if (s_ddat_valid) begin
        if (!txid_busy[ddat_txid]) $error("hyl_io_bridge: data for idle txid %0d", ddat_txid);
        if (s_ddat_flit[`HYL_DDAT_GRANT] != `HYL_GRANT_NONE)
          $error("hyl_io_bridge: I/O data with a granted state");
        if (!txid_write[ddat_txid] && s_ddat_flit[`HYL_DDAT_BEAT])
          ack_txid[ddat_handle] = ddat_txid;
      end
      if (s_drsp_valid) begin
        if (!txid_busy[drsp_txid] || !txid_write[drsp_txid])
          $error(
              "hyl_io_bridge: response %0d for txid %0d, not a write in flight",
              s_drsp_flit[`HYL_DRSP_OP],
              drsp_txid
          );
        if (s_drsp_flit[`HYL_DRSP_OP] == `HYL_DRSP_IO_DONE) txid_busy[drsp_txid] = 1'b0;
      end
      if (m_srsp_valid) begin
        if (m_srsp_flit[`HYL_SRSP_KIND] != `HYL_SRSP_COMP_ACK)
          $error("hyl_io_bridge: snoop response from the bridge");
        if (ack_txid[ack_handle] < 0) begin
          $error("hyl_io_bridge: CompAck to slice %0d entry %0d before its read data",
                 m_srsp_flit[`HYL_SRSP_SLICE], m_srsp_flit[`HYL_SRSP_ENTRY]);
        end else begin
          txid_busy[ack_txid[ack_handle]] = 1'b0;
          ack_txid[ack_handle] = -1;
        end
      end
    end
  end

endmodule

bind hyl_io_bridge hyl_io_bridge_chk u_hyl_io_bridge_chk (
    .clk          (clk),
    .rst          (rst),
    .s_io_awvalid (s_io_awvalid),
    .s_io_awready (s_io_awready),
    .s_io_awid    (s_io_awid),
    .s_io_awaddr  (s_io_awaddr),
    .s_io_awlen   (s_io_awlen),
    .s_io_awsize  (s_io_awsize),
    .s_io_awburst (s_io_awburst),
    .s_io_awlock  (s_io_awlock),
    .s_io_wvalid  (s_io_wvalid),
    .s_io_wready  (s_io_wready),
    .s_io_wdata   (s_io_wdata),
    .s_io_wstrb   (s_io_wstrb),
    .s_io_wlast   (s_io_wlast),
    .s_io_bvalid  (s_io_bvalid),
    .s_io_bready  (s_io_bready),
    .s_io_bid     (s_io_bid),
    .s_io_bresp   (s_io_bresp),
    .s_io_arvalid (s_io_arvalid),
    .s_io_arready (s_io_arready),
    .s_io_arid    (s_io_arid),
    .s_io_araddr  (s_io_araddr),
    .s_io_arlen   (s_io_arlen),
    .s_io_arsize  (s_io_arsize),
    .s_io_arburst (s_io_arburst),
    .s_io_arlock  (s_io_arlock),
    .s_io_rvalid  (s_io_rvalid),
    .s_io_rready  (s_io_rready),
    .s_io_rid     (s_io_rid),
    .s_io_rdata   (s_io_rdata),
    .s_io_rresp   (s_io_rresp),
    .s_io_rlast   (s_io_rlast),
    .m_req_valid  (m_req_valid),
    .m_req_flit   (m_req_flit),
    .m_req_credit (m_req_credit),
    .m_ursp_valid (m_ursp_valid),
    .m_ursp_flit  (m_ursp_flit),
    .m_ursp_credit(m_ursp_credit),
    .m_srsp_valid (m_srsp_valid),
    .m_srsp_flit  (m_srsp_flit),
    .m_srsp_credit(m_srsp_credit),
    .m_udat_valid (m_udat_valid),
    .m_udat_flit  (m_udat_flit),
    .m_udat_credit(m_udat_credit),
    .s_drsp_valid (s_drsp_valid),
    .s_drsp_flit  (s_drsp_flit),
    .s_drsp_credit(s_drsp_credit),
    .s_ddat_valid (s_ddat_valid),
    .s_ddat_flit  (s_ddat_flit),
    .s_ddat_credit(s_ddat_credit)
);
