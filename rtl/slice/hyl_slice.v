`include "hyl_defs.vh"

// One LLC slice: the tracker, the tag side (hyl_slice_pipe, with the tag
// pipeline, coherence engine, replacement and tag SRAMs), the data array and
// buffer, and the memory handler. The non-inclusive build's snoop filter sits
// in the tag pipeline, and the maintenance walker runs scan passes and cleans
// or flushes through the tracker.
module hyl_slice #(
    parameter SLICE_ID = 0,
    parameter INCLUSIVE = 1,
    parameter SET_W = `HYL_SET_W,
    parameter FILTER_WAYS = `HYL_FILTER_WAYS
) (
    input wire clk,
    input wire rst,

    output wire init_done,

    input  wire                                s_req_valid,
    output wire                                s_req_ready,
    input  wire [ `HYL_AGENT_W+`HYL_REQ_W-1:0] s_req_flit,
    input  wire                                s_ursp_valid,
    output wire                                s_ursp_ready,
    input  wire [`HYL_AGENT_W+`HYL_URSP_W-1:0] s_ursp_flit,
    input  wire                                s_srsp_valid,
    output wire                                s_srsp_ready,
    input  wire [`HYL_AGENT_W+`HYL_SRSP_W-1:0] s_srsp_flit,
    input  wire                                s_udat_valid,
    output wire                                s_udat_ready,
    input  wire [`HYL_AGENT_W+`HYL_UDAT_W-1:0] s_udat_flit,
    output wire                                m_snp_valid,
    input  wire                                m_snp_ready,
    output wire [  `HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit,
    output wire                                m_drsp_valid,
    input  wire                                m_drsp_ready,
    output wire [`HYL_AGENT_W+`HYL_DRSP_W-1:0] m_drsp_flit,

    output wire [`HYL_NUM_AGENTS-1:0] m_ddat_req,
    input  wire                       m_ddat_go,
    input  wire [   `HYL_AGENT_W-1:0] m_ddat_go_agent,
    output wire                       m_ddat_valid,
    output wire [    `HYL_DDAT_W-1:0] m_ddat_flit,

    output wire                       m_mem_rd_valid,
    input  wire                       m_mem_rd_ready,
    output wire [   `HYL_ENTRY_W-1:0] m_mem_rd_id,
    output wire [    `HYL_LINE_W-1:0] m_mem_rd_line,
    input  wire                       s_mem_rdata_valid,
    output wire                       s_mem_rdata_ready,
    input  wire [   `HYL_ENTRY_W-1:0] s_mem_rdata_id,
    input  wire [`HYL_MEM_DATA_W-1:0] s_mem_rdata,
    input  wire                       s_mem_rdata_err,
    output wire                       m_mem_wr_valid,
    input  wire                       m_mem_wr_ready,
    output wire [                4:0] m_mem_wr_id,
    output wire [    `HYL_LINE_W-1:0] m_mem_wr_line,
    output wire [`HYL_MEM_DATA_W-1:0] m_mem_wr_data,
    input  wire                       s_mem_wresp_valid,
    input  wire [                4:0] s_mem_wresp_id,
    input  wire                       s_mem_wresp_err,

    input wire [`HYL_COS_MASKS_W-1:0] cfg_cos_masks,
    input wire [       `HYL_WAYS-1:0] cfg_io_mask,
    input wire [                 1:0] cfg_repl_mode,
    input wire                        cfg_mask_update,

    input  wire                   maint_start,
    input  wire                   maint_flush,
    input  wire                   maint_range,
    input  wire [      SET_W-1:0] maint_first_set,
    input  wire [      SET_W-1:0] maint_last_set,
    input  wire [  `HYL_WAYS-1:0] maint_llc_ways,
    input  wire [FILTER_WAYS-1:0] maint_filter_ways,
    input  wire [`HYL_LINE_W-1:0] maint_first_line,
    input  wire [`HYL_LINE_W-1:0] maint_last_line,
    output wire                   maint_done,

    output wire [`HYL_EVT_W-1:0] evt,
    output wire                  ecc_err_valid,
    output wire [           1:0] ecc_err_bank,
    output wire [          12:0] ecc_err_row,
    output wire                  mem_wr_err
);

  // Verification hooks, read by the bound monitor and kept by the gate-level
  // testbench's synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  `HYL_GATE_KEEP wire commit_valid;
  `HYL_GATE_KEEP wire [`HYL_ID_W-1:0] commit_entry;
  `HYL_GATE_KEEP wire [`HYL_LINE_W-1:0] commit_line;
  `HYL_GATE_KEEP wire [`HYL_TXN_W-1:0] commit_txn;
  `HYL_GATE_KEEP wire [`HYL_AGENT_W-1:0] commit_agent;
  `HYL_GATE_KEEP wire [1:0] commit_grant;
  `HYL_GATE_KEEP wire [`HYL_NUM_CORES-1:0] commit_presence;
  `HYL_GATE_KEEP wire commit_excl;
  `HYL_GATE_KEEP wire commit_llc_dirty;
  `HYL_GATE_KEEP wire alloc_valid;
  `HYL_GATE_KEEP wire [`HYL_ID_W-1:0] alloc_entry;
  `HYL_GATE_KEEP wire retire_valid;
  `HYL_GATE_KEEP wire [`HYL_ID_W-1:0] retire_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tracker and pipeline
  localparam PASS_SOURCES = `HYL_ENTRIES + `HYL_NUM_CORES;

  wire [PASS_SOURCES-1:0] req_want;
  wire [PASS_SOURCES-1:0] arb_grant;
  wire [2*PASS_SOURCES-1:0] req_class;
  wire [`HYL_DUSE_W*PASS_SOURCES-1:0] req_duse;
  wire [`HYL_PASS_W*PASS_SOURCES-1:0] req_kind;
  wire [`HYL_LINE_W*PASS_SOURCES-1:0] req_line;
  wire [SET_W-1:0] d_set;
  wire [`HYL_ID_W-1:0] d_id;
  wire [PASS_SOURCES-1:0] req_set_member;
  wire [5*PASS_SOURCES-1:0] req_front_class;
  wire [`HYL_ENTRIES-1:0] req_front_filter;
  wire [`HYL_ENTRIES-1:0] ent_holds;
  wire [`HYL_WAY_W*`HYL_ENTRIES-1:0] ent_way;

  wire s1_valid;
  wire [`HYL_ID_W-1:0] s1_id;
  wire [`HYL_LINE_W-1:0] s1_line;
  wire s1_head;
  wire [`HYL_AGENT_W-1:0] s1_agent;
  wire [2:0] s1_op;
  wire [`HYL_COS_W-1:0] s1_cos;
  wire [`HYL_WAY_W-1:0] s1_way;
  wire [`HYL_WB_W-1:0] s1_wb_index;
  wire s1_snp_data;
  wire s1_snp_dirty;
  wire s1_snp_kept;
  wire s1_comp_mode;
  wire s1_fill_err;
  wire s1_set_head;

  wire w_valid;
  wire [`HYL_ID_W-1:0] w_id;
  wire [`HYL_PASS_W-1:0] w_kind;
  wire [SET_W-1:0] w_set;
  wire [`HYL_ACT_W-1:0] w_act;
  wire [`HYL_WAIT_W-1:0] w_reason;
  wire w_retry;
  wire [1:0] w_grant;
  wire w_deliver;
  wire w_comp;
  wire w_commit;
  wire [`HYL_WAY_W-1:0] w_way;
  wire w_lock;
  wire [3:0] w_snp_count;
  wire w_vict;
  wire w_vict_snoop;
  wire w_vict_dirty;
  wire w_need_wb;
  wire w_need_snpq;
  wire w_mem_read;
  wire w_maint;
  wire w_hold;
  wire w_parked;
  wire w_home_write;
  wire [`HYL_SLOT_W-1:0] w_home_slot;

  wire v_valid;
  wire [`HYL_ID_W-1:0] v_id;
  wire [3:0] v_snp_count;
  wire [`HYL_LINE_W-1:0] v_line;

  wire rel_valid;
  wire [SET_W-1:0] rel_set;
  wire snpq_take;
  wire snpq_avail;
  wire commit_read_err;
  wire [`HYL_ID_W-1:0] commit_id;
  wire [`HYL_NUM_CORES-1:0] pipe_presence;

  // Wake events and the write stage's LLC hit
  wire w_llc_hit;
  wire sf_wake;
  wire wake_update;

  // Maintenance walker
  wire scan_valid;
  wire scan_ready;
  wire [SET_W-1:0] scan_set;
  wire [`HYL_WAY_W-1:0] scan_way;
  wire scan_filter;
  wire scan_rsp_valid;
  wire [SET_W-1:0] scan_rsp_set;
  wire [`HYL_WAY_W-1:0] scan_rsp_way;
  wire scan_rsp_filter;
  wire scan_rsp_hit;
  wire scan_rsp_locked;
  wire [`HYL_LINE_W-1:0] scan_rsp_line;
  wire maint_valid;
  wire maint_ready;
  wire [`HYL_LINE_W-1:0] maint_line;
  wire maint_line_flush;
  wire maint_retire;
  wire fence_start;
  wire fence_done;

  // Snoops
  wire snoop_sent;

  // Data array and buffer
  wire da_rd_valid;
  wire [1:0] da_rd_bank;
  wire [SET_W-3:0] da_rd_set;
  wire [`HYL_WAY_W-1:0] da_rd_way;
  wire [`HYL_SLOT_W-1:0] da_rd_slot;
  wire da_wr_valid;
  wire [1:0] da_wr_bank;
  wire [SET_W-3:0] da_wr_set;
  wire [`HYL_WAY_W-1:0] da_wr_way;
  wire [`HYL_SLOT_W-1:0] da_wr_slot;
  wire da_buf_wr_valid;
  wire da_buf_wr_beat;
  wire [`HYL_SLOT_W-1:0] da_buf_wr_slot;
  wire [`HYL_BEAT_W-1:0] da_buf_wr_data;
  wire da_buf_wr_err;
  wire da_buf_rd_valid;
  wire da_buf_rd_beat;
  wire [`HYL_SLOT_W-1:0] da_buf_rd_slot;
  wire [`HYL_BEAT_W-1:0] da_buf_rd_data;
  wire da_done_valid;
  wire [`HYL_SLOT_W-1:0] da_done_slot;
  wire da_done_err;
  wire ecc_corrected;
  wire write_in_3;

  wire core_wr_valid;
  wire core_wr_ready;
  wire [`HYL_SLOT_W-1:0] core_wr_slot;
  wire core_wr_beat;
  wire [`HYL_BEAT_W-1:0] core_wr_data;
  wire out_rd_valid;
  wire out_rd_ready;
  wire [`HYL_SLOT_W-1:0] out_rd_slot;
  wire out_rd_beat;
  wire out_rd_data_valid;
  wire [`HYL_BEAT_W-1:0] out_rd_data;
  wire out_rd_err;

  // Memory read completion, from the buffer's register
  wire rd_done_valid;
  wire [`HYL_ENTRY_W-1:0] rd_done_entry;
  wire rd_done_err;

  // Memory handler
  wire rd_valid;
  wire rd_ready;
  wire [`HYL_ENTRY_W-1:0] rd_entry;
  wire [`HYL_LINE_W-1:0] rd_line;
  wire wb_alloc_ready;
  wire [`HYL_WB_W-1:0] wb_alloc_index;
  wire wb_alloc_valid;
  wire wb_send_valid;
  wire [`HYL_WB_W-1:0] wb_send_index;
  wire [`HYL_LINE_W-1:0] wb_send_line;
  wire wb_cancel_valid;
  wire [`HYL_WB_W-1:0] wb_cancel_index;
  wire wb_idle;
  wire vw_reserve_valid;
  wire [`HYL_CORE_W-1:0] vw_reserve_slot;
  wire [`HYL_WB_W-1:0] vw_wb_index;
  wire vw_idle;
  wire vw_reserved;
  wire [`HYL_CORE_W-1:0] vw_slot;
  wire vw_send_valid;
  wire [`HYL_WB_W-1:0] vw_send_index;
  wire [`HYL_LINE_W-1:0] vw_send_line;
  wire mh_buf_wr_valid;
  wire mh_buf_wr_ready;
  wire [`HYL_SLOT_W-1:0] mh_buf_wr_slot;
  wire [`HYL_MEM_DATA_W-1:0] mh_buf_wr_data;
  wire mh_buf_wr_err;
  wire mh_buf_rd_valid;
  wire mh_buf_rd_ready;
  wire [`HYL_SLOT_W-1:0] mh_buf_rd_slot;
  wire mh_buf_rd_data_valid;
  wire [`HYL_MEM_DATA_W-1:0] mh_buf_rd_data;

  hyl_tracker #(
      .SLICE_ID(SLICE_ID),
      .SET_W   (SET_W)
  ) u_tracker (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_flit        (s_req_flit),
      .s_ursp_valid      (s_ursp_valid),
      .s_ursp_ready      (s_ursp_ready),
      .s_ursp_flit       (s_ursp_flit),
      .s_srsp_valid      (s_srsp_valid),
      .s_srsp_ready      (s_srsp_ready),
      .s_srsp_flit       (s_srsp_flit),
      .s_udat_valid      (s_udat_valid),
      .s_udat_ready      (s_udat_ready),
      .s_udat_flit       (s_udat_flit),
      .s_maint_valid     (maint_valid),
      .s_maint_ready     (maint_ready),
      .s_maint_line      (maint_line),
      .s_maint_flush     (maint_line_flush),
      .m_maint_retire    (maint_retire),
      .m_drsp_valid      (m_drsp_valid),
      .m_drsp_ready      (m_drsp_ready),
      .m_drsp_flit       (m_drsp_flit),
      .m_ddat_req        (m_ddat_req),
      .m_ddat_go         (m_ddat_go),
      .m_ddat_go_agent   (m_ddat_go_agent),
      .m_ddat_valid      (m_ddat_valid),
      .m_ddat_flit       (m_ddat_flit),
      .core_wr_valid     (core_wr_valid),
      .core_wr_ready     (core_wr_ready),
      .core_wr_slot      (core_wr_slot),
      .core_wr_beat      (core_wr_beat),
      .core_wr_data      (core_wr_data),
      .out_rd_valid      (out_rd_valid),
      .out_rd_ready      (out_rd_ready),
      .out_rd_slot       (out_rd_slot),
      .out_rd_beat       (out_rd_beat),
      .out_rd_data_valid (out_rd_data_valid),
      .out_rd_data       (out_rd_data),
      .out_rd_err        (out_rd_err),
      .arr_wr_valid      (da_buf_wr_valid),
      .arr_wr_beat       (da_buf_wr_beat),
      .arr_wr_slot       (da_buf_wr_slot),
      .da_done_valid     (da_done_valid),
      .da_done_slot      (da_done_slot),
      .write_in_3        (write_in_3),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd_entry          (rd_entry),
      .rd_line           (rd_line),
      .rd_done_valid     (rd_done_valid),
      .rd_done_entry     (rd_done_entry),
      .rd_done_err       (rd_done_err),
      .wb_alloc_ready    (wb_alloc_ready),
      .wb_alloc_index    (wb_alloc_index),
      .wb_alloc_valid    (wb_alloc_valid),
      .wb_send_valid     (wb_send_valid),
      .wb_send_index     (wb_send_index),
      .wb_send_line      (wb_send_line),
      .wb_cancel_valid   (wb_cancel_valid),
      .wb_cancel_index   (wb_cancel_index),
      .vw_reserve_valid  (vw_reserve_valid),
      .vw_reserve_slot   (vw_reserve_slot),
      .vw_wb_index       (vw_wb_index),
      .vw_idle           (vw_idle),
      .vw_reserved       (vw_reserved),
      .vw_slot           (vw_slot),
      .vw_index          (vw_send_index),
      .req_want          (req_want),
      .arb_grant         (arb_grant),
      .req_class         (req_class),
      .req_duse          (req_duse),
      .req_kind          (req_kind),
      .req_line          (req_line),
      .d_set             (d_set),
      .d_id              (d_id),
      .req_set_member    (req_set_member),
      .req_front_class   (req_front_class),
      .req_front_filter  (req_front_filter),
      .ent_holds         (ent_holds),
      .ent_way           (ent_way),
      .s1_valid          (s1_valid),
      .s1_id             (s1_id),
      .s1_line           (s1_line),
      .s1_head           (s1_head),
      .s1_agent          (s1_agent),
      .s1_op             (s1_op),
      .s1_cos            (s1_cos),
      .s1_way            (s1_way),
      .s1_wb_index       (s1_wb_index),
      .s1_snp_data       (s1_snp_data),
      .s1_snp_dirty      (s1_snp_dirty),
      .s1_snp_kept       (s1_snp_kept),
      .s1_comp_mode      (s1_comp_mode),
      .s1_fill_err       (s1_fill_err),
      .s1_set_head       (s1_set_head),
      .w_valid           (w_valid),
      .w_id              (w_id),
      .w_set             (w_set),
      .w_act             (w_act),
      .w_reason          (w_reason),
      .w_retry           (w_retry),
      .w_grant           (w_grant),
      .w_deliver         (w_deliver),
      .w_comp            (w_comp),
      .w_commit          (w_commit),
      .w_way             (w_way),
      .w_lock            (w_lock),
      .w_snp_count       (w_snp_count),
      .w_vict            (w_vict),
      .w_vict_snoop      (w_vict_snoop),
      .w_vict_dirty      (w_vict_dirty),
      .w_need_wb         (w_need_wb),
      .w_need_snpq       (w_need_snpq),
      .w_mem_read        (w_mem_read),
      .w_hold            (w_hold),
      .w_parked          (w_parked),
      .w_home_write      (w_home_write),
      .w_home_slot       (w_home_slot),
      .v_valid           (v_valid),
      .v_id              (v_id),
      .v_snp_count       (v_snp_count),
      .v_line            (v_line),
      .rel_valid         (rel_valid),
      .rel_set           (rel_set),
      .mask_update       (wake_update),
      .snpq_take         (snpq_take),
      .snpq_avail        (snpq_avail),
      .commit_valid      (commit_valid),
      .commit_id         (commit_id),
      .commit_read_err   (commit_read_err),
      .commit_presence_in(pipe_presence),
      .commit_line       (commit_line),
      .commit_txn        (commit_txn),
      .commit_agent      (commit_agent),
      .commit_presence   (commit_presence),
      .alloc_valid       (alloc_valid),
      .alloc_entry       (alloc_entry),
      .retire_valid      (retire_valid),
      .retire_entry      (retire_entry)
  );

  assign commit_entry = commit_id;

  hyl_slice_pipe #(
      .SLICE_ID (SLICE_ID),
      .INCLUSIVE(INCLUSIVE),
      .SET_W    (SET_W)
  ) u_pipe (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .req_want        (req_want),
      .arb_grant       (arb_grant),
      .req_class       (req_class),
      .req_duse        (req_duse),
      .req_kind        (req_kind),
      .req_line        (req_line),
      .d_set           (d_set),
      .d_id            (d_id),
      .req_set_member  (req_set_member),
      .req_front_class (req_front_class),
      .req_front_filter(req_front_filter),
      .ent_holds       (ent_holds),
      .ent_way         (ent_way),
      .scan_valid      (scan_valid),
      .scan_ready      (scan_ready),
      .scan_set        (scan_set),
      .scan_way        (scan_way),
      .scan_filter     (scan_filter),
      .scan_rsp_valid  (scan_rsp_valid),
      .scan_rsp_set    (scan_rsp_set),
      .scan_rsp_way    (scan_rsp_way),
      .scan_rsp_filter (scan_rsp_filter),
      .scan_rsp_hit    (scan_rsp_hit),
      .scan_rsp_locked (scan_rsp_locked),
      .scan_rsp_line   (scan_rsp_line),
      .s1_valid        (s1_valid),
      .s1_id           (s1_id),
      .s1_line         (s1_line),
      .s1_head         (s1_head),
      .s1_agent        (s1_agent),
      .s1_op           (s1_op),
      .s1_cos          (s1_cos),
      .s1_way          (s1_way),
      .s1_wb_index     (s1_wb_index),
      .s1_snp_data     (s1_snp_data),
      .s1_snp_dirty    (s1_snp_dirty),
      .s1_snp_kept     (s1_snp_kept),
      .s1_comp_mode    (s1_comp_mode),
      .s1_fill_err     (s1_fill_err),
      .s1_set_head     (s1_set_head),
      .rel_valid       (rel_valid),
      .rel_set         (rel_set),
      .wake_update     (wake_update),
      .sf_wake         (sf_wake),
      .cfg_cos_masks   (cfg_cos_masks),
      .cfg_io_mask     (cfg_io_mask),
      .w_valid         (w_valid),
      .w_id            (w_id),
      .w_kind          (w_kind),
      .w_set           (w_set),
      .w_act           (w_act),
      .w_reason        (w_reason),
      .w_retry         (w_retry),
      .w_grant         (w_grant),
      .w_deliver       (w_deliver),
      .w_comp          (w_comp),
      .w_commit        (w_commit),
      .w_way           (w_way),
      .w_lock          (w_lock),
      .w_snp_count     (w_snp_count),
      .w_vict          (w_vict),
      .w_vict_snoop    (w_vict_snoop),
      .w_vict_dirty    (w_vict_dirty),
      .w_need_wb       (w_need_wb),
      .w_need_snpq     (w_need_snpq),
      .w_mem_read      (w_mem_read),
      .w_maint         (w_maint),
      .w_hold          (w_hold),
      .v_valid         (v_valid),
      .v_id            (v_id),
      .v_snp_count     (v_snp_count),
      .v_line          (v_line),
      .da_rd_valid     (da_rd_valid),
      .da_rd_bank      (da_rd_bank),
      .da_rd_set       (da_rd_set),
      .da_rd_way       (da_rd_way),
      .da_rd_slot      (da_rd_slot),
      .da_wr_valid     (da_wr_valid),
      .da_wr_bank      (da_wr_bank),
      .da_wr_set       (da_wr_set),
      .da_wr_way       (da_wr_way),
      .da_wr_slot      (da_wr_slot),
      .da_done_valid   (da_done_valid),
      .da_done_slot    (da_done_slot),
      .da_done_err     (da_done_err),
      .write_in_3      (write_in_3),
      .commit_valid    (commit_valid),
      .commit_id       (commit_id),
      .commit_grant    (commit_grant),
      .pipe_presence   (pipe_presence),
      .commit_excl     (commit_excl),
      .commit_llc_dirty(commit_llc_dirty),
      .commit_read_err (commit_read_err),
      .vw_reserve_valid(vw_reserve_valid),
      .vw_reserve_slot (vw_reserve_slot),
      .vw_wb_index     (vw_wb_index),
      .vw_idle         (vw_idle),
      .vw_reserved     (vw_reserved),
      .vw_slot         (vw_slot),
      .wb_send_valid   (wb_send_valid),
      .vw_send_valid   (vw_send_valid),
      .vw_send_index   (vw_send_index),
      .vw_send_line    (vw_send_line),
      .retire_valid    (retire_valid),
      .retire_entry    (retire_entry),
      .w_llc_hit       (w_llc_hit),
      .snpq_take       (snpq_take),
      .snpq_avail      (snpq_avail),
      .m_snp_valid     (m_snp_valid),
      .m_snp_ready     (m_snp_ready),
      .m_snp_flit      (m_snp_flit),
      .snoop_sent      (snoop_sent),
      .cfg_repl_mode   (cfg_repl_mode)
  );

  // A filter victim's home pass writes from its writeback buffer slot
  wire [`HYL_SLOT_W-1:0] da_wr_source = w_home_write ? w_home_slot : da_wr_slot;

  hyl_data_array #(
      .SET_W(SET_W)
  ) u_data_array (
      .clk              (clk),
      .rst              (rst),
      .rd_valid         (da_rd_valid),
      .rd_bank          (da_rd_bank),
      .rd_set           (da_rd_set),
      .rd_way           (da_rd_way),
      .rd_slot          (da_rd_slot),
      .wr_valid         (da_wr_valid),
      .wr_bank          (da_wr_bank),
      .wr_set           (da_wr_set),
      .wr_way           (da_wr_way),
      .wr_slot          (da_wr_source),
      .buf_wr_valid     (da_buf_wr_valid),
      .buf_wr_beat      (da_buf_wr_beat),
      .buf_wr_slot      (da_buf_wr_slot),
      .buf_wr_data      (da_buf_wr_data),
      .buf_wr_err       (da_buf_wr_err),
      .buf_rd_valid     (da_buf_rd_valid),
      .buf_rd_beat      (da_buf_rd_beat),
      .buf_rd_slot      (da_buf_rd_slot),
      .buf_rd_data      (da_buf_rd_data),
      .done_valid       (da_done_valid),
      .done_slot        (da_done_slot),
      .done_err         (da_done_err),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_err_valid),
      .ecc_bank         (ecc_err_bank),
      .ecc_row          (ecc_err_row)
  );

  hyl_data_buffer u_data_buffer (
      .clk              (clk),
      .rst              (rst),
      .arr_wr_valid     (da_buf_wr_valid),
      .arr_wr_beat      (da_buf_wr_beat),
      .arr_wr_slot      (da_buf_wr_slot),
      .arr_wr_data      (da_buf_wr_data),
      .arr_wr_err       (da_buf_wr_err),
      .mem_wr_valid     (mh_buf_wr_valid),
      .mem_wr_ready     (mh_buf_wr_ready),
      .mem_wr_slot      (mh_buf_wr_slot),
      .mem_wr_data      (mh_buf_wr_data),
      .mem_wr_err       (mh_buf_wr_err),
      .mem_done_valid   (rd_done_valid),
      .mem_done_slot    (rd_done_entry),
      .mem_done_err     (rd_done_err),
      .core_wr_valid    (core_wr_valid),
      .core_wr_ready    (core_wr_ready),
      .core_wr_slot     (core_wr_slot),
      .core_wr_beat     (core_wr_beat),
      .core_wr_data     (core_wr_data),
      .arr_rd_valid     (da_buf_rd_valid),
      .arr_rd_beat      (da_buf_rd_beat),
      .arr_rd_slot      (da_buf_rd_slot),
      .arr_rd_data      (da_buf_rd_data),
      .out_rd_valid     (out_rd_valid),
      .out_rd_ready     (out_rd_ready),
      .out_rd_slot      (out_rd_slot),
      .out_rd_beat      (out_rd_beat),
      .out_rd_data_valid(out_rd_data_valid),
      .out_rd_data      (out_rd_data),
      .out_rd_err       (out_rd_err),
      .mw_rd_valid      (mh_buf_rd_valid),
      .mw_rd_ready      (mh_buf_rd_ready),
      .mw_rd_slot       (mh_buf_rd_slot),
      .mw_rd_data_valid (mh_buf_rd_data_valid),
      .mw_rd_data       (mh_buf_rd_data)
  );

  hyl_mem_handler u_mem_handler (
      .clk              (clk),
      .rst              (rst),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_entry         (rd_entry),
      .rd_line          (rd_line),
      .rd_done_valid    (rd_done_valid),
      .wb_alloc_ready   (wb_alloc_ready),
      .wb_alloc_index   (wb_alloc_index),
      .wb_alloc_valid   (wb_alloc_valid),
      .wb_send_valid    (wb_send_valid || vw_send_valid),
      .wb_send_index    (wb_send_valid ? wb_send_index : vw_send_index),
      .wb_send_line     (wb_send_valid ? wb_send_line : vw_send_line),
      .wb_cancel_valid  (wb_cancel_valid),
      .wb_cancel_index  (wb_cancel_index),
      .wb_idle          (wb_idle),
      .wr_err_event     (mem_wr_err),
      .fence_start      (fence_start),
      .fence_done       (fence_done),
      .buf_wr_valid     (mh_buf_wr_valid),
      .buf_wr_ready     (mh_buf_wr_ready),
      .buf_wr_slot      (mh_buf_wr_slot),
      .buf_wr_data      (mh_buf_wr_data),
      .buf_wr_err       (mh_buf_wr_err),
      .buf_rd_valid     (mh_buf_rd_valid),
      .buf_rd_ready     (mh_buf_rd_ready),
      .buf_rd_slot      (mh_buf_rd_slot),
      .buf_rd_data_valid(mh_buf_rd_data_valid),
      .buf_rd_data      (mh_buf_rd_data),
      .m_mem_rd_valid   (m_mem_rd_valid),
      .m_mem_rd_ready   (m_mem_rd_ready),
      .m_mem_rd_id      (m_mem_rd_id),
      .m_mem_rd_line    (m_mem_rd_line),
      .s_mem_rdata_valid(s_mem_rdata_valid),
      .s_mem_rdata_ready(s_mem_rdata_ready),
      .s_mem_rdata_id   (s_mem_rdata_id),
      .s_mem_rdata      (s_mem_rdata),
      .s_mem_rdata_err  (s_mem_rdata_err),
      .m_mem_wr_valid   (m_mem_wr_valid),
      .m_mem_wr_ready   (m_mem_wr_ready),
      .m_mem_wr_id      (m_mem_wr_id),
      .m_mem_wr_line    (m_mem_wr_line),
      .m_mem_wr_data    (m_mem_wr_data),
      .s_mem_wresp_valid(s_mem_wresp_valid),
      .s_mem_wresp_id   (s_mem_wresp_id),
      .s_mem_wresp_err  (s_mem_wresp_err)
  );

  hyl_maint_walker #(
      .SLICE_ID   (SLICE_ID),
      .INCLUSIVE  (INCLUSIVE),
      .SET_W      (SET_W),
      .FILTER_WAYS(FILTER_WAYS)
  ) u_maint_walker (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .maint_start      (maint_start),
      .maint_flush      (maint_flush),
      .maint_range      (maint_range),
      .maint_first_set  (maint_first_set),
      .maint_last_set   (maint_last_set),
      .maint_llc_ways   (maint_llc_ways),
      .maint_filter_ways(maint_filter_ways),
      .maint_first_line (maint_first_line),
      .maint_last_line  (maint_last_line),
      .maint_done       (maint_done),
      .m_scan_valid     (scan_valid),
      .m_scan_ready     (scan_ready),
      .m_scan_set       (scan_set),
      .m_scan_way       (scan_way),
      .m_scan_filter    (scan_filter),
      .s_scan_rsp_valid (scan_rsp_valid),
      .s_scan_rsp_set   (scan_rsp_set),
      .s_scan_rsp_way   (scan_rsp_way),
      .s_scan_rsp_filter(scan_rsp_filter),
      .s_scan_rsp_hit   (scan_rsp_hit),
      .s_scan_rsp_locked(scan_rsp_locked),
      .s_scan_rsp_line  (scan_rsp_line),
      .m_maint_valid    (maint_valid),
      .m_maint_ready    (maint_ready),
      .m_maint_line     (maint_line),
      .m_maint_flush    (maint_line_flush),
      .s_maint_retire   (maint_retire),
      .m_fence_start    (fence_start),
      .s_fence_done     (fence_done)
  );

  // Mask writes wake every entry parked on a set, and so do the filter's
  // releases that no tracker event covers
  assign wake_update = cfg_mask_update || sf_wake;

  // Event pulses. A request may decide again after a park or a filter victim
  // but commits exactly once, and its line cannot enter or leave the LLC
  // between its last decision and the commit, so the read events pulse at
  // the commit with that pass's lookup.
  wire read_commit = w_valid && w_commit && !w_id[`HYL_ID_W-1] && !w_maint;
  assign evt[`HYL_EVT_READ_HIT] = read_commit && w_llc_hit;
  assign evt[`HYL_EVT_READ_MISS] = read_commit && !w_llc_hit;
  assign evt[`HYL_EVT_SNOOP] = snoop_sent;
  assign evt[`HYL_EVT_WRITE_BACK] = commit_valid && commit_id[`HYL_ID_W-1] &&
      (commit_txn == `HYL_TXN_WRITE_BACK);
  assign evt[`HYL_EVT_MEM_READ] = m_mem_rd_valid && m_mem_rd_ready;
  assign evt[`HYL_EVT_MEM_WRITE] = m_mem_wr_valid && m_mem_wr_ready;
  assign evt[`HYL_EVT_ECC_CORRECTED] = ecc_corrected;
  assign evt[`HYL_EVT_PARK] = w_parked;

  // Only the memory handler's checker reads its idle flag, and the slice has
  // no use for the write stage's pass kind
  wire unused_wb_idle = &{1'b0, wb_idle, w_kind};

endmodule

