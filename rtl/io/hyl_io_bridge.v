`include "hyl_defs.vh"

// Coherent I/O bridge, agent 8 on the fabric. AXI4 bursts are split into line
// operations, reads in hyl_io_read and writes in hyl_io_write, which share
// the request channel here. The bridge sinks every downstream flit in the
// cycle it arrives, so it returns each credit in the next cycle.
module hyl_io_bridge (
    input wire clk,
    input wire rst,

    // AXI4 slave
    input  wire                        s_io_awvalid,
    output wire                        s_io_awready,
    input  wire [    `HYL_IO_ID_W-1:0] s_io_awid,
    input  wire [       `HYL_PA_W-1:0] s_io_awaddr,
    input  wire [                 7:0] s_io_awlen,
    input  wire [                 2:0] s_io_awsize,
    input  wire [                 1:0] s_io_awburst,
    input  wire                        s_io_awlock,
    input  wire [                 3:0] s_io_awcache,
    input  wire [                 2:0] s_io_awprot,
    input  wire                        s_io_wvalid,
    output wire                        s_io_wready,
    input  wire [  `HYL_IO_DATA_W-1:0] s_io_wdata,
    input  wire [`HYL_IO_DATA_W/8-1:0] s_io_wstrb,
    input  wire                        s_io_wlast,
    output wire                        s_io_bvalid,
    input  wire                        s_io_bready,
    output wire [    `HYL_IO_ID_W-1:0] s_io_bid,
    output wire [                 1:0] s_io_bresp,
    input  wire                        s_io_arvalid,
    output wire                        s_io_arready,
    input  wire [    `HYL_IO_ID_W-1:0] s_io_arid,
    input  wire [       `HYL_PA_W-1:0] s_io_araddr,
    input  wire [                 7:0] s_io_arlen,
    input  wire [                 2:0] s_io_arsize,
    input  wire [                 1:0] s_io_arburst,
    input  wire                        s_io_arlock,
    input  wire [                 3:0] s_io_arcache,
    input  wire [                 2:0] s_io_arprot,
    output wire                        s_io_rvalid,
    input  wire                        s_io_rready,
    output wire [    `HYL_IO_ID_W-1:0] s_io_rid,
    output wire [  `HYL_IO_DATA_W-1:0] s_io_rdata,
    output wire [                 1:0] s_io_rresp,
    output wire                        s_io_rlast,

    // Fabric, agent 8, toward the slices
    output wire                   m_req_valid,
    output wire [ `HYL_REQ_W-1:0] m_req_flit,
    input  wire                   m_req_credit,
    output wire                   m_ursp_valid,
    output wire [`HYL_URSP_W-1:0] m_ursp_flit,
    input  wire                   m_ursp_credit,
    output wire                   m_srsp_valid,
    output wire [`HYL_SRSP_W-1:0] m_srsp_flit,
    input  wire                   m_srsp_credit,
    output wire                   m_udat_valid,
    output wire [`HYL_UDAT_W-1:0] m_udat_flit,
    input  wire                   m_udat_credit,

    // Fabric, agent 8, from the slices
    input  wire                   s_drsp_valid,
    input  wire [`HYL_DRSP_W-1:0] s_drsp_flit,
    output wire                   s_drsp_credit,
    input  wire                   s_ddat_valid,
    input  wire [`HYL_DDAT_W-1:0] s_ddat_flit,
    output wire                   s_ddat_credit
);

  localparam DRSP_DEPTH_W = 3;
  localparam DDAT_DEPTH_W = 4;
  localparam [DRSP_DEPTH_W-1:0] DRSP_DEPTH = 3'd4;
  localparam [DDAT_DEPTH_W-1:0] DDAT_DEPTH = 4'd8;
  localparam REQ_CREDIT_W = 3;
  localparam TXID_WRITE_BIT = 4;

  // The slices return their first credits once their arrays are clear
  reg link_up_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_up_reg <= 1'b0;
    end else if (m_req_credit) begin
      link_up_reg <= 1'b1;
    end
  end

  // Downstream flits by kind of operation
  wire [`HYL_TXID_W-1:0] ddat_txid = s_ddat_flit[`HYL_DDAT_TXID];
  wire ddat_write = ddat_txid[TXID_WRITE_BIT];

  // ---------------------------------------------------------------------------
  // Reads and writes

  wire rd_req_valid;
  wire [`HYL_LINE_W-1:0] rd_req_line;
  wire [`HYL_TXID_W-1:0] rd_req_txid;
  wire rd_req_take;
  wire wr_req_valid;
  wire [`HYL_LINE_W-1:0] wr_req_line;
  wire [`HYL_TXID_W-1:0] wr_req_txid;
  wire wr_req_full;
  wire wr_req_take;

  hyl_io_read u_read (
      .clk          (clk),
      .rst          (rst),
      .link_up      (link_up_reg),
      .s_io_arvalid (s_io_arvalid),
      .s_io_arready (s_io_arready),
      .s_io_arid    (s_io_arid),
      .s_io_araddr  (s_io_araddr),
      .s_io_arlen   (s_io_arlen),
      .s_io_arsize  (s_io_arsize),
      .s_io_arburst (s_io_arburst),
      .s_io_rvalid  (s_io_rvalid),
      .s_io_rready  (s_io_rready),
      .s_io_rid     (s_io_rid),
      .s_io_rdata   (s_io_rdata),
      .s_io_rresp   (s_io_rresp),
      .s_io_rlast   (s_io_rlast),
      .req_valid    (rd_req_valid),
      .req_line     (rd_req_line),
      .req_txid     (rd_req_txid),
      .req_take     (rd_req_take),
      .data_valid   (s_ddat_valid && !ddat_write),
      .data_flit    (s_ddat_flit),
      .m_srsp_valid (m_srsp_valid),
      .m_srsp_flit  (m_srsp_flit),
      .m_srsp_credit(m_srsp_credit)
  );

  hyl_io_write u_write (
      .clk          (clk),
      .rst          (rst),
      .link_up      (link_up_reg),
      .s_io_awvalid (s_io_awvalid),
      .s_io_awready (s_io_awready),
      .s_io_awid    (s_io_awid),
      .s_io_awaddr  (s_io_awaddr),
      .s_io_awlen   (s_io_awlen),
      .s_io_awsize  (s_io_awsize),
      .s_io_awburst (s_io_awburst),
      .s_io_wvalid  (s_io_wvalid),
      .s_io_wready  (s_io_wready),
      .s_io_wdata   (s_io_wdata),
      .s_io_wstrb   (s_io_wstrb),
      .s_io_bvalid  (s_io_bvalid),
      .s_io_bready  (s_io_bready),
      .s_io_bid     (s_io_bid),
      .s_io_bresp   (s_io_bresp),
      .req_valid    (wr_req_valid),
      .req_line     (wr_req_line),
      .req_txid     (wr_req_txid),
      .req_full     (wr_req_full),
      .req_take     (wr_req_take),
      .rsp_valid    (s_drsp_valid),
      .rsp_flit     (s_drsp_flit),
      .data_valid   (s_ddat_valid && ddat_write),
      .data_flit    (s_ddat_flit),
      .m_ursp_valid (m_ursp_valid),
      .m_ursp_flit  (m_ursp_flit),
      .m_ursp_credit(m_ursp_credit),
      .m_udat_valid (m_udat_valid),
      .m_udat_flit  (m_udat_flit),
      .m_udat_credit(m_udat_credit)
  );

  // ---------------------------------------------------------------------------
  // Request channel, reads and writes in turn

  wire req_credit_ok;
  reg last_write_reg;
  reg req_valid_reg;
  reg [`HYL_REQ_W-1:0] req_flit_reg;

  wire pick_write = wr_req_valid && (!rd_req_valid || !last_write_reg);
  wire req_go = req_credit_ok && (rd_req_valid || wr_req_valid);
  wire [`HYL_REQ_OP_W-1:0] wr_op = wr_req_full ? `HYL_REQ_IO_WRITE_FULL : `HYL_REQ_IO_WRITE_PART;

  assign rd_req_take = req_go && !pick_write;
  assign wr_req_take = req_go && pick_write;

  hyl_io_credit #(
      .COUNT_W(REQ_CREDIT_W)
  ) u_req_credit (
      .clk      (clk),
      .rst      (rst),
      .credit   (m_req_credit),
      .take     (req_go),
      .available(req_credit_ok)
  );

  always @(posedge clk) begin
    if (rst) begin
      req_valid_reg  <= 1'b0;
      last_write_reg <= 1'b0;
    end else begin
      req_valid_reg <= req_go;
      if (req_go) begin
        last_write_reg <= pick_write;
      end
    end
  end

  always @(posedge clk) begin
    if (req_go) begin
      req_flit_reg <= pick_write ?
          {{`HYL_COS_W{1'b0}}, wr_req_txid, wr_req_line, wr_op} :
          {{`HYL_COS_W{1'b0}}, rd_req_txid, rd_req_line, `HYL_REQ_IO_READ};
    end
  end

  assign m_req_valid = req_valid_reg;
  assign m_req_flit  = req_flit_reg;

  // ---------------------------------------------------------------------------
  // Downstream credits: the whole depth after reset, then one per flit

  // Eight data credits, each back in the cycle after its beat, keep two in
  // the match whenever a line could be taken for the bridge. With fewer, a
  // line waiting for the bridge could miss the read-data bound.
  reg [DRSP_DEPTH_W-1:0] drsp_owed_reg;
  reg [DDAT_DEPTH_W-1:0] ddat_owed_reg;

  wire drsp_return = (drsp_owed_reg != {DRSP_DEPTH_W{1'b0}}) && !rst;
  wire ddat_return = (ddat_owed_reg != {DDAT_DEPTH_W{1'b0}}) && !rst;

  always @(posedge clk) begin
    if (rst) begin
      drsp_owed_reg <= DRSP_DEPTH;
      ddat_owed_reg <= DDAT_DEPTH;
    end else begin
      drsp_owed_reg <= drsp_owed_reg + {{(DRSP_DEPTH_W - 1) {1'b0}}, s_drsp_valid} -
          {{(DRSP_DEPTH_W - 1) {1'b0}}, drsp_return};
      ddat_owed_reg <= ddat_owed_reg + {{(DDAT_DEPTH_W - 1) {1'b0}}, s_ddat_valid} -
          {{(DDAT_DEPTH_W - 1) {1'b0}}, ddat_return};
    end
  end

  assign s_drsp_credit = drsp_return;
  assign s_ddat_credit = ddat_return;

  // AxLOCK, AxCACHE and AxPROT change nothing here, and the beat count of the
  // burst, not WLAST, ends the write data
  wire unused_ok = &{
    1'b0,
    s_io_awlock,
    s_io_awcache,
    s_io_awprot,
    s_io_arlock,
    s_io_arcache,
    s_io_arprot,
    s_io_wlast
  };

endmodule
