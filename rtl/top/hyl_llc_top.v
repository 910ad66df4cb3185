`include "hyl_defs.vh"

// Hauyne LLC: fabric, eight slices, two memory ports, I/O bridge and registers

module hyl_llc_top #(
    parameter INCLUSIVE = 1,
    parameter SET_W = `HYL_SET_W
) (
    input wire clk,
    input wire rst,

    // Core link, upstream: request, response, snoop response, data
    input  wire [            `HYL_NUM_CORES-1:0] s_core_req_valid,
    input  wire [ `HYL_NUM_CORES*`HYL_REQ_W-1:0] s_core_req_flit,
    output wire [            `HYL_NUM_CORES-1:0] s_core_req_credit,
    input  wire [            `HYL_NUM_CORES-1:0] s_core_ursp_valid,
    input  wire [`HYL_NUM_CORES*`HYL_URSP_W-1:0] s_core_ursp_flit,
    output wire [            `HYL_NUM_CORES-1:0] s_core_ursp_credit,
    input  wire [            `HYL_NUM_CORES-1:0] s_core_srsp_valid,
    input  wire [`HYL_NUM_CORES*`HYL_SRSP_W-1:0] s_core_srsp_flit,
    output wire [            `HYL_NUM_CORES-1:0] s_core_srsp_credit,
    input  wire [            `HYL_NUM_CORES-1:0] s_core_udat_valid,
    input  wire [`HYL_NUM_CORES*`HYL_UDAT_W-1:0] s_core_udat_flit,
    output wire [            `HYL_NUM_CORES-1:0] s_core_udat_credit,

    // Core link, downstream: snoop, response, data
    output wire [            `HYL_NUM_CORES-1:0] m_core_snp_valid,
    output wire [ `HYL_NUM_CORES*`HYL_SNP_W-1:0] m_core_snp_flit,
    input  wire [            `HYL_NUM_CORES-1:0] m_core_snp_credit,
    output wire [            `HYL_NUM_CORES-1:0] m_core_drsp_valid,
    output wire [`HYL_NUM_CORES*`HYL_DRSP_W-1:0] m_core_drsp_flit,
    input  wire [            `HYL_NUM_CORES-1:0] m_core_drsp_credit,
    output wire [            `HYL_NUM_CORES-1:0] m_core_ddat_valid,
    output wire [`HYL_NUM_CORES*`HYL_DDAT_W-1:0] m_core_ddat_flit,
    input  wire [            `HYL_NUM_CORES-1:0] m_core_ddat_credit,

    // Memory ports, AXI4 masters (port p serves slices 4p to 4p+3)
    output wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_awvalid,
    input  wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_awready,
    output wire [  `HYL_NUM_MEM_PORTS*`HYL_MEM_ID_W-1:0] m_mem_awid,
    output wire [      `HYL_NUM_MEM_PORTS*`HYL_PA_W-1:0] m_mem_awaddr,
    output wire [              `HYL_NUM_MEM_PORTS*8-1:0] m_mem_awlen,
    output wire [              `HYL_NUM_MEM_PORTS*3-1:0] m_mem_awsize,
    output wire [              `HYL_NUM_MEM_PORTS*2-1:0] m_mem_awburst,
    output wire [              `HYL_NUM_MEM_PORTS*4-1:0] m_mem_awcache,
    output wire [              `HYL_NUM_MEM_PORTS*3-1:0] m_mem_awprot,
    output wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_wvalid,
    input  wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_wready,
    output wire [`HYL_NUM_MEM_PORTS*`HYL_MEM_DATA_W-1:0] m_mem_wdata,
    output wire [             `HYL_NUM_MEM_PORTS*64-1:0] m_mem_wstrb,
    output wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_wlast,
    input  wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_bvalid,
    output wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_bready,
    input  wire [  `HYL_NUM_MEM_PORTS*`HYL_MEM_ID_W-1:0] m_mem_bid,
    input  wire [              `HYL_NUM_MEM_PORTS*2-1:0] m_mem_bresp,
    output wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_arvalid,
    input  wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_arready,
    output wire [  `HYL_NUM_MEM_PORTS*`HYL_MEM_ID_W-1:0] m_mem_arid,
    output wire [      `HYL_NUM_MEM_PORTS*`HYL_PA_W-1:0] m_mem_araddr,
    output wire [              `HYL_NUM_MEM_PORTS*8-1:0] m_mem_arlen,
    output wire [              `HYL_NUM_MEM_PORTS*3-1:0] m_mem_arsize,
    output wire [              `HYL_NUM_MEM_PORTS*2-1:0] m_mem_arburst,
    output wire [              `HYL_NUM_MEM_PORTS*4-1:0] m_mem_arcache,
    output wire [              `HYL_NUM_MEM_PORTS*3-1:0] m_mem_arprot,
    input  wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_rvalid,
    output wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_rready,
    input  wire [  `HYL_NUM_MEM_PORTS*`HYL_MEM_ID_W-1:0] m_mem_rid,
    input  wire [`HYL_NUM_MEM_PORTS*`HYL_MEM_DATA_W-1:0] m_mem_rdata,
    input  wire [              `HYL_NUM_MEM_PORTS*2-1:0] m_mem_rresp,
    input  wire [                `HYL_NUM_MEM_PORTS-1:0] m_mem_rlast,

    // Coherent I/O port, AXI4 slave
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

    // Configuration, APB
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`HYL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire irq
);

  localparam NS = `HYL_NUM_SLICES;
  localparam NA = `HYL_NUM_AGENTS;
  localparam SPP = `HYL_SLICES_PER_PORT;
  localparam REQ_IN_W = `HYL_AGENT_W + `HYL_REQ_W;
  localparam URSP_IN_W = `HYL_AGENT_W + `HYL_URSP_W;
  localparam SRSP_IN_W = `HYL_AGENT_W + `HYL_SRSP_W;
  localparam UDAT_IN_W = `HYL_AGENT_W + `HYL_UDAT_W;
  localparam SNP_OUT_W = `HYL_CORE_W + `HYL_SNP_W;
  localparam DRSP_OUT_W = `HYL_AGENT_W + `HYL_DRSP_W;
  localparam WR_ID_W = 5;
  localparam ECC_BANK_W = 2;
  localparam ECC_ROW_W = 13;
  localparam LEN_W = 8;
  localparam SIZE_W = 3;
  localparam BURST_W = 2;
  localparam CACHE_W = 4;
  localparam PROT_W = 3;
  localparam RESP_W = 2;
  localparam STRB_W = `HYL_MEM_DATA_W / 8;

  // I/O bridge as agent 8
  wire io_req_valid;
  wire [`HYL_REQ_W-1:0] io_req_flit;
  wire io_ursp_valid;
  wire [`HYL_URSP_W-1:0] io_ursp_flit;
  wire io_srsp_valid;
  wire [`HYL_SRSP_W-1:0] io_srsp_flit;
  wire io_udat_valid;
  wire [`HYL_UDAT_W-1:0] io_udat_flit;
  wire io_drsp_credit;
  wire io_ddat_credit;

  // Fabric, agent side
  wire [NA-1:0] agent_req_credit;
  wire [NA-1:0] agent_ursp_credit;
  wire [NA-1:0] agent_srsp_credit;
  wire [NA-1:0] agent_udat_credit;
  wire [NA-1:0] agent_drsp_valid;
  wire [NA*`HYL_DRSP_W-1:0] agent_drsp_flit;
  wire [NA-1:0] agent_ddat_valid;
  wire [NA*`HYL_DDAT_W-1:0] agent_ddat_flit;

  // Fabric, slice side
  wire [NS-1:0] slice_init_done;
  wire [NS-1:0] slice_req_valid;
  wire [NS-1:0] slice_req_ready;
  wire [NS*REQ_IN_W-1:0] slice_req_flit;
  wire [NS-1:0] slice_ursp_valid;
  wire [NS-1:0] slice_ursp_ready;
  wire [NS*URSP_IN_W-1:0] slice_ursp_flit;
  wire [NS-1:0] slice_srsp_valid;
  wire [NS-1:0] slice_srsp_ready;
  wire [NS*SRSP_IN_W-1:0] slice_srsp_flit;
  wire [NS-1:0] slice_udat_valid;
  wire [NS-1:0] slice_udat_ready;
  wire [NS*UDAT_IN_W-1:0] slice_udat_flit;
  wire [NS-1:0] slice_snp_valid;
  wire [NS-1:0] slice_snp_ready;
  wire [NS*SNP_OUT_W-1:0] slice_snp_flit;
  wire [NS-1:0] slice_drsp_valid;
  wire [NS-1:0] slice_drsp_ready;
  wire [NS*DRSP_OUT_W-1:0] slice_drsp_flit;
  wire [NS*NA-1:0] slice_ddat_req;
  wire [NS-1:0] slice_ddat_go;
  wire [NS*`HYL_AGENT_W-1:0] slice_ddat_go_agent;
  wire [NS-1:0] slice_ddat_valid;
  wire [NS*`HYL_DDAT_W-1:0] slice_ddat_flit;

  // Slice memory side
  wire [NS-1:0] slice_mem_rd_valid;
  wire [NS-1:0] slice_mem_rd_ready;
  wire [NS*`HYL_ENTRY_W-1:0] slice_mem_rd_id;
  wire [NS*`HYL_LINE_W-1:0] slice_mem_rd_line;
  wire [NS-1:0] slice_mem_rdata_valid;
  wire [NS-1:0] slice_mem_rdata_ready;
  wire [NS*`HYL_ENTRY_W-1:0] slice_mem_rdata_id;
  wire [NS*`HYL_MEM_DATA_W-1:0] slice_mem_rdata;
  wire [NS-1:0] slice_mem_rdata_err;
  wire [NS-1:0] slice_mem_wr_valid;
  wire [NS-1:0] slice_mem_wr_ready;
  wire [NS*WR_ID_W-1:0] slice_mem_wr_id;
  wire [NS*`HYL_LINE_W-1:0] slice_mem_wr_line;
  wire [NS*`HYL_MEM_DATA_W-1:0] slice_mem_wr_data;
  wire [NS-1:0] slice_mem_wresp_valid;
  wire [NS*WR_ID_W-1:0] slice_mem_wresp_id;
  wire [NS-1:0] slice_mem_wresp_err;

  // Configuration and status
  wire [`HYL_COS_MASKS_W-1:0] cfg_cos_masks;
  wire [`HYL_WAYS-1:0] cfg_io_mask;
  wire [1:0] cfg_repl_mode;
  wire cfg_mask_update;
  wire [NS*`HYL_EVT_W-1:0] slice_evt;
  wire [NS-1:0] slice_ecc_err_valid;
  wire [NS*ECC_BANK_W-1:0] slice_ecc_err_bank;
  wire [NS*ECC_ROW_W-1:0] slice_ecc_err_row;
  wire [NS-1:0] slice_mem_wr_err;

  // Maintenance broadcast and per-slice completion
  localparam FILTER_WAYS = `HYL_FILTER_WAYS;
  wire maint_start;
  wire maint_flush;
  wire maint_range;
  wire [SET_W-1:0] maint_first_set;
  wire [SET_W-1:0] maint_last_set;
  wire [`HYL_WAYS-1:0] maint_llc_ways;
  wire [FILTER_WAYS-1:0] maint_filter_ways;
  wire [`HYL_LINE_W-1:0] maint_first_line;
  wire [`HYL_LINE_W-1:0] maint_last_line;
  wire [NS-1:0] slice_maint_done;

  genvar i;
  genvar p;

  // Agent vectors: cores in the low part, the bridge on top
  assign s_core_req_credit  = agent_req_credit[`HYL_NUM_CORES-1:0];
  assign s_core_ursp_credit = agent_ursp_credit[`HYL_NUM_CORES-1:0];
  assign s_core_srsp_credit = agent_srsp_credit[`HYL_NUM_CORES-1:0];
  assign s_core_udat_credit = agent_udat_credit[`HYL_NUM_CORES-1:0];
  assign m_core_drsp_valid  = agent_drsp_valid[`HYL_NUM_CORES-1:0];
  assign m_core_drsp_flit   = agent_drsp_flit[`HYL_NUM_CORES*`HYL_DRSP_W-1:0];
  assign m_core_ddat_valid  = agent_ddat_valid[`HYL_NUM_CORES-1:0];
  assign m_core_ddat_flit   = agent_ddat_flit[`HYL_NUM_CORES*`HYL_DDAT_W-1:0];

  hyl_fabric u_fabric (
      .clk            (clk),
      .rst            (rst),
      .slice_init_done(slice_init_done),
      .s_req_valid    ({io_req_valid, s_core_req_valid}),
      .s_req_flit     ({io_req_flit, s_core_req_flit}),
      .s_req_credit   (agent_req_credit),
      .s_ursp_valid   ({io_ursp_valid, s_core_ursp_valid}),
      .s_ursp_flit    ({io_ursp_flit, s_core_ursp_flit}),
      .s_ursp_credit  (agent_ursp_credit),
      .s_srsp_valid   ({io_srsp_valid, s_core_srsp_valid}),
      .s_srsp_flit    ({io_srsp_flit, s_core_srsp_flit}),
      .s_srsp_credit  (agent_srsp_credit),
      .s_udat_valid   ({io_udat_valid, s_core_udat_valid}),
      .s_udat_flit    ({io_udat_flit, s_core_udat_flit}),
      .s_udat_credit  (agent_udat_credit),
      .m_snp_valid    (m_core_snp_valid),
      .m_snp_flit     (m_core_snp_flit),
      .m_snp_credit   (m_core_snp_credit),
      .m_drsp_valid   (agent_drsp_valid),
      .m_drsp_flit    (agent_drsp_flit),
      .m_drsp_credit  ({io_drsp_credit, m_core_drsp_credit}),
      .m_ddat_valid   (agent_ddat_valid),
      .m_ddat_flit    (agent_ddat_flit),
      .m_ddat_credit  ({io_ddat_credit, m_core_ddat_credit}),
      .m_req_valid    (slice_req_valid),
      .m_req_ready    (slice_req_ready),
      .m_req_flit     (slice_req_flit),
      .m_ursp_valid   (slice_ursp_valid),
      .m_ursp_ready   (slice_ursp_ready),
      .m_ursp_flit    (slice_ursp_flit),
      .m_srsp_valid   (slice_srsp_valid),
      .m_srsp_ready   (slice_srsp_ready),
      .m_srsp_flit    (slice_srsp_flit),
      .m_udat_valid   (slice_udat_valid),
      .m_udat_ready   (slice_udat_ready),
      .m_udat_flit    (slice_udat_flit),
      .s_snp_valid    (slice_snp_valid),
      .s_snp_ready    (slice_snp_ready),
      .s_snp_flit     (slice_snp_flit),
      .s_drsp_valid   (slice_drsp_valid),
      .s_drsp_ready   (slice_drsp_ready),
      .s_drsp_flit    (slice_drsp_flit),
      .s_ddat_req     (slice_ddat_req),
      .s_ddat_go      (slice_ddat_go),
      .s_ddat_go_agent(slice_ddat_go_agent),
      .s_ddat_valid   (slice_ddat_valid),
      .s_ddat_flit    (slice_ddat_flit)
  );

  // Slices
  generate
    for (i = 0; i < NS; i = i + 1) begin : g_slice
      hyl_slice #(
          .SLICE_ID   (i),
          .INCLUSIVE  (INCLUSIVE),
          .SET_W      (SET_W),
          .FILTER_WAYS(FILTER_WAYS)
      ) u_slice (
          .clk              (clk),
          .rst              (rst),
          .init_done        (slice_init_done[i]),
          .s_req_valid      (slice_req_valid[i]),
          .s_req_ready      (slice_req_ready[i]),
          .s_req_flit       (slice_req_flit[i*REQ_IN_W+:REQ_IN_W]),
          .s_ursp_valid     (slice_ursp_valid[i]),
          .s_ursp_ready     (slice_ursp_ready[i]),
          .s_ursp_flit      (slice_ursp_flit[i*URSP_IN_W+:URSP_IN_W]),
          .s_srsp_valid     (slice_srsp_valid[i]),
          .s_srsp_ready     (slice_srsp_ready[i]),
          .s_srsp_flit      (slice_srsp_flit[i*SRSP_IN_W+:SRSP_IN_W]),
          .s_udat_valid     (slice_udat_valid[i]),
          .s_udat_ready     (slice_udat_ready[i]),
          .s_udat_flit      (slice_udat_flit[i*UDAT_IN_W+:UDAT_IN_W]),
          .m_snp_valid      (slice_snp_valid[i]),
          .m_snp_ready      (slice_snp_ready[i]),
          .m_snp_flit       (slice_snp_flit[i*SNP_OUT_W+:SNP_OUT_W]),
          .m_drsp_valid     (slice_drsp_valid[i]),
          .m_drsp_ready     (slice_drsp_ready[i]),
          .m_drsp_flit      (slice_drsp_flit[i*DRSP_OUT_W+:DRSP_OUT_W]),
          .m_ddat_req       (slice_ddat_req[i*NA+:NA]),
          .m_ddat_go        (slice_ddat_go[i]),
          .m_ddat_go_agent  (slice_ddat_go_agent[i*`HYL_AGENT_W+:`HYL_AGENT_W]),
          .m_ddat_valid     (slice_ddat_valid[i]),
          .m_ddat_flit      (slice_ddat_flit[i*`HYL_DDAT_W+:`HYL_DDAT_W]),
          .m_mem_rd_valid   (slice_mem_rd_valid[i]),
          .m_mem_rd_ready   (slice_mem_rd_ready[i]),
          .m_mem_rd_id      (slice_mem_rd_id[i*`HYL_ENTRY_W+:`HYL_ENTRY_W]),
          .m_mem_rd_line    (slice_mem_rd_line[i*`HYL_LINE_W+:`HYL_LINE_W]),
          .s_mem_rdata_valid(slice_mem_rdata_valid[i]),
          .s_mem_rdata_ready(slice_mem_rdata_ready[i]),
          .s_mem_rdata_id   (slice_mem_rdata_id[i*`HYL_ENTRY_W+:`HYL_ENTRY_W]),
          .s_mem_rdata      (slice_mem_rdata[i*`HYL_MEM_DATA_W+:`HYL_MEM_DATA_W]),
          .s_mem_rdata_err  (slice_mem_rdata_err[i]),
          .m_mem_wr_valid   (slice_mem_wr_valid[i]),
          .m_mem_wr_ready   (slice_mem_wr_ready[i]),
          .m_mem_wr_id      (slice_mem_wr_id[i*WR_ID_W+:WR_ID_W]),
          .m_mem_wr_line    (slice_mem_wr_line[i*`HYL_LINE_W+:`HYL_LINE_W]),
          .m_mem_wr_data    (slice_mem_wr_data[i*`HYL_MEM_DATA_W+:`HYL_MEM_DATA_W]),
          .s_mem_wresp_valid(slice_mem_wresp_valid[i]),
          .s_mem_wresp_id   (slice_mem_wresp_id[i*WR_ID_W+:WR_ID_W]),
          .s_mem_wresp_err  (slice_mem_wresp_err[i]),
          .cfg_cos_masks    (cfg_cos_masks),
          .cfg_io_mask      (cfg_io_mask),
          .cfg_repl_mode    (cfg_repl_mode),
          .cfg_mask_update  (cfg_mask_update),
          .maint_start      (maint_start),
          .maint_flush      (maint_flush),
          .maint_range      (maint_range),
          .maint_first_set  (maint_first_set),
          .maint_last_set   (maint_last_set),
          .maint_llc_ways   (maint_llc_ways),
          .maint_filter_ways(maint_filter_ways),
          .maint_first_line (maint_first_line),
          .maint_last_line  (maint_last_line),
          .maint_done       (slice_maint_done[i]),
          .evt              (slice_evt[i*`HYL_EVT_W+:`HYL_EVT_W]),
          .ecc_err_valid    (slice_ecc_err_valid[i]),
          .ecc_err_bank     (slice_ecc_err_bank[i*ECC_BANK_W+:ECC_BANK_W]),
          .ecc_err_row      (slice_ecc_err_row[i*ECC_ROW_W+:ECC_ROW_W]),
          .mem_wr_err       (slice_mem_wr_err[i])
      );
    end
  endgenerate

  // Memory ports, four slices each
  generate
    for (p = 0; p < `HYL_NUM_MEM_PORTS; p = p + 1) begin : g_mem_port
      hyl_axi_mem_port u_mem_port (
          .clk                (clk),
          .rst                (rst),
          .s_slice_rd_valid   (slice_mem_rd_valid[p*SPP+:SPP]),
          .s_slice_rd_ready   (slice_mem_rd_ready[p*SPP+:SPP]),
          .s_slice_rd_id      (slice_mem_rd_id[p*SPP*`HYL_ENTRY_W+:SPP*`HYL_ENTRY_W]),
          .s_slice_rd_line    (slice_mem_rd_line[p*SPP*`HYL_LINE_W+:SPP*`HYL_LINE_W]),
          .m_slice_rdata_valid(slice_mem_rdata_valid[p*SPP+:SPP]),
          .m_slice_rdata_ready(slice_mem_rdata_ready[p*SPP+:SPP]),
          .m_slice_rdata_id   (slice_mem_rdata_id[p*SPP*`HYL_ENTRY_W+:SPP*`HYL_ENTRY_W]),
          .m_slice_rdata      (slice_mem_rdata[p*SPP*`HYL_MEM_DATA_W+:SPP*`HYL_MEM_DATA_W]),
          .m_slice_rdata_err  (slice_mem_rdata_err[p*SPP+:SPP]),
          .s_slice_wr_valid   (slice_mem_wr_valid[p*SPP+:SPP]),
          .s_slice_wr_ready   (slice_mem_wr_ready[p*SPP+:SPP]),
          .s_slice_wr_id      (slice_mem_wr_id[p*SPP*WR_ID_W+:SPP*WR_ID_W]),
          .s_slice_wr_line    (slice_mem_wr_line[p*SPP*`HYL_LINE_W+:SPP*`HYL_LINE_W]),
          .s_slice_wr_data    (slice_mem_wr_data[p*SPP*`HYL_MEM_DATA_W+:SPP*`HYL_MEM_DATA_W]),
          .m_slice_wresp_valid(slice_mem_wresp_valid[p*SPP+:SPP]),
          .m_slice_wresp_id   (slice_mem_wresp_id[p*SPP*WR_ID_W+:SPP*WR_ID_W]),
          .m_slice_wresp_err  (slice_mem_wresp_err[p*SPP+:SPP]),
          .m_mem_awvalid      (m_mem_awvalid[p]),
          .m_mem_awready      (m_mem_awready[p]),
          .m_mem_awid         (m_mem_awid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
          .m_mem_awaddr       (m_mem_awaddr[p*`HYL_PA_W+:`HYL_PA_W]),
          .m_mem_awlen        (m_mem_awlen[p*LEN_W+:LEN_W]),
          .m_mem_awsize       (m_mem_awsize[p*SIZE_W+:SIZE_W]),
          .m_mem_awburst      (m_mem_awburst[p*BURST_W+:BURST_W]),
          .m_mem_awcache      (m_mem_awcache[p*CACHE_W+:CACHE_W]),
          .m_mem_awprot       (m_mem_awprot[p*PROT_W+:PROT_W]),
          .m_mem_wvalid       (m_mem_wvalid[p]),
          .m_mem_wready       (m_mem_wready[p]),
          .m_mem_wdata        (m_mem_wdata[p*`HYL_MEM_DATA_W+:`HYL_MEM_DATA_W]),
          .m_mem_wstrb        (m_mem_wstrb[p*STRB_W+:STRB_W]),
          .m_mem_wlast        (m_mem_wlast[p]),
          .m_mem_bvalid       (m_mem_bvalid[p]),
          .m_mem_bready       (m_mem_bready[p]),
          .m_mem_bid          (m_mem_bid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
          .m_mem_bresp        (m_mem_bresp[p*RESP_W+:RESP_W]),
          .m_mem_arvalid      (m_mem_arvalid[p]),
          .m_mem_arready      (m_mem_arready[p]),
          .m_mem_arid         (m_mem_arid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
          .m_mem_araddr       (m_mem_araddr[p*`HYL_PA_W+:`HYL_PA_W]),
          .m_mem_arlen        (m_mem_arlen[p*LEN_W+:LEN_W]),
          .m_mem_arsize       (m_mem_arsize[p*SIZE_W+:SIZE_W]),
          .m_mem_arburst      (m_mem_arburst[p*BURST_W+:BURST_W]),
          .m_mem_arcache      (m_mem_arcache[p*CACHE_W+:CACHE_W]),
          .m_mem_arprot       (m_mem_arprot[p*PROT_W+:PROT_W]),
          .m_mem_rvalid       (m_mem_rvalid[p]),
          .m_mem_rready       (m_mem_rready[p]),
          .m_mem_rid          (m_mem_rid[p*`HYL_MEM_ID_W+:`HYL_MEM_ID_W]),
          .m_mem_rdata        (m_mem_rdata[p*`HYL_MEM_DATA_W+:`HYL_MEM_DATA_W]),
          .m_mem_rresp        (m_mem_rresp[p*RESP_W+:RESP_W]),
          .m_mem_rlast        (m_mem_rlast[p])
      );
    end
  endgenerate

  // Coherent I/O port
  hyl_io_bridge u_io_bridge (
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
      .s_io_awcache (s_io_awcache),
      .s_io_awprot  (s_io_awprot),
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
      .s_io_arcache (s_io_arcache),
      .s_io_arprot  (s_io_arprot),
      .s_io_rvalid  (s_io_rvalid),
      .s_io_rready  (s_io_rready),
      .s_io_rid     (s_io_rid),
      .s_io_rdata   (s_io_rdata),
      .s_io_rresp   (s_io_rresp),
      .s_io_rlast   (s_io_rlast),
      .m_req_valid  (io_req_valid),
      .m_req_flit   (io_req_flit),
      .m_req_credit (agent_req_credit[`HYL_NUM_CORES]),
      .m_ursp_valid (io_ursp_valid),
      .m_ursp_flit  (io_ursp_flit),
      .m_ursp_credit(agent_ursp_credit[`HYL_NUM_CORES]),
      .m_srsp_valid (io_srsp_valid),
      .m_srsp_flit  (io_srsp_flit),
      .m_srsp_credit(agent_srsp_credit[`HYL_NUM_CORES]),
      .m_udat_valid (io_udat_valid),
      .m_udat_flit  (io_udat_flit),
      .m_udat_credit(agent_udat_credit[`HYL_NUM_CORES]),
      .s_drsp_valid (agent_drsp_valid[`HYL_NUM_CORES]),
      .s_drsp_flit  (agent_drsp_flit[`HYL_NUM_CORES*`HYL_DRSP_W+:`HYL_DRSP_W]),
      .s_drsp_credit(io_drsp_credit),
      .s_ddat_valid (agent_ddat_valid[`HYL_NUM_CORES]),
      .s_ddat_flit  (agent_ddat_flit[`HYL_NUM_CORES*`HYL_DDAT_W+:`HYL_DDAT_W]),
      .s_ddat_credit(io_ddat_credit)
  );

  // Configuration registers
  hyl_apb_regs #(
      .INCLUSIVE  (INCLUSIVE),
      .SET_W      (SET_W),
      .FILTER_WAYS(FILTER_WAYS)
  ) u_apb_regs (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .cfg_cos_masks    (cfg_cos_masks),
      .cfg_io_mask      (cfg_io_mask),
      .cfg_repl_mode    (cfg_repl_mode),
      .cfg_mask_update  (cfg_mask_update),
      .evt              (slice_evt),
      .ecc_err_valid    (slice_ecc_err_valid),
      .ecc_err_bank     (slice_ecc_err_bank),
      .ecc_err_row      (slice_ecc_err_row),
      .mem_wr_err       (slice_mem_wr_err),
      .maint_start      (maint_start),
      .maint_flush      (maint_flush),
      .maint_range      (maint_range),
      .maint_first_set  (maint_first_set),
      .maint_last_set   (maint_last_set),
      .maint_llc_ways   (maint_llc_ways),
      .maint_filter_ways(maint_filter_ways),
      .maint_first_line (maint_first_line),
      .maint_last_line  (maint_last_line),
      .maint_done       (slice_maint_done)
  );

endmodule
