`include "hyl_defs.vh"

// Placeholder for the coherent I/O bridge. The AXI4 slave accepts nothing and
// the bridge sends nothing into the fabric. It still behaves as a sink of
// depth two on its downstream channels: it returns those credits after reset
// and one more for every flit that arrives, which it drops, so the fabric
// never waits on agent 8.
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

  localparam [1:0] SINK_DEPTH = 2'd2;

  // AXI slave, never ready and never responding
  assign s_io_awready = 1'b0;
  assign s_io_wready = 1'b0;
  assign s_io_arready = 1'b0;
  assign s_io_bvalid = 1'b0;
  assign s_io_bid = {`HYL_IO_ID_W{1'b0}};
  assign s_io_bresp = 2'b00;
  assign s_io_rvalid = 1'b0;
  assign s_io_rid = {`HYL_IO_ID_W{1'b0}};
  assign s_io_rdata = {`HYL_IO_DATA_W{1'b0}};
  assign s_io_rresp = 2'b00;
  assign s_io_rlast = 1'b0;

  // Upstream channels idle
  assign m_req_valid = 1'b0;
  assign m_req_flit = {`HYL_REQ_W{1'b0}};
  assign m_ursp_valid = 1'b0;
  assign m_ursp_flit = {`HYL_URSP_W{1'b0}};
  assign m_srsp_valid = 1'b0;
  assign m_srsp_flit = {`HYL_SRSP_W{1'b0}};
  assign m_udat_valid = 1'b0;
  assign m_udat_flit = {`HYL_UDAT_W{1'b0}};

  // Downstream credits: the initial depth after reset, then one per flit
  reg [1:0] drsp_initial_reg;
  reg [1:0] ddat_initial_reg;
  reg drsp_credit_reg;
  reg ddat_credit_reg;

  always @(posedge clk) begin
    if (rst) begin
      drsp_initial_reg <= SINK_DEPTH;
      ddat_initial_reg <= SINK_DEPTH;
      drsp_credit_reg  <= 1'b0;
      ddat_credit_reg  <= 1'b0;
    end else begin
      drsp_credit_reg <= s_drsp_valid || (drsp_initial_reg != 2'd0);
      ddat_credit_reg <= s_ddat_valid || (ddat_initial_reg != 2'd0);
      if (!s_drsp_valid && (drsp_initial_reg != 2'd0)) begin
        drsp_initial_reg <= drsp_initial_reg - 1'b1;
      end
      if (!s_ddat_valid && (ddat_initial_reg != 2'd0)) begin
        ddat_initial_reg <= ddat_initial_reg - 1'b1;
      end
    end
  end

  assign s_drsp_credit = drsp_credit_reg;
  assign s_ddat_credit = ddat_credit_reg;

  wire unused_ok = &{
    1'b0,
    s_io_awvalid,
    s_io_awid,
    s_io_awaddr,
    s_io_awlen,
    s_io_awsize,
    s_io_awburst,
    s_io_awlock,
    s_io_awcache,
    s_io_awprot,
    s_io_wvalid,
    s_io_wdata,
    s_io_wstrb,
    s_io_wlast,
    s_io_bready,
    s_io_arvalid,
    s_io_arid,
    s_io_araddr,
    s_io_arlen,
    s_io_arsize,
    s_io_arburst,
    s_io_arlock,
    s_io_arcache,
    s_io_arprot,
    s_io_rready,
    m_req_credit,
    m_ursp_credit,
    m_srsp_credit,
    m_udat_credit,
    s_drsp_flit,
    s_ddat_flit
  };

endmodule
