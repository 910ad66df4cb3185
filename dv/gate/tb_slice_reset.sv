`include "hyl_defs.vh"

// Slice netlist from unknown state: reset, then every control output known
module tb_slice_reset;

  localparam RESET_CYCLES = 300;
  localparam WATCH_CYCLES = 200;
  localparam SET_W = 5;
  localparam FILTER_WAYS = 12;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1250 clk = ~clk;

  wire init_done;
  wire s_req_ready;
  wire s_ursp_ready;
  wire s_srsp_ready;
  wire s_udat_ready;
  wire m_snp_valid;
  wire [`HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit;
  wire m_drsp_valid;
  wire [`HYL_AGENT_W+`HYL_DRSP_W-1:0] m_drsp_flit;
  wire [`HYL_NUM_AGENTS-1:0] m_ddat_req;
  wire m_ddat_valid;
  wire [`HYL_DDAT_W-1:0] m_ddat_flit;
  wire m_mem_rd_valid;
  wire [`HYL_ENTRY_W-1:0] m_mem_rd_id;
  wire [`HYL_LINE_W-1:0] m_mem_rd_line;
  wire s_mem_rdata_ready;
  wire m_mem_wr_valid;
  wire [4:0] m_mem_wr_id;
  wire [`HYL_LINE_W-1:0] m_mem_wr_line;
  wire [`HYL_MEM_DATA_W-1:0] m_mem_wr_data;
  wire [`HYL_EVT_W-1:0] evt;
  wire ecc_err_valid;
  wire [1:0] ecc_err_bank;
  wire [12:0] ecc_err_row;
  wire mem_wr_err;
  wire maint_done;

  hyl_slice dut (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_req_valid      (1'b0),
      .s_req_ready      (s_req_ready),
      .s_req_flit       ({(`HYL_AGENT_W + `HYL_REQ_W) {1'b0}}),
      .s_ursp_valid     (1'b0),
      .s_ursp_ready     (s_ursp_ready),
      .s_ursp_flit      ({(`HYL_AGENT_W + `HYL_URSP_W) {1'b0}}),
      .s_srsp_valid     (1'b0),
      .s_srsp_ready     (s_srsp_ready),
      .s_srsp_flit      ({(`HYL_AGENT_W + `HYL_SRSP_W) {1'b0}}),
      .s_udat_valid     (1'b0),
      .s_udat_ready     (s_udat_ready),
      .s_udat_flit      ({(`HYL_AGENT_W + `HYL_UDAT_W) {1'b0}}),
      .m_snp_valid      (m_snp_valid),
      .m_snp_ready      (1'b1),
      .m_snp_flit       (m_snp_flit),
      .m_drsp_valid     (m_drsp_valid),
      .m_drsp_ready     (1'b1),
      .m_drsp_flit      (m_drsp_flit),
      .m_ddat_req       (m_ddat_req),
      .m_ddat_go        (1'b0),
      .m_ddat_go_agent  ({`HYL_AGENT_W{1'b0}}),
      .m_ddat_valid     (m_ddat_valid),
      .m_ddat_flit      (m_ddat_flit),
      .m_mem_rd_valid   (m_mem_rd_valid),
      .m_mem_rd_ready   (1'b1),
      .m_mem_rd_id      (m_mem_rd_id),
      .m_mem_rd_line    (m_mem_rd_line),
      .s_mem_rdata_valid(1'b0),
      .s_mem_rdata_ready(s_mem_rdata_ready),
      .s_mem_rdata_id   ({`HYL_ENTRY_W{1'b0}}),
      .s_mem_rdata      ({`HYL_MEM_DATA_W{1'b0}}),
      .s_mem_rdata_err  (1'b0),
      .m_mem_wr_valid   (m_mem_wr_valid),
      .m_mem_wr_ready   (1'b1),
      .m_mem_wr_id      (m_mem_wr_id),
      .m_mem_wr_line    (m_mem_wr_line),
      .m_mem_wr_data    (m_mem_wr_data),
      .s_mem_wresp_valid(1'b0),
      .s_mem_wresp_id   (5'd0),
      .s_mem_wresp_err  (1'b0),
      .cfg_cos_masks    ({`HYL_COS_MASKS_W{1'b1}}),
      .cfg_io_mask      ({{(`HYL_WAYS - 2) {1'b0}}, 2'b11}),
      .cfg_repl_mode    (2'd0),
      .cfg_mask_update  (1'b0),
      .maint_start      (1'b0),
      .maint_flush      (1'b0),
      .maint_range      (1'b0),
      .maint_first_set  ({SET_W{1'b0}}),
      .maint_last_set   ({SET_W{1'b0}}),
      .maint_llc_ways   ({`HYL_WAYS{1'b0}}),
      .maint_filter_ways({FILTER_WAYS{1'b0}}),
      .maint_first_line ({`HYL_LINE_W{1'b0}}),
      .maint_last_line  ({`HYL_LINE_W{1'b0}}),
      .maint_done       (maint_done),
      .evt              (evt),
      .ecc_err_valid    (ecc_err_valid),
      .ecc_err_bank     (ecc_err_bank),
      .ecc_err_row      (ecc_err_row),
      .mem_wr_err       (mem_wr_err)
  );

  wire [`HYL_NUM_AGENTS+`HYL_EVT_W+13:0] control = {
    init_done, s_req_ready, s_ursp_ready, s_srsp_ready, s_udat_ready,
    m_snp_valid, m_drsp_valid, m_ddat_req, m_ddat_valid, m_mem_rd_valid,
    s_mem_rdata_ready, m_mem_wr_valid, maint_done, evt, ecc_err_valid, mem_wr_err
  };

  integer cycle;
  integer unknown_cycles = 0;
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #100 rst = 1'b0;
    for (cycle = 0; cycle < WATCH_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) begin
          $display("cycle %0d after reset: control outputs %b", cycle, control);
        end
      end
    end
    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles, WATCH_CYCLES);
    end else begin
      $display("PASS: every control output known for %0d cycles after reset (init_done %b)", WATCH_CYCLES, init_done);
    end
    $finish;
  end

endmodule
