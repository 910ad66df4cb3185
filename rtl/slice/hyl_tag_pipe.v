`include "hyl_defs.vh"

// Tag pipeline: pre-select, grant, two SRAM cycles with the 16-way compare at
// the end of the second, decide, write. The set of a pass in flight is frozen
// by the same-set rule, so nothing is bypassed. This module connects the
// arbiter, the front (S1), the lookup and decide stages, the write end and,
// in the non-inclusive build, the snoop filter side, which looks up the
// filter beside the tags and keeps the lock masks of both arrays up to date.
module hyl_tag_pipe #(
    parameter INCLUSIVE = 1,
    parameter [`HYL_SLICE_W-1:0] SLICE_ID = 0,
    parameter SET_W = `HYL_SET_W,
    parameter TAG_ENTRY_W = 43
) (
    input wire clk,
    input wire rst,

    output wire init_done,

    // Requesters: tracker entries 0-31, writeback slots 32-39
    input  wire [            (`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_want,
    output wire [            (`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] arb_grant,
    input  wire [          2*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_class,
    input  wire [`HYL_DUSE_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_duse,
    input  wire [`HYL_PASS_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_kind,
    input  wire [`HYL_LINE_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_line,
    input  wire [            (`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_set_member,
    input  wire [          5*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_front_class,
    input  wire [                             `HYL_ENTRIES-1:0] req_front_filter,
    input  wire [                             `HYL_ENTRIES-1:0] ent_holds,
    input  wire [                  `HYL_WAY_W*`HYL_ENTRIES-1:0] ent_way,

    // Maintenance scans and their results in grant order
    input  wire                   s_scan_valid,
    output wire                   s_scan_ready,
    input  wire [      SET_W-1:0] s_scan_set,
    input  wire [ `HYL_WAY_W-1:0] s_scan_way,
    input  wire                   s_scan_filter,
    output wire                   m_scan_rsp_valid,
    output wire [      SET_W-1:0] m_scan_rsp_set,
    output wire [ `HYL_WAY_W-1:0] m_scan_rsp_way,
    output wire                   m_scan_rsp_filter,
    output wire                   m_scan_rsp_hit,
    output wire                   m_scan_rsp_locked,
    output wire [`HYL_LINE_W-1:0] m_scan_rsp_line,

    // Pass in the first SRAM cycle and the tracker's view of its entry
    output wire                    s1_valid,
    output wire [   `HYL_ID_W-1:0] s1_id,
    output wire [ `HYL_LINE_W-1:0] s1_line,
    input  wire                    s1_head,
    input  wire [`HYL_AGENT_W-1:0] s1_agent,
    input  wire [             2:0] s1_op,
    input  wire [  `HYL_COS_W-1:0] s1_cos,
    input  wire [  `HYL_WAY_W-1:0] s1_way,
    input  wire [   `HYL_WB_W-1:0] s1_wb_index,
    input  wire                    s1_snp_data,
    input  wire                    s1_snp_dirty,
    input  wire                    s1_snp_kept,
    input  wire                    s1_comp_mode,
    input  wire                    s1_fill_err,
    input  wire                    s1_set_head,

    // Wake events matched against passes in flight
    input  wire             rel_valid,
    input  wire [SET_W-1:0] rel_set,
    input  wire             mask_update,
    output wire             sf_wake,

    input wire [`HYL_COS_MASKS_W-1:0] cfg_cos_masks,
    input wire [       `HYL_WAYS-1:0] cfg_io_mask,

    // Decide stage, to and from the coherence engine
    output wire [   `HYL_PASS_W-1:0] d_kind,
    output wire [               2:0] d_op,
    output wire [         SET_W-1:0] d_set,
    output wire [     `HYL_ID_W-1:0] d_id,
    output wire [  `HYL_AGENT_W-1:0] d_agent,
    output wire                      d_head,
    output wire                      d_hit,
    output wire                      d_hit_locked,
    output wire                      d_valid_bit,
    output wire                      d_dirty_bit,
    output wire [`HYL_NUM_CORES-1:0] d_cv,
    output wire                      d_excl,
    output wire [   `HYL_CORE_W-1:0] d_fwd,
    output wire                      d_set_wait,
    output wire                      d_victim_found,
    output wire                      d_vict_valid,
    output wire                      d_vict_dirty,
    output wire                      d_vict_empty,
    output wire                      d_vict_excl,
    output wire                      d_snp_data,
    output wire                      d_snp_dirty,
    output wire                      d_snp_kept,
    output wire                      d_comp_mode,
    output wire                      d_fill_err,

    input wire [    `HYL_ACT_W-1:0] a_act,
    input wire [   `HYL_WAIT_W-1:0] a_reason,
    input wire                      a_retry_ok,
    input wire [               1:0] a_grant,
    input wire                      a_llc_read,
    input wire                      a_llc_write,
    input wire                      a_deliver,
    input wire                      a_comp,
    input wire                      a_commit,
    input wire                      a_lock,
    input wire                      a_tag_write,
    input wire                      a_tag_new,
    input wire                      a_tag_valid,
    input wire                      a_tag_dirty,
    input wire [`HYL_NUM_CORES-1:0] a_cv,
    input wire                      a_excl,
    input wire [   `HYL_CORE_W-1:0] a_fwd,
    input wire                      a_snoop,
    input wire [`HYL_NUM_CORES-1:0] a_snp_targets,
    input wire                      a_snp_primary_valid,
    input wire [   `HYL_CORE_W-1:0] a_snp_primary,
    input wire [               1:0] a_snp_primary_op,
    input wire [               3:0] a_snp_count,
    input wire                      a_vict,
    input wire                      a_vict_dirty,
    input wire                      a_need_wb,
    input wire                      a_need_snpq,
    input wire                      a_mem_read,
    input wire                      a_repl_valid,
    input wire [               1:0] a_repl_op,

    // Replacement
    output wire                             repl_op_valid,
    output wire [                      1:0] repl_op,
    output wire [                SET_W-1:0] repl_op_set,
    output wire [           `HYL_WAY_W-1:0] repl_op_way,
    output wire [`HYL_WAYS*`HYL_RRPV_W-1:0] repl_rrpv_in,
    output wire [            `HYL_WAYS-1:0] repl_cand,
    output wire [            `HYL_WAYS-1:0] repl_invalid,
    output wire [            `HYL_WAYS-1:0] repl_empty,
    input  wire                             repl_victim_found,
    input  wire [           `HYL_WAY_W-1:0] repl_victim_way,
    input  wire [`HYL_WAYS*`HYL_RRPV_W-1:0] repl_rrpv_out,

    // Write-stage result; the tracker holds a pass back when it may not have
    // a writeback buffer entry or a snoop queue slot
    output wire                   w_valid,
    output wire [  `HYL_ID_W-1:0] w_id,
    output wire [`HYL_PASS_W-1:0] w_kind,
    output wire [      SET_W-1:0] w_set,
    output wire [ `HYL_ACT_W-1:0] w_act,
    output wire [`HYL_WAIT_W-1:0] w_reason,
    output wire                   w_retry,
    output wire [            1:0] w_grant,
    output wire                   w_deliver,
    output wire                   w_comp,
    output wire                   w_commit,
    output wire [ `HYL_WAY_W-1:0] w_way,
    output wire                   w_lock,
    output wire [            3:0] w_snp_count,
    output wire                   w_vict,
    output wire                   w_vict_snoop,
    output wire                   w_vict_dirty,
    output wire                   w_need_wb,
    output wire                   w_need_snpq,
    output wire                   w_mem_read,
    output wire                   w_maint,
    input  wire                   w_hold,

    // Own snoops from the write stage, back-invalidations from the victim stage
    output wire                      job0_valid,
    output wire [`HYL_NUM_CORES-1:0] job0_targets,
    output wire                      job0_primary_valid,
    output wire [   `HYL_CORE_W-1:0] job0_primary,
    output wire [               1:0] job0_primary_op,
    output wire [   `HYL_LINE_W-1:0] job0_line,
    output wire [  `HYL_ENTRY_W-1:0] job0_entry,
    output wire                      job1_valid,
    output wire [`HYL_NUM_CORES-1:0] job1_targets,
    output wire [   `HYL_LINE_W-1:0] job1_line,
    output wire [  `HYL_ENTRY_W-1:0] job1_entry,

    // Victim stage
    output wire                   v_valid,
    output wire [  `HYL_ID_W-1:0] v_id,
    output wire [            3:0] v_snp_count,
    output wire [`HYL_LINE_W-1:0] v_line,

    // Data array commands
    output wire                   da_rd_valid,
    output wire [            1:0] da_rd_bank,
    output wire [      SET_W-3:0] da_rd_set,
    output wire [ `HYL_WAY_W-1:0] da_rd_way,
    output wire [`HYL_SLOT_W-1:0] da_rd_slot,
    output wire                   da_wr_valid,
    output wire [            1:0] da_wr_bank,
    output wire [      SET_W-3:0] da_wr_set,
    output wire [ `HYL_WAY_W-1:0] da_wr_way,
    output wire [`HYL_SLOT_W-1:0] da_wr_slot,
    input  wire                   da_done_valid,
    input  wire [`HYL_SLOT_W-1:0] da_done_slot,
    input  wire                   da_done_err,
    output wire                   write_in_3,

    // Commit report
    output wire                      commit_valid,
    output wire [     `HYL_ID_W-1:0] commit_id,
    output wire [               1:0] commit_grant,
    output wire [`HYL_NUM_CORES-1:0] commit_presence,
    output wire                      commit_excl,
    output wire                      commit_llc_dirty,
    output wire                      commit_read_err,

    // Tag and replacement SRAMs, four banks, one tag column per way
    output wire [            4*`HYL_WAYS-1:0] tag_ce,
    output wire [                        3:0] tag_we,
    output wire [            4*(SET_W-2)-1:0] tag_addr,
    output wire [          4*TAG_ENTRY_W-1:0] tag_wdata,
    input  wire [4*`HYL_WAYS*TAG_ENTRY_W-1:0] tag_rdata,
    output wire [                        3:0] repl_ce,
    output wire [                        3:0] repl_we,
    output wire [            4*(SET_W-2)-1:0] repl_addr,
    output wire [4*`HYL_WAYS*`HYL_RRPV_W-1:0] repl_wdata,
    input  wire [4*`HYL_WAYS*`HYL_RRPV_W-1:0] repl_rdata,

    // Non-inclusive build: filter view at decide and filter actions back
    output wire       d_sf_hit,
    output wire       d_sf_hit_locked,
    output wire       d_sf_free,
    output wire       d_sf_victim,
    output wire       d_sf_vict_excl,
    output wire       d_sf_vict_in_llc,
    output wire       d_sf_vict_busy,
    output wire       d_sf_vict_at_fill,
    output wire       d_sf_own_in_llc,
    output wire [1:0] d_sf_state,
    output wire       d_busy,
    output wire       d_holds,
    output wire       d_vw_read,
    output wire       d_vw_mine,
    output wire       d_vw_free,
    output wire       d_front_filter,

    input wire                      a_sf_write,
    input wire                      a_sf_clear,
    input wire                      a_sf_touch,
    input wire                      a_sf_reread,
    input wire [               1:0] a_sf_way_sel,
    input wire                      a_sf_state_write,
    input wire [               1:0] a_sf_state,
    input wire [               1:0] a_way_sel,
    input wire [`HYL_NUM_CORES-1:0] a_commit_cv,
    input wire                      a_commit_excl,
    input wire                      a_commit_dirty,

    // Victim writer's writeback buffer entry, state and send, and retirements
    input  wire                   vw_reserve_valid,
    input  wire [`HYL_CORE_W-1:0] vw_reserve_slot,
    input  wire [  `HYL_WB_W-1:0] vw_wb_index,
    output wire                   vw_idle,
    output wire                   vw_reserved,
    output wire [`HYL_CORE_W-1:0] vw_slot,
    input  wire                   vw_send_free,
    output wire                   vw_send_valid,
    output wire [  `HYL_WB_W-1:0] vw_send_index,
    output wire [`HYL_LINE_W-1:0] vw_send_line,
    input  wire                   retire_valid,
    input  wire [  `HYL_ID_W-1:0] retire_entry,

    output wire w_llc_hit
);

  localparam TAG_W = `HYL_TAG_BITS(SET_W);
  localparam SCAN_WAY_LSB = `HYL_SCAN_WAY_LSB(SET_W);
  localparam PASS_SOURCES = `HYL_ENTRIES + `HYL_NUM_CORES;

  `include "hyl_tag_fields.vh"

  // Arbitration
  wire [SET_W*PASS_SOURCES-1:0] req_sets;
  wire [`HYL_DUSE_W*PASS_SOURCES-1:0] arb_duse;
  wire arb_valid;
  wire [`HYL_ID_W-1:0] arb_id;
  wire arb_scan;
  wire arb_evt;

  // Stages as the other stages see them
  wire s1_stage_valid;
  wire [`HYL_PASS_W-1:0] s1_kind;
  wire s1_evt;
  wire [`HYL_WAYS-1:0] s1_locked;
  wire [`HYL_WAYS-1:0] s1_allowed;
  wire s1_set_members;

  wire s2_valid;
  wire [SET_W-1:0] s2_set;
  wire s2_lookup;
  wire [`HYL_WAY_W-1:0] s2_way;
  wire [`HYL_WAYS-1:0] s2_way_valid;
  wire [`HYL_WAYS-1:0] s2_locked;
  wire [`HYL_WAY_W-1:0] s2_scan_way;
  wire [`HYL_WAYS*TAG_W-1:0] s2_tags;

  wire d_valid;
  wire d_scan;
  wire d_take;
  wire [`HYL_LINE_W-1:0] d_line;
  wire [`HYL_LINE_W-1:0] d_scan_line;
  wire d_evt;
  wire d_maint;
  wire [`HYL_WB_W-1:0] d_wb_index;
  wire d_scan_hit;
  wire [TAG_W-1:0] d_tag;
  wire [`HYL_WAY_W-1:0] d_write_way;
  wire [`HYL_WAY_W-1:0] d_llc_way;
  wire [`HYL_NUM_CORES-1:0] d_commit_cv;
  wire d_commit_excl;
  wire d_commit_dirty;
  wire [TAG_ENTRY_W-1:0] d_tag_word;

  wire initializing;
  wire w_scan;
  wire w_side;
  wire [`HYL_LINE_W-1:0] w_line;
  wire [`HYL_WAY_W-1:0] w_llc_way;

  // Snoop filter signals used outside its generate block
  wire sf_init_done;
  wire [`HYL_NUM_CORES-1:0] sf_hit_vector;
  wire sf_hit_excl;
  wire [`HYL_CORE_W-1:0] sf_hit_fwd;
  wire w_sf_reread;
  wire [`HYL_WAYS-1:0] s1_writer_locked;
  wire [`HYL_WAY_W-1:0] s1_pass_way;
  wire [`HYL_WAYS-1:0] s2_extra_locked;
  wire s2_use_held;
  wire [`HYL_WAY_W-1:0] s2_pass_way;
  wire [`HYL_WAY_W-1:0] d_held_way;
  wire d_writer_read;
  wire [`HYL_WB_W-1:0] writer_index;
  wire [TAG_W-1:0] sf_reread_early_tag;
  wire [`HYL_NUM_CORES-1:0] sf_reread_early_vector;
  wire [TAG_W-1:0] s2_sf_scan_tag;
  wire s2_sf_scan_hit;
  wire s2_sf_scan_locked;

  // Arbitration compares sets with its candidate, S1 and S2 only, so the
  // write stage's scan flag has no load here
  wire unused_w_scan = w_scan;

  assign init_done = !initializing && sf_init_done;

  genvar g;
  generate
    for (g = 0; g < PASS_SOURCES; g = g + 1) begin : g_set
      assign req_sets[g*SET_W+:SET_W] = req_line[g*`HYL_LINE_W+:SET_W];
    end
  endgenerate

  hyl_tag_arb #(
      .NUM_REQ(PASS_SOURCES),
      .SET_W  (SET_W)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .enable     (init_done),
      .req_want   (req_want),
      .req_class  (req_class),
      .req_duse   (arb_duse),
      .req_set    (req_sets),
      .scan_want  (s_scan_valid),
      .scan_set   (s_scan_set),
      .scan_ready (s_scan_ready),
      .s1_valid   (s1_stage_valid),
      .s1_set     (s1_line[SET_W-1:0]),
      .s2_valid   (s2_valid),
      .s2_set     (s2_set),
      .rel_valid  (rel_valid),
      .rel_set    (rel_set),
      .mask_update(mask_update),
      .grant_valid(arb_valid),
      .grant      (arb_grant),
      .grant_id   (arb_id),
      .grant_scan (arb_scan),
      .grant_evt  (arb_evt),
      .write_in_3 (write_in_3)
  );

  hyl_tag_front #(
      .INCLUSIVE(INCLUSIVE),
      .SET_W    (SET_W)
  ) u_front (
      .clk             (clk),
      .rst             (rst),
      .arb_valid       (arb_valid),
      .arb_id          (arb_id),
      .arb_scan        (arb_scan),
      .arb_evt         (arb_evt),
      .req_kind        (req_kind),
      .req_line        (req_line),
      .req_set_member  (req_set_member),
      .req_front_class (req_front_class),
      .ent_holds       (ent_holds),
      .ent_way         (ent_way),
      .s_scan_set      (s_scan_set),
      .s_scan_way      (s_scan_way),
      .s_scan_filter   (s_scan_filter),
      .s1_op           (s1_op),
      .s1_cos          (s1_cos),
      .s1_writer_locked(s1_writer_locked),
      .cfg_cos_masks   (cfg_cos_masks),
      .cfg_io_mask     (cfg_io_mask),
      .rel_valid       (rel_valid),
      .rel_set         (rel_set),
      .mask_update     (mask_update),
      .s1_stage_valid  (s1_stage_valid),
      .s1_valid        (s1_valid),
      .s1_id           (s1_id),
      .s1_kind         (s1_kind),
      .s1_line         (s1_line),
      .s1_evt          (s1_evt),
      .s1_locked       (s1_locked),
      .s1_allowed      (s1_allowed),
      .s1_set_members  (s1_set_members)
  );

  hyl_tag_lookup #(
      .INCLUSIVE  (INCLUSIVE),
      .SLICE_ID   (SLICE_ID),
      .SET_W      (SET_W),
      .TAG_ENTRY_W(TAG_ENTRY_W)
  ) u_lookup (
      .clk              (clk),
      .rst              (rst),
      .s1_stage_valid   (s1_stage_valid),
      .s1_id            (s1_id),
      .s1_kind          (s1_kind),
      .s1_line          (s1_line),
      .s1_evt           (s1_evt),
      .s1_locked        (s1_locked),
      .s1_allowed       (s1_allowed),
      .s1_set_members   (s1_set_members),
      .s1_head          (s1_head),
      .s1_agent         (s1_agent),
      .s1_op            (s1_op),
      .s1_pass_way      (s1_pass_way),
      .s1_wb_index      (s1_wb_index),
      .s1_snp_data      (s1_snp_data),
      .s1_snp_dirty     (s1_snp_dirty),
      .s1_snp_kept      (s1_snp_kept),
      .s1_comp_mode     (s1_comp_mode),
      .s1_fill_err      (s1_fill_err),
      .s1_set_head      (s1_set_head),
      .rel_valid        (rel_valid),
      .rel_set          (rel_set),
      .mask_update      (mask_update),
      .tag_rdata        (tag_rdata),
      .repl_rdata       (repl_rdata),
      .s2_extra_locked  (s2_extra_locked),
      .s2_use_held      (s2_use_held),
      .s2_pass_way      (s2_pass_way),
      .s2_sf_scan_tag   (s2_sf_scan_tag),
      .s2_sf_scan_hit   (s2_sf_scan_hit),
      .s2_sf_scan_locked(s2_sf_scan_locked),
      .sf_hit_vector    (sf_hit_vector),
      .sf_hit_excl      (sf_hit_excl),
      .sf_hit_fwd       (sf_hit_fwd),
      .d_held_way       (d_held_way),
      .d_writer_read    (d_writer_read),
      .writer_index     (writer_index),
      .s2_valid         (s2_valid),
      .s2_lookup        (s2_lookup),
      .s2_way           (s2_way),
      .s2_way_valid     (s2_way_valid),
      .s2_locked        (s2_locked),
      .s2_set           (s2_set),
      .s2_scan_way      (s2_scan_way),
      .s2_tags          (s2_tags),
      .d_valid          (d_valid),
      .d_scan           (d_scan),
      .d_take           (d_take),
      .d_id             (d_id),
      .d_line           (d_line),
      .d_scan_line      (d_scan_line),
      .d_evt            (d_evt),
      .d_maint          (d_maint),
      .d_wb_index       (d_wb_index),
      .d_scan_hit       (d_scan_hit),
      .d_tag            (d_tag),
      .d_write_way      (d_write_way),
      .d_llc_way        (d_llc_way),
      .d_commit_cv      (d_commit_cv),
      .d_commit_excl    (d_commit_excl),
      .d_commit_dirty   (d_commit_dirty),
      .d_tag_word       (d_tag_word),
      .d_kind           (d_kind),
      .d_op             (d_op),
      .d_set            (d_set),
      .d_agent          (d_agent),
      .d_head           (d_head),
      .d_hit            (d_hit),
      .d_hit_locked     (d_hit_locked),
      .d_valid_bit      (d_valid_bit),
      .d_dirty_bit      (d_dirty_bit),
      .d_cv             (d_cv),
      .d_excl           (d_excl),
      .d_fwd            (d_fwd),
      .d_set_wait       (d_set_wait),
      .d_victim_found   (d_victim_found),
      .d_vict_valid     (d_vict_valid),
      .d_vict_dirty     (d_vict_dirty),
      .d_vict_empty     (d_vict_empty),
      .d_vict_excl      (d_vict_excl),
      .d_snp_data       (d_snp_data),
      .d_snp_dirty      (d_snp_dirty),
      .d_snp_kept       (d_snp_kept),
      .d_comp_mode      (d_comp_mode),
      .d_fill_err       (d_fill_err),
      .a_act            (a_act),
      .a_llc_read       (a_llc_read),
      .a_tag_write      (a_tag_write),
      .a_tag_new        (a_tag_new),
      .a_tag_valid      (a_tag_valid),
      .a_tag_dirty      (a_tag_dirty),
      .a_cv             (a_cv),
      .a_excl           (a_excl),
      .a_fwd            (a_fwd),
      .a_repl_valid     (a_repl_valid),
      .a_repl_op        (a_repl_op),
      .a_way_sel        (a_way_sel),
      .a_commit_cv      (a_commit_cv),
      .a_commit_excl    (a_commit_excl),
      .a_commit_dirty   (a_commit_dirty),
      .repl_op_valid    (repl_op_valid),
      .repl_op          (repl_op),
      .repl_op_set      (repl_op_set),
      .repl_op_way      (repl_op_way),
      .repl_rrpv_in     (repl_rrpv_in),
      .repl_cand        (repl_cand),
      .repl_invalid     (repl_invalid),
      .repl_empty       (repl_empty),
      .repl_victim_found(repl_victim_found),
      .repl_victim_way  (repl_victim_way),
      .da_rd_valid      (da_rd_valid),
      .da_rd_bank       (da_rd_bank),
      .da_rd_set        (da_rd_set),
      .da_rd_way        (da_rd_way),
      .da_rd_slot       (da_rd_slot)
  );

  hyl_tag_write #(
      .INCLUSIVE  (INCLUSIVE),
      .SLICE_ID   (SLICE_ID),
      .SET_W      (SET_W),
      .TAG_ENTRY_W(TAG_ENTRY_W)
  ) u_write (
      .clk                   (clk),
      .rst                   (rst),
      .initializing          (initializing),
      .d_valid               (d_valid),
      .d_scan                (d_scan),
      .d_id                  (d_id),
      .d_kind                (d_kind),
      .d_line                (d_line),
      .d_scan_line           (d_scan_line),
      .d_evt                 (d_evt),
      .d_hit                 (d_hit),
      .d_maint               (d_maint),
      .d_wb_index            (d_wb_index),
      .d_scan_hit            (d_scan_hit),
      .d_hit_locked          (d_hit_locked),
      .d_write_way           (d_write_way),
      .d_llc_way             (d_llc_way),
      .d_commit_cv           (d_commit_cv),
      .d_commit_excl         (d_commit_excl),
      .d_commit_dirty        (d_commit_dirty),
      .d_tag_word            (d_tag_word),
      .a_act                 (a_act),
      .a_reason              (a_reason),
      .a_retry_ok            (a_retry_ok),
      .a_grant               (a_grant),
      .a_llc_read            (a_llc_read),
      .a_llc_write           (a_llc_write),
      .a_deliver             (a_deliver),
      .a_comp                (a_comp),
      .a_commit              (a_commit),
      .a_lock                (a_lock),
      .a_tag_write           (a_tag_write),
      .a_repl_valid          (a_repl_valid),
      .a_snoop               (a_snoop),
      .a_snp_targets         (a_snp_targets),
      .a_snp_primary_valid   (a_snp_primary_valid),
      .a_snp_primary         (a_snp_primary),
      .a_snp_primary_op      (a_snp_primary_op),
      .a_snp_count           (a_snp_count),
      .a_vict                (a_vict),
      .a_vict_dirty          (a_vict_dirty),
      .a_need_wb             (a_need_wb),
      .a_need_snpq           (a_need_snpq),
      .a_mem_read            (a_mem_read),
      .a_sf_reread           (a_sf_reread),
      .repl_rrpv_out         (repl_rrpv_out),
      .rel_valid             (rel_valid),
      .rel_set               (rel_set),
      .mask_update           (mask_update),
      .w_sf_reread           (w_sf_reread),
      .sf_reread_early_tag   (sf_reread_early_tag),
      .sf_reread_early_vector(sf_reread_early_vector),
      .s1_valid              (s1_stage_valid),
      .s1_set                (s1_line[SET_W-1:0]),
      .w_scan                (w_scan),
      .w_side                (w_side),
      .w_line                (w_line),
      .w_llc_way             (w_llc_way),
      .w_valid               (w_valid),
      .w_id                  (w_id),
      .w_kind                (w_kind),
      .w_set                 (w_set),
      .w_act                 (w_act),
      .w_reason              (w_reason),
      .w_retry               (w_retry),
      .w_grant               (w_grant),
      .w_deliver             (w_deliver),
      .w_comp                (w_comp),
      .w_commit              (w_commit),
      .w_way                 (w_way),
      .w_lock                (w_lock),
      .w_snp_count           (w_snp_count),
      .w_vict                (w_vict),
      .w_vict_snoop          (w_vict_snoop),
      .w_vict_dirty          (w_vict_dirty),
      .w_need_wb             (w_need_wb),
      .w_need_snpq           (w_need_snpq),
      .w_mem_read            (w_mem_read),
      .w_maint               (w_maint),
      .w_llc_hit             (w_llc_hit),
      .w_hold                (w_hold),
      .m_scan_rsp_valid      (m_scan_rsp_valid),
      .m_scan_rsp_set        (m_scan_rsp_set),
      .m_scan_rsp_way        (m_scan_rsp_way),
      .m_scan_rsp_filter     (m_scan_rsp_filter),
      .m_scan_rsp_hit        (m_scan_rsp_hit),
      .m_scan_rsp_locked     (m_scan_rsp_locked),
      .m_scan_rsp_line       (m_scan_rsp_line),
      .job0_valid            (job0_valid),
      .job0_targets          (job0_targets),
      .job0_primary_valid    (job0_primary_valid),
      .job0_primary          (job0_primary),
      .job0_primary_op       (job0_primary_op),
      .job0_line             (job0_line),
      .job0_entry            (job0_entry),
      .job1_valid            (job1_valid),
      .job1_targets          (job1_targets),
      .job1_line             (job1_line),
      .job1_entry            (job1_entry),
      .v_valid               (v_valid),
      .v_id                  (v_id),
      .v_snp_count           (v_snp_count),
      .v_line                (v_line),
      .da_wr_valid           (da_wr_valid),
      .da_wr_bank            (da_wr_bank),
      .da_wr_set             (da_wr_set),
      .da_wr_way             (da_wr_way),
      .da_wr_slot            (da_wr_slot),
      .da_done_valid         (da_done_valid),
      .da_done_err           (da_done_err),
      .commit_valid          (commit_valid),
      .commit_id             (commit_id),
      .commit_grant          (commit_grant),
      .commit_presence       (commit_presence),
      .commit_excl           (commit_excl),
      .commit_llc_dirty      (commit_llc_dirty),
      .commit_read_err       (commit_read_err),
      .tag_ce                (tag_ce),
      .tag_we                (tag_we),
      .tag_addr              (tag_addr),
      .tag_wdata             (tag_wdata),
      .tag_rdata             (tag_rdata),
      .repl_ce               (repl_ce),
      .repl_we               (repl_we),
      .repl_addr             (repl_addr),
      .repl_wdata            (repl_wdata)
  );

  // Snoop filter side of the non-inclusive build
  generate
    if (INCLUSIVE == 0) begin : g_filter
      wire [TAG_W-1:0] vw_send_tag;
      wire [SET_W-1:0] vw_send_set;

      hyl_filter_pipe #(
          .SET_W(SET_W)
      ) u_filter_pipe (
          .clk              (clk),
          .rst              (rst),
          .init_done        (sf_init_done),
          .arb_grant        (arb_grant),
          .req_duse         (req_duse),
          .arb_duse         (arb_duse),
          .ent_line         (req_line[`HYL_LINE_W*`HYL_ENTRIES-1:0]),
          .ent_holds        (ent_holds),
          .ent_front_filter (req_front_filter),
          .s1_valid         (s1_stage_valid),
          .s1_id            (s1_id),
          .s1_set           (s1_line[SET_W-1:0]),
          .s1_tag           (tag_of(s1_line)),
          .s1_kind          (s1_kind),
          .s1_way           (s1_way),
          .s1_snp_data      (s1_snp_data),
          .s1_snp_dirty     (s1_snp_dirty),
          .s1_pass_way      (s1_pass_way),
          .s1_writer_locked (s1_writer_locked),
          .s2_way           (s2_way),
          .s2_way_valid     (s2_way_valid),
          .s2_tags          (s2_tags),
          .s2_locked        (s2_locked),
          .s2_extra_locked  (s2_extra_locked),
          .s2_use_held      (s2_use_held),
          .s2_pass_way      (s2_pass_way),
          .s1_scan_way      (s1_line[SCAN_WAY_LSB+:`HYL_WAY_W]),
          .s2_scan_way      (s2_scan_way),
          .s2_scan_tag      (s2_sf_scan_tag),
          .s2_scan_hit      (s2_sf_scan_hit),
          .s2_scan_locked   (s2_sf_scan_locked),
          .d_valid          (d_take),
          .d_id             (d_id),
          .d_hit            (d_hit),
          .d_tag            (d_tag),
          .repl_victim_found(repl_victim_found),
          .repl_victim_way  (repl_victim_way),
          .d_sf_vector      (sf_hit_vector),
          .d_sf_excl        (sf_hit_excl),
          .d_sf_fwd         (sf_hit_fwd),
          .d_sf_hit         (d_sf_hit),
          .d_sf_hit_locked  (d_sf_hit_locked),
          .d_sf_free        (d_sf_free),
          .d_sf_victim      (d_sf_victim),
          .d_sf_vict_excl   (d_sf_vict_excl),
          .d_sf_vict_in_llc (d_sf_vict_in_llc),
          .d_sf_vict_busy   (d_sf_vict_busy),
          .d_sf_vict_at_fill(d_sf_vict_at_fill),
          .d_sf_own_in_llc  (d_sf_own_in_llc),
          .d_sf_state       (d_sf_state),
          .d_busy           (d_busy),
          .d_holds          (d_holds),
          .d_vw_read        (d_vw_read),
          .d_vw_mine        (d_vw_mine),
          .d_vw_free        (d_vw_free),
          .d_front_filter   (d_front_filter),
          .d_held_way       (d_held_way),
          .writer_index     (writer_index),
          .a_sf_write       (a_sf_write),
          .a_sf_clear       (a_sf_clear),
          .a_sf_touch       (a_sf_touch),
          .a_sf_reread      (a_sf_reread),
          .a_sf_way_sel     (a_sf_way_sel),
          .a_sf_state_write (a_sf_state_write),
          .a_sf_state       (a_sf_state),
          .a_cv             (a_cv),
          .a_excl           (a_excl),
          .a_fwd            (a_fwd),
          .w_side           (w_side),
          .w_need_wb        (w_need_wb),
          .w_id             (w_id),
          .w_set            (w_set),
          .w_tag            (tag_of(w_line)),
          .w_llc_way        (w_llc_way),
          .w_sf_reread      (w_sf_reread),
          .v_tag            (sf_reread_early_tag),
          .v_vector         (sf_reread_early_vector),
          .vw_reserve_valid (vw_reserve_valid),
          .vw_reserve_slot  (vw_reserve_slot),
          .vw_wb_index      (vw_wb_index),
          .vw_idle          (vw_idle),
          .vw_reserved      (vw_reserved),
          .vw_slot          (vw_slot),
          .da_done_valid    (da_done_valid),
          .da_done_slot     (da_done_slot),
          .vw_send_free     (vw_send_free),
          .vw_send_valid    (vw_send_valid),
          .vw_send_index    (vw_send_index),
          .vw_send_set      (vw_send_set),
          .vw_send_tag      (vw_send_tag),
          .retire_valid     (retire_valid),
          .retire_entry     (retire_entry),
          .wake             (sf_wake)
      );

      assign d_writer_read = d_vw_read;
      assign vw_send_line  = line_of(vw_send_tag, vw_send_set);

      wire unused_filter = &{1'b0, s2_lookup};
    end else begin : g_no_filter
      assign sf_init_done           = 1'b1;
      assign arb_duse               = req_duse;
      assign s1_writer_locked       = {`HYL_WAYS{1'b0}};
      assign s1_pass_way            = s1_way;
      assign s2_extra_locked        = {`HYL_WAYS{1'b0}};
      assign s2_use_held            = !s2_lookup;
      assign s2_pass_way            = s2_way;
      assign d_held_way             = {`HYL_WAY_W{1'b0}};
      assign d_writer_read          = 1'b0;
      assign writer_index           = {`HYL_WB_W{1'b0}};
      assign w_sf_reread            = 1'b0;
      assign sf_hit_vector          = {`HYL_NUM_CORES{1'b0}};
      assign sf_hit_excl            = 1'b0;
      assign sf_hit_fwd             = {`HYL_CORE_W{1'b0}};
      assign sf_reread_early_tag    = {TAG_W{1'b0}};
      assign sf_reread_early_vector = {`HYL_NUM_CORES{1'b0}};
      assign s2_sf_scan_tag         = {TAG_W{1'b0}};
      assign s2_sf_scan_hit         = 1'b0;
      assign s2_sf_scan_locked      = 1'b0;
      assign d_sf_hit               = 1'b0;
      assign d_sf_hit_locked        = 1'b0;
      assign d_sf_free              = 1'b0;
      assign d_sf_victim            = 1'b0;
      assign d_sf_vict_excl         = 1'b0;
      assign d_sf_vict_in_llc       = 1'b0;
      assign d_sf_vict_busy         = 1'b0;
      assign d_sf_vict_at_fill      = 1'b0;
      assign d_sf_own_in_llc        = 1'b0;
      assign d_sf_state             = 2'd0;
      assign d_busy                 = 1'b0;
      assign d_holds                = 1'b0;
      assign d_vw_read              = 1'b0;
      assign d_vw_mine              = 1'b0;
      assign d_vw_free              = 1'b1;
      assign d_front_filter         = 1'b0;
      assign vw_idle                = 1'b1;
      assign vw_reserved            = 1'b0;
      assign vw_slot                = {`HYL_CORE_W{1'b0}};
      assign vw_send_valid          = 1'b0;
      assign vw_send_index          = {`HYL_WB_W{1'b0}};
      assign vw_send_line           = {`HYL_LINE_W{1'b0}};
      assign sf_wake                = 1'b0;

      wire unused_filter = &{
        1'b0,
        a_sf_write,
        a_sf_clear,
        a_sf_touch,
        a_sf_way_sel,
        a_sf_state_write,
        a_sf_state,
        req_front_filter,
        vw_reserve_valid,
        vw_reserve_slot,
        vw_wb_index,
        vw_send_free,
        retire_valid,
        retire_entry,
        da_done_slot,
        s2_way_valid,
        s2_tags,
        s2_locked,
        s2_scan_way,
        d_take,
        d_tag,
        w_side,
        w_line,
        w_llc_way
      };
    end
  endgenerate

endmodule
