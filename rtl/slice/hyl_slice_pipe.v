`include "hyl_defs.vh"

// Tag side of one slice: the five-stage tag pipeline with its pass arbiter,
// the coherence engine that decides each pass, the replacement logic and the
// tag and replacement SRAMs. The tracker's passes and the walker's scans come
// in here, and the decided actions go back to the tracker and on to the data
// array.
module hyl_slice_pipe #(
    parameter SLICE_ID = 0,
    parameter INCLUSIVE = 1,
    parameter SET_W = `HYL_SET_W
) (
    input wire clk,
    input wire rst,

    output wire                                                  init_done,
    input  wire [            (`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_want,
    output wire [            (`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] arb_grant,
    input  wire [          2*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_class,
    input  wire [`HYL_DUSE_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_duse,
    input  wire [`HYL_PASS_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_kind,
    input  wire [`HYL_LINE_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_line,
    input  wire [            (`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_set_member,
    input  wire [          5*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_front_class,
    input  wire [                             `HYL_ENTRIES-1:0] req_front_filter,
    output wire [                                     SET_W-1:0] d_set,
    output wire [                                 `HYL_ID_W-1:0] d_id,
    input  wire [                              `HYL_ENTRIES-1:0] ent_holds,
    input  wire [                   `HYL_WAY_W*`HYL_ENTRIES-1:0] ent_way,
    input  wire                                                  scan_valid,
    output wire                                                  scan_ready,
    input  wire [                                     SET_W-1:0] scan_set,
    input  wire [                                `HYL_WAY_W-1:0] scan_way,
    input  wire                                                  scan_filter,
    output wire                                                  scan_rsp_valid,
    output wire [                                     SET_W-1:0] scan_rsp_set,
    output wire [                                `HYL_WAY_W-1:0] scan_rsp_way,
    output wire                                                  scan_rsp_filter,
    output wire                                                  scan_rsp_hit,
    output wire                                                  scan_rsp_locked,
    output wire [                               `HYL_LINE_W-1:0] scan_rsp_line,
    output wire                                                  s1_valid,
    output wire [                                 `HYL_ID_W-1:0] s1_id,
    output wire [                               `HYL_LINE_W-1:0] s1_line,
    input  wire                                                  s1_head,
    input  wire [                              `HYL_AGENT_W-1:0] s1_agent,
    input  wire [                                           2:0] s1_op,
    input  wire [                                `HYL_COS_W-1:0] s1_cos,
    input  wire [                                `HYL_WAY_W-1:0] s1_way,
    input  wire [                                 `HYL_WB_W-1:0] s1_wb_index,
    input  wire                                                  s1_snp_data,
    input  wire                                                  s1_snp_dirty,
    input  wire                                                  s1_snp_kept,
    input  wire                                                  s1_comp_mode,
    input  wire                                                  s1_fill_err,
    input  wire                                                  s1_set_head,
    input  wire                                                  rel_valid,
    input  wire [                                     SET_W-1:0] rel_set,
    input  wire                                                  wake_update,
    output wire                                                  sf_wake,
    input  wire [                          `HYL_COS_MASKS_W-1:0] cfg_cos_masks,
    input  wire [                                 `HYL_WAYS-1:0] cfg_io_mask,
    output wire                                                  w_valid,
    output wire [                                 `HYL_ID_W-1:0] w_id,
    output wire [                               `HYL_PASS_W-1:0] w_kind,
    output wire [                                     SET_W-1:0] w_set,
    output wire [                                `HYL_ACT_W-1:0] w_act,
    output wire [                               `HYL_WAIT_W-1:0] w_reason,
    output wire                                                  w_retry,
    output wire [                                           1:0] w_grant,
    output wire                                                  w_deliver,
    output wire                                                  w_comp,
    output wire                                                  w_commit,
    output wire [                                `HYL_WAY_W-1:0] w_way,
    output wire                                                  w_lock,
    output wire [                                           3:0] w_snp_count,
    output wire                                                  w_vict,
    output wire                                                  w_vict_snoop,
    output wire                                                  w_vict_dirty,
    output wire                                                  w_need_wb,
    output wire                                                  w_need_snpq,
    output wire                                                  w_mem_read,
    output wire                                                  w_maint,
    input  wire                                                  w_hold,
    output wire                                                  v_valid,
    output wire [                                 `HYL_ID_W-1:0] v_id,
    output wire [                                           3:0] v_snp_count,
    output wire [                               `HYL_LINE_W-1:0] v_line,
    output wire                                                  da_rd_valid,
    output wire [                                           1:0] da_rd_bank,
    output wire [                                     SET_W-3:0] da_rd_set,
    output wire [                                `HYL_WAY_W-1:0] da_rd_way,
    output wire [                               `HYL_SLOT_W-1:0] da_rd_slot,
    output wire                                                  da_wr_valid,
    output wire [                                           1:0] da_wr_bank,
    output wire [                                     SET_W-3:0] da_wr_set,
    output wire [                                `HYL_WAY_W-1:0] da_wr_way,
    output wire [                               `HYL_SLOT_W-1:0] da_wr_slot,
    input  wire                                                  da_done_valid,
    input  wire [                               `HYL_SLOT_W-1:0] da_done_slot,
    input  wire                                                  da_done_err,
    output wire                                                  write_in_3,
    output wire                                                  commit_valid,
    output wire [                                 `HYL_ID_W-1:0] commit_id,
    output wire [                                           1:0] commit_grant,
    output wire [                            `HYL_NUM_CORES-1:0] pipe_presence,
    output wire                                                  commit_excl,
    output wire                                                  commit_llc_dirty,
    output wire                                                  commit_read_err,
    input  wire                                                  vw_reserve_valid,
    input  wire [                               `HYL_CORE_W-1:0] vw_reserve_slot,
    input  wire [                                 `HYL_WB_W-1:0] vw_wb_index,
    output wire                                                  vw_idle,
    output wire                                                  vw_reserved,
    output wire [                               `HYL_CORE_W-1:0] vw_slot,
    input  wire                                                  wb_send_valid,
    output wire                                                  vw_send_valid,
    output wire [                                 `HYL_WB_W-1:0] vw_send_index,
    output wire [                               `HYL_LINE_W-1:0] vw_send_line,
    input  wire                                                  retire_valid,
    input  wire [                                 `HYL_ID_W-1:0] retire_entry,
    output wire                                                  w_llc_hit,
    input  wire                                                  snpq_take,
    output wire                                                  snpq_avail,
    output wire                                                  m_snp_valid,
    input  wire                                                  m_snp_ready,
    output wire [                    `HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit,
    output wire                                                  snoop_sent,
    input  wire [                                           1:0] cfg_repl_mode
);

  localparam ROW_W = SET_W - 2;
  localparam TAG_W = `HYL_TAG_BITS(SET_W);
  localparam TAG_ENTRY_W = (INCLUSIVE != 0) ? TAG_W + 2 + `HYL_NUM_CORES + 1 + `HYL_CORE_W :
      TAG_W + 2;
  localparam ROW_BITS = `HYL_WAYS * `HYL_RRPV_W;

  // Decide stage
  wire [`HYL_PASS_W-1:0] d_kind;
  wire [2:0] d_op;
  wire [`HYL_AGENT_W-1:0] d_agent;
  wire d_head;
  wire d_hit;
  wire d_hit_locked;
  wire d_valid_bit;
  wire d_dirty_bit;
  wire [`HYL_NUM_CORES-1:0] d_cv;
  wire d_excl;
  wire [`HYL_CORE_W-1:0] d_fwd;
  wire d_set_wait;
  wire d_victim_found;
  wire d_vict_valid;
  wire d_vict_dirty;
  wire d_vict_empty;
  wire d_vict_excl;
  wire d_snp_data;
  wire d_snp_dirty;
  wire d_snp_kept;
  wire d_comp_mode;
  wire d_fill_err;
  wire [`HYL_ACT_W-1:0] a_act;
  wire [`HYL_WAIT_W-1:0] a_reason;
  wire a_retry_ok;
  wire [1:0] a_grant;
  wire a_llc_read;
  wire a_llc_write;
  wire a_deliver;
  wire a_comp;
  wire a_commit;
  wire a_lock;
  wire a_tag_write;
  wire a_tag_new;
  wire a_tag_valid;
  wire a_tag_dirty;
  wire [`HYL_NUM_CORES-1:0] a_cv;
  wire a_excl;
  wire [`HYL_CORE_W-1:0] a_fwd;
  wire a_snoop;
  wire [`HYL_NUM_CORES-1:0] a_snp_targets;
  wire a_snp_primary_valid;
  wire [`HYL_CORE_W-1:0] a_snp_primary;
  wire [1:0] a_snp_primary_op;
  wire [3:0] a_snp_count;
  wire a_vict;
  wire a_vict_dirty;
  wire a_need_wb;
  wire a_need_snpq;
  wire a_mem_read;
  wire a_repl_valid;
  wire [1:0] a_repl_op;

  // Snoop filter view and actions (non-inclusive build)
  wire d_sf_hit;
  wire d_sf_hit_locked;
  wire d_sf_free;
  wire d_sf_victim;
  wire d_sf_vict_excl;
  wire d_sf_vict_in_llc;
  wire d_sf_vict_busy;
  wire d_sf_vict_at_fill;
  wire d_sf_own_in_llc;
  wire [1:0] d_sf_state;
  wire d_busy;
  wire d_holds;
  wire d_vw_read;
  wire d_vw_mine;
  wire d_vw_free;
  wire d_front_filter;
  wire a_sf_write;
  wire a_sf_clear;
  wire a_sf_touch;
  wire a_sf_reread;
  wire [1:0] a_sf_way_sel;
  wire a_sf_state_write;
  wire [1:0] a_sf_state;
  wire [1:0] a_way_sel;
  wire [`HYL_NUM_CORES-1:0] a_commit_cv;
  wire a_commit_excl;
  wire a_commit_dirty;

  // Snoop jobs
  wire job0_valid;
  wire [`HYL_NUM_CORES-1:0] job0_targets;
  wire job0_primary_valid;
  wire [`HYL_CORE_W-1:0] job0_primary;
  wire [1:0] job0_primary_op;
  wire [`HYL_LINE_W-1:0] job0_line;
  wire [`HYL_ENTRY_W-1:0] job0_entry;
  wire job1_valid;
  wire [`HYL_NUM_CORES-1:0] job1_targets;
  wire [`HYL_LINE_W-1:0] job1_line;
  wire [`HYL_ENTRY_W-1:0] job1_entry;

  // Replacement
  wire repl_op_valid;
  wire [1:0] repl_op;
  wire [SET_W-1:0] repl_op_set;
  wire [`HYL_WAY_W-1:0] repl_op_way;
  wire [ROW_BITS-1:0] repl_rrpv_in;
  wire [`HYL_WAYS-1:0] repl_cand;
  wire [`HYL_WAYS-1:0] repl_invalid;
  wire [`HYL_WAYS-1:0] repl_empty;
  wire repl_victim_found;
  wire [`HYL_WAY_W-1:0] repl_victim_way;
  wire [ROW_BITS-1:0] repl_rrpv_out;

  // SRAM ports
  wire [4*`HYL_WAYS-1:0] tag_ce;
  wire [3:0] tag_we;
  wire [4*ROW_W-1:0] tag_addr;
  wire [4*TAG_ENTRY_W-1:0] tag_wdata;
  wire [4*`HYL_WAYS*TAG_ENTRY_W-1:0] tag_rdata;
  wire [3:0] repl_ce;
  wire [3:0] repl_we;
  wire [4*ROW_W-1:0] repl_addr;
  wire [4*ROW_BITS-1:0] repl_wdata;
  wire [4*ROW_BITS-1:0] repl_rdata;

  hyl_tag_pipe #(
      .INCLUSIVE  (INCLUSIVE),
      .SLICE_ID   (SLICE_ID),
      .SET_W      (SET_W),
      .TAG_ENTRY_W(TAG_ENTRY_W)
  ) u_tag_pipe (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .req_want           (req_want),
      .arb_grant          (arb_grant),
      .req_class          (req_class),
      .req_duse           (req_duse),
      .req_kind           (req_kind),
      .req_line           (req_line),
      .req_set_member     (req_set_member),
      .req_front_class    (req_front_class),
      .req_front_filter   (req_front_filter),
      .ent_holds          (ent_holds),
      .ent_way            (ent_way),
      .s_scan_valid       (scan_valid),
      .s_scan_ready       (scan_ready),
      .s_scan_set         (scan_set),
      .s_scan_way         (scan_way),
      .s_scan_filter      (scan_filter),
      .m_scan_rsp_valid   (scan_rsp_valid),
      .m_scan_rsp_set     (scan_rsp_set),
      .m_scan_rsp_way     (scan_rsp_way),
      .m_scan_rsp_filter  (scan_rsp_filter),
      .m_scan_rsp_hit     (scan_rsp_hit),
      .m_scan_rsp_locked  (scan_rsp_locked),
      .m_scan_rsp_line    (scan_rsp_line),
      .s1_valid           (s1_valid),
      .s1_id              (s1_id),
      .s1_line            (s1_line),
      .s1_head            (s1_head),
      .s1_agent           (s1_agent),
      .s1_op              (s1_op),
      .s1_cos             (s1_cos),
      .s1_way             (s1_way),
      .s1_wb_index        (s1_wb_index),
      .s1_snp_data        (s1_snp_data),
      .s1_snp_dirty       (s1_snp_dirty),
      .s1_snp_kept        (s1_snp_kept),
      .s1_comp_mode       (s1_comp_mode),
      .s1_fill_err        (s1_fill_err),
      .s1_set_head        (s1_set_head),
      .rel_valid          (rel_valid),
      .rel_set            (rel_set),
      .mask_update        (wake_update),
      .sf_wake            (sf_wake),
      .cfg_cos_masks      (cfg_cos_masks),
      .cfg_io_mask        (cfg_io_mask),
      .d_kind             (d_kind),
      .d_op               (d_op),
      .d_set              (d_set),
      .d_id               (d_id),
      .d_agent            (d_agent),
      .d_head             (d_head),
      .d_hit              (d_hit),
      .d_hit_locked       (d_hit_locked),
      .d_valid_bit        (d_valid_bit),
      .d_dirty_bit        (d_dirty_bit),
      .d_cv               (d_cv),
      .d_excl             (d_excl),
      .d_fwd              (d_fwd),
      .d_set_wait         (d_set_wait),
      .d_victim_found     (d_victim_found),
      .d_vict_valid       (d_vict_valid),
      .d_vict_dirty       (d_vict_dirty),
      .d_vict_empty       (d_vict_empty),
      .d_vict_excl        (d_vict_excl),
      .d_snp_data         (d_snp_data),
      .d_snp_dirty        (d_snp_dirty),
      .d_snp_kept         (d_snp_kept),
      .d_comp_mode        (d_comp_mode),
      .d_fill_err         (d_fill_err),
      .a_act              (a_act),
      .a_reason           (a_reason),
      .a_retry_ok         (a_retry_ok),
      .a_grant            (a_grant),
      .a_llc_read         (a_llc_read),
      .a_llc_write        (a_llc_write),
      .a_deliver          (a_deliver),
      .a_comp             (a_comp),
      .a_commit           (a_commit),
      .a_lock             (a_lock),
      .a_tag_write        (a_tag_write),
      .a_tag_new          (a_tag_new),
      .a_tag_valid        (a_tag_valid),
      .a_tag_dirty        (a_tag_dirty),
      .a_cv               (a_cv),
      .a_excl             (a_excl),
      .a_fwd              (a_fwd),
      .a_snoop            (a_snoop),
      .a_snp_targets      (a_snp_targets),
      .a_snp_primary_valid(a_snp_primary_valid),
      .a_snp_primary      (a_snp_primary),
      .a_snp_primary_op   (a_snp_primary_op),
      .a_snp_count        (a_snp_count),
      .a_vict             (a_vict),
      .a_vict_dirty       (a_vict_dirty),
      .a_need_wb          (a_need_wb),
      .a_need_snpq        (a_need_snpq),
      .a_mem_read         (a_mem_read),
      .a_repl_valid       (a_repl_valid),
      .a_repl_op          (a_repl_op),
      .repl_op_valid      (repl_op_valid),
      .repl_op            (repl_op),
      .repl_op_set        (repl_op_set),
      .repl_op_way        (repl_op_way),
      .repl_rrpv_in       (repl_rrpv_in),
      .repl_cand          (repl_cand),
      .repl_invalid       (repl_invalid),
      .repl_empty         (repl_empty),
      .repl_victim_found  (repl_victim_found),
      .repl_victim_way    (repl_victim_way),
      .repl_rrpv_out      (repl_rrpv_out),
      .w_valid            (w_valid),
      .w_id               (w_id),
      .w_kind             (w_kind),
      .w_set              (w_set),
      .w_act              (w_act),
      .w_reason           (w_reason),
      .w_retry            (w_retry),
      .w_grant            (w_grant),
      .w_deliver          (w_deliver),
      .w_comp             (w_comp),
      .w_commit           (w_commit),
      .w_way              (w_way),
      .w_lock             (w_lock),
      .w_snp_count        (w_snp_count),
      .w_vict             (w_vict),
      .w_vict_snoop       (w_vict_snoop),
      .w_vict_dirty       (w_vict_dirty),
      .w_need_wb          (w_need_wb),
      .w_need_snpq        (w_need_snpq),
      .w_mem_read         (w_mem_read),
      .w_maint            (w_maint),
      .w_hold             (w_hold),
      .job0_valid         (job0_valid),
      .job0_targets       (job0_targets),
      .job0_primary_valid (job0_primary_valid),
      .job0_primary       (job0_primary),
      .job0_primary_op    (job0_primary_op),
      .job0_line          (job0_line),
      .job0_entry         (job0_entry),
      .job1_valid         (job1_valid),
      .job1_targets       (job1_targets),
      .job1_line          (job1_line),
      .job1_entry         (job1_entry),
      .v_valid            (v_valid),
      .v_id               (v_id),
      .v_snp_count        (v_snp_count),
      .v_line             (v_line),
      .da_rd_valid        (da_rd_valid),
      .da_rd_bank         (da_rd_bank),
      .da_rd_set          (da_rd_set),
      .da_rd_way          (da_rd_way),
      .da_rd_slot         (da_rd_slot),
      .da_wr_valid        (da_wr_valid),
      .da_wr_bank         (da_wr_bank),
      .da_wr_set          (da_wr_set),
      .da_wr_way          (da_wr_way),
      .da_wr_slot         (da_wr_slot),
      .da_done_valid      (da_done_valid),
      .da_done_slot       (da_done_slot),
      .da_done_err        (da_done_err),
      .write_in_3         (write_in_3),
      .commit_valid       (commit_valid),
      .commit_id          (commit_id),
      .commit_grant       (commit_grant),
      .commit_presence    (pipe_presence),
      .commit_excl        (commit_excl),
      .commit_llc_dirty   (commit_llc_dirty),
      .commit_read_err    (commit_read_err),
      .tag_ce             (tag_ce),
      .tag_we             (tag_we),
      .tag_addr           (tag_addr),
      .tag_wdata          (tag_wdata),
      .tag_rdata          (tag_rdata),
      .repl_ce            (repl_ce),
      .repl_we            (repl_we),
      .repl_addr          (repl_addr),
      .repl_wdata         (repl_wdata),
      .repl_rdata         (repl_rdata),
      .d_sf_hit           (d_sf_hit),
      .d_sf_hit_locked    (d_sf_hit_locked),
      .d_sf_free          (d_sf_free),
      .d_sf_victim        (d_sf_victim),
      .d_sf_vict_excl     (d_sf_vict_excl),
      .d_sf_vict_in_llc   (d_sf_vict_in_llc),
      .d_sf_vict_busy     (d_sf_vict_busy),
      .d_sf_vict_at_fill  (d_sf_vict_at_fill),
      .d_sf_own_in_llc    (d_sf_own_in_llc),
      .d_sf_state         (d_sf_state),
      .d_busy             (d_busy),
      .d_holds            (d_holds),
      .d_vw_read          (d_vw_read),
      .d_vw_mine          (d_vw_mine),
      .d_vw_free          (d_vw_free),
      .d_front_filter     (d_front_filter),
      .a_sf_write         (a_sf_write),
      .a_sf_clear         (a_sf_clear),
      .a_sf_touch         (a_sf_touch),
      .a_sf_reread        (a_sf_reread),
      .a_sf_way_sel       (a_sf_way_sel),
      .a_sf_state_write   (a_sf_state_write),
      .a_sf_state         (a_sf_state),
      .a_way_sel          (a_way_sel),
      .a_commit_cv        (a_commit_cv),
      .a_commit_excl      (a_commit_excl),
      .a_commit_dirty     (a_commit_dirty),
      .vw_reserve_valid   (vw_reserve_valid),
      .vw_reserve_slot    (vw_reserve_slot),
      .vw_wb_index        (vw_wb_index),
      .vw_idle            (vw_idle),
      .vw_reserved        (vw_reserved),
      .vw_slot            (vw_slot),
      .vw_send_free       (!wb_send_valid),
      .vw_send_valid      (vw_send_valid),
      .vw_send_index      (vw_send_index),
      .vw_send_line       (vw_send_line),
      .retire_valid       (retire_valid),
      .retire_entry       (retire_entry),
      .w_llc_hit          (w_llc_hit)
  );

  hyl_coh_engine #(
      .SLICE_ID (SLICE_ID),
      .INCLUSIVE(INCLUSIVE)
  ) u_coh_engine (
      .clk                (clk),
      .rst                (rst),
      .d_kind             (d_kind),
      .d_op               (d_op),
      .d_agent            (d_agent),
      .d_head             (d_head),
      .d_hit              (d_hit),
      .d_hit_locked       (d_hit_locked),
      .d_valid_bit        (d_valid_bit),
      .d_dirty_bit        (d_dirty_bit),
      .d_cv               (d_cv),
      .d_excl             (d_excl),
      .d_fwd              (d_fwd),
      .d_set_wait         (d_set_wait),
      .d_victim_found     (d_victim_found),
      .d_vict_valid       (d_vict_valid),
      .d_vict_dirty       (d_vict_dirty),
      .d_vict_empty       (d_vict_empty),
      .d_vict_excl        (d_vict_excl),
      .d_snp_data         (d_snp_data),
      .d_snp_dirty        (d_snp_dirty),
      .d_snp_kept         (d_snp_kept),
      .d_comp_mode        (d_comp_mode),
      .d_fill_err         (d_fill_err),
      .d_sf_hit           (d_sf_hit),
      .d_sf_hit_locked    (d_sf_hit_locked),
      .d_sf_free          (d_sf_free),
      .d_sf_victim        (d_sf_victim),
      .d_sf_vict_excl     (d_sf_vict_excl),
      .d_sf_vict_in_llc   (d_sf_vict_in_llc),
      .d_sf_vict_busy     (d_sf_vict_busy),
      .d_sf_vict_at_fill  (d_sf_vict_at_fill),
      .d_sf_own_in_llc    (d_sf_own_in_llc),
      .d_sf_state         (d_sf_state),
      .d_busy             (d_busy),
      .d_holds            (d_holds),
      .d_vw_read          (d_vw_read),
      .d_vw_mine          (d_vw_mine),
      .d_vw_free          (d_vw_free),
      .d_front_filter     (d_front_filter),
      .a_act              (a_act),
      .a_reason           (a_reason),
      .a_retry_ok         (a_retry_ok),
      .a_grant            (a_grant),
      .a_llc_read         (a_llc_read),
      .a_llc_write        (a_llc_write),
      .a_deliver          (a_deliver),
      .a_comp             (a_comp),
      .a_commit           (a_commit),
      .a_lock             (a_lock),
      .a_tag_write        (a_tag_write),
      .a_tag_new          (a_tag_new),
      .a_tag_valid        (a_tag_valid),
      .a_tag_dirty        (a_tag_dirty),
      .a_cv               (a_cv),
      .a_excl             (a_excl),
      .a_fwd              (a_fwd),
      .a_snoop            (a_snoop),
      .a_snp_targets      (a_snp_targets),
      .a_snp_primary_valid(a_snp_primary_valid),
      .a_snp_primary      (a_snp_primary),
      .a_snp_primary_op   (a_snp_primary_op),
      .a_snp_count        (a_snp_count),
      .a_vict             (a_vict),
      .a_vict_dirty       (a_vict_dirty),
      .a_need_wb          (a_need_wb),
      .a_need_snpq        (a_need_snpq),
      .a_mem_read         (a_mem_read),
      .a_repl_valid       (a_repl_valid),
      .a_repl_op          (a_repl_op),
      .a_sf_write         (a_sf_write),
      .a_sf_clear         (a_sf_clear),
      .a_sf_touch         (a_sf_touch),
      .a_sf_reread        (a_sf_reread),
      .a_sf_way_sel       (a_sf_way_sel),
      .a_sf_state_write   (a_sf_state_write),
      .a_sf_state         (a_sf_state),
      .a_way_sel          (a_way_sel),
      .a_commit_cv        (a_commit_cv),
      .a_commit_excl      (a_commit_excl),
      .a_commit_dirty     (a_commit_dirty),
      .snpq_take          (snpq_take),
      .snpq_avail         (snpq_avail),
      .job0_valid         (job0_valid),
      .job0_targets       (job0_targets),
      .job0_primary_valid (job0_primary_valid),
      .job0_primary       (job0_primary),
      .job0_primary_op    (job0_primary_op),
      .job0_line          (job0_line),
      .job0_entry         (job0_entry),
      .job1_valid         (job1_valid),
      .job1_targets       (job1_targets),
      .job1_line          (job1_line),
      .job1_entry         (job1_entry),
      .m_snp_valid        (m_snp_valid),
      .m_snp_ready        (m_snp_ready),
      .m_snp_flit         (m_snp_flit),
      .snoop_sent         (snoop_sent)
  );

  hyl_repl #(
      .SET_W(SET_W)
  ) u_repl (
      .clk         (clk),
      .rst         (rst),
      .cfg_mode    (cfg_repl_mode),
      .op_valid    (repl_op_valid),
      .op          (repl_op),
      .op_set      (repl_op_set),
      .op_way      (repl_op_way),
      .rrpv_in     (repl_rrpv_in),
      .cand_in     (repl_cand),
      .invalid_in  (repl_invalid),
      .empty_in    (repl_empty),
      .victim_found(repl_victim_found),
      .victim_way  (repl_victim_way),
      .rrpv_out    (repl_rrpv_out)
  );

  // Tag SRAMs: one column per way, since a write covers a whole macro word
  genvar b;
  genvar w;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_tag_bank
      for (w = 0; w < `HYL_WAYS; w = w + 1) begin : g_way
        hyl_sram_sp #(
            .DEPTH       (1 << ROW_W),
            .WIDTH       (TAG_ENTRY_W),
            .ADDR_W      (ROW_W),
            .READ_LATENCY(1)
        ) u_tag (
            .clk  (clk),
            .ce   (tag_ce[b*`HYL_WAYS+w]),
            .we   (tag_we[b]),
            .addr (tag_addr[b*ROW_W+:ROW_W]),
            .wdata(tag_wdata[b*TAG_ENTRY_W+:TAG_ENTRY_W]),
            .rdata(tag_rdata[(b*`HYL_WAYS+w)*TAG_ENTRY_W+:TAG_ENTRY_W])
        );
      end

      hyl_sram_sp #(
          .DEPTH       (1 << ROW_W),
          .WIDTH       (ROW_BITS),
          .ADDR_W      (ROW_W),
          .READ_LATENCY(1)
      ) u_repl_row (
          .clk  (clk),
          .ce   (repl_ce[b]),
          .we   (repl_we[b]),
          .addr (repl_addr[b*ROW_W+:ROW_W]),
          .wdata(repl_wdata[b*ROW_BITS+:ROW_BITS]),
          .rdata(repl_rdata[b*ROW_BITS+:ROW_BITS])
      );
    end
  endgenerate

endmodule
