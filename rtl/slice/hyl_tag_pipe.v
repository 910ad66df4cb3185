`include "hyl_defs.vh"

// Tag pipeline: arbitrate, two SRAM cycles with the 16-way compare at the end
// of the second, decide, write. The set of a pass in flight is frozen by the
// same-set rule, so the locked-way mask is formed in the first SRAM cycle and
// nothing is bypassed. A miss reads its victim's tag entry again in its write
// slot, and the victim stage after the write stage hands it to the tracker.
// Every grant is reported four cycles after the write stage, when a data read
// commanded from decide has its error status. The non-inclusive build looks
// up the snoop filter beside the tags, and the filter side keeps the lock
// masks of both arrays up to date for the passes of its build. The
// maintenance walker's scans come last in arbitration and only read: a scan
// returns one way's valid bit, lock bit and line from its write stage.
module hyl_tag_pipe #(
    parameter INCLUSIVE = 1,
    parameter SLICE_ID = 0,
    parameter SET_W = `HYL_SET_W,
    parameter TAG_ENTRY_W = 43
) (
    input wire clk,
    input wire rst,

    output wire init_done,

    // Requesters: tracker entries 0-31, writeback slots 32-39
    input  wire [              39:0] req_want,
    output wire [              39:0] arb_grant,
    input  wire [          2*40-1:0] req_class,
    input  wire [`HYL_DUSE_W*40-1:0] req_duse,
    input  wire [`HYL_PASS_W*40-1:0] req_kind,
    input  wire [`HYL_LINE_W*40-1:0] req_line,
    input  wire [              39:0] req_set_member,
    input  wire [      SET_W*40-1:0] req_set_next,
    input  wire [              31:0] ent_holds,
    input  wire [ `HYL_WAY_W*32-1:0] ent_way,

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

    input wire                      a_sf_write,
    input wire                      a_sf_clear,
    input wire                      a_sf_touch,
    input wire                      a_sf_reread,
    input wire [               1:0] a_sf_way_sel,
    input wire                      a_sf_state_write,
    input wire [               1:0] a_sf_state,
    input wire [               1:0] a_way_sel,
    input wire                      a_vw_claim,
    input wire [`HYL_NUM_CORES-1:0] a_commit_cv,
    input wire                      a_commit_excl,
    input wire                      a_commit_dirty,

    // Victim writer's writeback buffer entry and send, and retirements
    input  wire                   vw_wb_ready,
    input  wire [  `HYL_WB_W-1:0] vw_wb_index,
    output wire                   vw_wb_take,
    input  wire                   vw_send_free,
    output wire                   vw_send_valid,
    output wire [  `HYL_WB_W-1:0] vw_send_index,
    output wire [`HYL_LINE_W-1:0] vw_send_line,
    input  wire                   retire_valid,
    input  wire [  `HYL_ID_W-1:0] retire_entry,

    output wire w_llc_hit
);

  localparam ROW_W = SET_W - 2;
  localparam TAG_W = `HYL_LINE_W - SET_W - 3;
  localparam ROW_BITS = `HYL_WAYS * `HYL_RRPV_W;
  localparam [`HYL_SLICE_W-1:0] MY_SLICE = SLICE_ID;

  // Write-stage way of the non-inclusive build's filter actions
  localparam [1:0] WAY_PASS = 2'd0;
  localparam [1:0] WAY_VICTIM = 2'd1;
  localparam [1:0] WAY_HELD = 2'd2;

  // A scan carries its way and array above the set in the line registers
  localparam SCAN_WAY_LSB = SET_W;
  localparam SCAN_FILTER_BIT = SET_W + `HYL_WAY_W;

  // Tag entry fields
  localparam F_VALID = TAG_W;
  localparam F_DIRTY = TAG_W + 1;
  localparam F_CV = TAG_W + 2;
  localparam F_EXCL = TAG_W + 2 + `HYL_NUM_CORES;
  localparam F_FWD = TAG_W + 3 + `HYL_NUM_CORES;

  // Line bits kept in the tag: everything above the set index except PA[18:16]
  function [TAG_W-1:0] tag_of;
    input [`HYL_LINE_W-1:0] line_addr;
    integer bit_index;
    integer kept;
    begin
      tag_of = {TAG_W{1'b0}};
      kept   = 0;
      for (bit_index = SET_W; bit_index < `HYL_LINE_W; bit_index = bit_index + 1) begin
        if ((bit_index < 10) || (bit_index > 12)) begin
          tag_of[kept] = line_addr[bit_index];
          kept = kept + 1;
        end
      end
    end
  endfunction

  // PA[16], PA[17] and PA[18] each sit in one term of the slice fold
  function [`HYL_LINE_W-1:0] line_of;
    input [TAG_W-1:0] tag;
    input [SET_W-1:0] set;
    integer bit_index;
    integer kept;
    integer term;
    reg folded;
    begin
      line_of = {`HYL_LINE_W{1'b0}};
      kept = 0;
      for (bit_index = 0; bit_index < `HYL_LINE_W; bit_index = bit_index + 1) begin
        if (bit_index < SET_W) begin
          line_of[bit_index] = set[bit_index];
        end else if ((bit_index < 10) || (bit_index > 12)) begin
          line_of[bit_index] = tag[kept];
          kept = kept + 1;
        end
      end
      for (bit_index = 10; bit_index <= 12; bit_index = bit_index + 1) begin
        folded = MY_SLICE[bit_index%3];
        for (term = bit_index % 3; term < `HYL_LINE_W; term = term + 3) begin
          if (term != bit_index) begin
            folded = folded ^ line_of[term];
          end
        end
        line_of[bit_index] = folded;
      end
    end
  endfunction

  // Initialization walk
  reg  initializing_reg;
  wire initializing = initializing_reg;
  wire sf_init_done;
  assign init_done = !initializing && sf_init_done;

  // Stage registers
  reg s1_valid_reg;
  reg [`HYL_ID_W-1:0] s1_id_reg;
  reg [`HYL_PASS_W-1:0] s1_kind_reg;
  reg [`HYL_LINE_W-1:0] s1_line_reg;

  reg s2_valid_reg;
  reg [`HYL_ID_W-1:0] s2_id_reg;
  reg [`HYL_PASS_W-1:0] s2_kind_reg;
  reg [`HYL_LINE_W-1:0] s2_line_reg;
  reg s2_evt_reg;
  reg s2_head_reg;
  reg [`HYL_AGENT_W-1:0] s2_agent_reg;
  reg [2:0] s2_op_reg;
  reg [`HYL_WAY_W-1:0] s2_way_reg;
  reg [`HYL_WB_W-1:0] s2_wb_index_reg;
  reg [4:0] s2_flags_reg;
  reg [`HYL_WAYS-1:0] s2_locked_reg;
  reg [`HYL_WAYS-1:0] s2_allowed_reg;
  reg s2_set_wait_reg;

  reg d_valid_reg;
  reg [`HYL_ID_W-1:0] d_id_reg;
  reg [`HYL_PASS_W-1:0] d_kind_reg;
  reg [`HYL_LINE_W-1:0] d_line_reg;
  reg d_evt_reg;
  reg d_head_reg;
  reg [`HYL_AGENT_W-1:0] d_agent_reg;
  reg [2:0] d_op_reg;
  reg [`HYL_WB_W-1:0] d_wb_index_reg;
  reg [4:0] d_flags_reg;
  reg d_hit_reg;
  reg [`HYL_WAY_W-1:0] d_sel_way_reg;
  reg [TAG_ENTRY_W-1:0] d_entry_reg;
  reg d_hit_locked_reg;
  reg [`HYL_WAYS-1:0] d_way_valid_reg;
  reg [`HYL_WAYS-1:0] d_way_dirty_reg;
  reg [`HYL_WAYS-1:0] d_way_empty_reg;
  reg [`HYL_WAYS-1:0] d_way_excl_reg;
  reg [ROW_BITS-1:0] d_rrpv_reg;
  reg [`HYL_WAYS-1:0] d_cand_reg;
  reg d_set_wait_reg;

  reg w_valid_reg;
  reg [`HYL_ID_W-1:0] w_id_reg;
  reg [`HYL_LINE_W-1:0] w_line_reg;
  reg [`HYL_PASS_W-1:0] w_kind_reg;
  reg w_evt_reg;
  reg [`HYL_ACT_W-1:0] w_act_reg;
  reg [`HYL_WAIT_W-1:0] w_reason_reg;
  reg w_retry_ok_reg;
  reg [1:0] w_grant_reg;
  reg w_read_reg;
  reg w_llc_write_reg;
  reg w_deliver_reg;
  reg w_comp_reg;
  reg w_commit_reg;
  reg w_lock_reg;
  reg [`HYL_WAY_W-1:0] w_way_reg;
  reg [`HYL_WAY_W-1:0] w_llc_way_reg;
  reg w_tag_write_reg;
  reg [TAG_ENTRY_W-1:0] w_tag_word_reg;
  reg w_repl_write_reg;
  reg [ROW_BITS-1:0] w_rrpv_reg;
  reg w_snoop_reg;
  reg [`HYL_NUM_CORES-1:0] w_snp_targets_reg;
  reg w_snp_primary_valid_reg;
  reg [`HYL_CORE_W-1:0] w_snp_primary_reg;
  reg [1:0] w_snp_primary_op_reg;
  reg [3:0] w_snp_count_reg;
  reg w_vict_reg;
  reg w_vict_dirty_reg;
  reg w_need_wb_reg;
  reg w_need_snpq_reg;
  reg w_mem_read_reg;
  reg w_reread_reg;
  reg w_hit_reg;
  reg [`HYL_NUM_CORES-1:0] w_commit_cv_reg;
  reg w_commit_excl_reg;
  reg w_commit_dirty_reg;
  reg w_maint_reg;
  reg [`HYL_WB_W-1:0] w_wb_index_reg;
  reg w_scan_reg;
  reg w_scan_hit_reg;
  reg w_scan_locked_reg;
  reg [`HYL_WAY_W-1:0] w_scan_way_reg;
  reg w_scan_filter_reg;

  reg v_valid_reg;
  reg v_filter_reg;
  reg [`HYL_ID_W-1:0] v_id_reg;
  reg [`HYL_WAY_W-1:0] v_way_reg;
  reg [SET_W-1:0] v_req_line_reg;

  // Commit delay line, W+1 to W+4
  localparam COMMIT_W = `HYL_ID_W + 2 + `HYL_NUM_CORES + 3;
  reg [3:0] c_valid_reg;
  reg [COMMIT_W-1:0] c_data_reg[0:3];

  // Snoop filter signals used outside its generate block
  wire [`HYL_NUM_CORES-1:0] sf_hit_vector;
  wire sf_hit_excl;
  wire [`HYL_CORE_W-1:0] sf_hit_fwd;
  wire w_sf_reread;
  wire [`HYL_WAY_W-1:0] s1_pass_way;
  wire [`HYL_WAYS-1:0] s2_extra_locked;
  wire [`HYL_WAY_W-1:0] s2_pass_way;
  wire [TAG_W-1:0] sf_reread_early_tag;
  wire [`HYL_NUM_CORES-1:0] sf_reread_early_vector;
  wire [TAG_W-1:0] s2_sf_scan_tag;
  wire s2_sf_scan_hit;
  wire s2_sf_scan_locked;

  // Wake events on the set of each stage
  wire evt_s1 = mask_update || (rel_valid && (rel_set == s1_line_reg[SET_W-1:0]));
  wire evt_s2 = mask_update || (rel_valid && (rel_set == s2_line_reg[SET_W-1:0]));
  wire evt_d = mask_update || (rel_valid && (rel_set == d_line_reg[SET_W-1:0]));
  wire evt_w = mask_update || (rel_valid && (rel_set == w_line_reg[SET_W-1:0]));

  // Arbitration
  wire [SET_W*40-1:0] req_sets;
  wire [`HYL_DUSE_W*40-1:0] arb_duse;
  wire arb_valid;
  wire [`HYL_ID_W-1:0] arb_id;
  wire scan_grant;

  hyl_tag_arb #(
      .NUM_REQ(40),
      .SET_W  (SET_W)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .enable(init_done),
      .req_want(req_want),
      .req_class(req_class),
      .req_duse(arb_duse),
      .req_set(req_sets),
      .scan_want(s_scan_valid),
      .scan_set(s_scan_set),
      .scan_grant(scan_grant),
      .flight_valid({w_valid_reg || w_scan_reg, d_valid_reg, s2_valid_reg, s1_valid_reg}),
      .flight_set({
        w_line_reg[SET_W-1:0], d_line_reg[SET_W-1:0], s2_line_reg[SET_W-1:0], s1_line_reg[SET_W-1:0]
      }),
      .decide_valid(d_valid_reg),
      .decide_bank(d_line_reg[1:0]),
      .grant_valid(arb_valid),
      .grant(arb_grant),
      .grant_id(arb_id),
      .write_in_3(write_in_3)
  );

  assign s_scan_ready = scan_grant;

  reg [`HYL_LINE_W-1:0] arb_line;
  reg [`HYL_PASS_W-1:0] arb_kind;
  integer req;

  genvar g;
  generate
    for (g = 0; g < 40; g = g + 1) begin : g_set
      assign req_sets[g*SET_W+:SET_W] = req_line[g*`HYL_LINE_W+:SET_W];
    end
  endgenerate

  always @(*) begin
    arb_line = {`HYL_LINE_W{1'b0}};
    arb_kind = `HYL_PASS_REQ;
    if (scan_grant) begin
      arb_line[SET_W-1:0] = s_scan_set;
      arb_line[SCAN_WAY_LSB+:`HYL_WAY_W] = s_scan_way;
      arb_line[SCAN_FILTER_BIT] = s_scan_filter && (INCLUSIVE == 0);
      arb_kind = `HYL_PASS_SCAN;
    end
    for (req = 0; req < 40; req = req + 1) begin
      if (arb_grant[req]) begin
        arb_line = arb_line | req_line[req*`HYL_LINE_W+:`HYL_LINE_W];
        arb_kind = arb_kind | req_kind[req*`HYL_PASS_W+:`HYL_PASS_W];
      end
    end
  end

  // S1: lock mask and set waiters of the pass's set. The non-inclusive build
  // leaves out the pass's own entry, which may come back holding a way.
  wire [SET_W-1:0] s1_set = s1_line_reg[SET_W-1:0];
  wire [`HYL_WAYS-1:0] s1_writer_locked;
  reg [`HYL_WAYS-1:0] s1_locked;
  reg s1_set_members;
  integer ent;

  always @(*) begin
    s1_locked = s1_writer_locked;
    for (ent = 0; ent < 32; ent = ent + 1) begin
      if (ent_holds[ent] && (req_line[ent*`HYL_LINE_W+:SET_W] == s1_set) &&
          ((INCLUSIVE != 0) || (ent[`HYL_ID_W-1:0] != s1_id_reg))) begin
        s1_locked[ent_way[ent*`HYL_WAY_W+:`HYL_WAY_W]] = 1'b1;
      end
    end
    s1_set_members = 1'b0;
    for (ent = 0; ent < 40; ent = ent + 1) begin
      if (req_set_member[ent] && (req_line[ent*`HYL_LINE_W+:SET_W] == s1_set)) begin
        s1_set_members = 1'b1;
      end
    end
  end

  // An I/O write that misses may only take a way of the I/O mask
  wire s1_io_write = s1_op[2] && (s1_op[1:0] != 2'b00);
  wire [`HYL_WAYS-1:0] s1_allowed = s1_io_write ? cfg_io_mask :
      cfg_cos_masks[s1_cos*`HYL_WAYS+:`HYL_WAYS];

  // Scans are not the tracker's passes
  wire s1_scan = s1_kind_reg == `HYL_PASS_SCAN;
  assign s1_valid = s1_valid_reg && !s1_scan;
  assign s1_id    = s1_id_reg;
  assign s1_line  = s1_line_reg;

  // S2: compare
  wire [1:0] s2_bank = s2_line_reg[1:0];
  wire [`HYL_WAYS*TAG_ENTRY_W-1:0] s2_row = tag_rdata[s2_bank*`HYL_WAYS*TAG_ENTRY_W+:`HYL_WAYS*TAG_ENTRY_W];
  wire [TAG_W-1:0] s2_tag = tag_of(s2_line_reg);
  wire s2_lookup = (s2_kind_reg == `HYL_PASS_REQ) || (s2_kind_reg == `HYL_PASS_EVICT);

  reg [`HYL_WAYS-1:0] s2_hits;
  reg [`HYL_WAYS-1:0] s2_way_valid;
  reg [`HYL_WAYS-1:0] s2_way_dirty;
  wire [`HYL_WAYS-1:0] s2_way_empty;
  wire [`HYL_WAYS-1:0] s2_way_excl;
  reg [`HYL_WAY_W-1:0] s2_hit_way;
  integer way;

  always @(*) begin
    s2_hit_way = {`HYL_WAY_W{1'b0}};
    for (way = 0; way < `HYL_WAYS; way = way + 1) begin
      s2_way_valid[way] = s2_row[way*TAG_ENTRY_W+F_VALID];
      s2_way_dirty[way] = s2_row[way*TAG_ENTRY_W+F_DIRTY];
      s2_hits[way] = s2_way_valid[way] && (s2_row[way*TAG_ENTRY_W+:TAG_W] == s2_tag);
      if (s2_hits[way]) begin
        s2_hit_way = way[`HYL_WAY_W-1:0];
      end
    end
  end

  genvar column_way;
  generate
    if (INCLUSIVE != 0) begin : g_presence_bits
      for (column_way = 0; column_way < `HYL_WAYS; column_way = column_way + 1) begin : g_way
        assign s2_way_empty[column_way] =
            s2_row[column_way*TAG_ENTRY_W+F_CV+:`HYL_NUM_CORES] == {`HYL_NUM_CORES{1'b0}};
        assign s2_way_excl[column_way] = s2_row[column_way*TAG_ENTRY_W+F_EXCL];
      end
    end else begin : g_no_presence_bits
      // The LLC keeps no presence in this build
      assign s2_way_empty = {`HYL_WAYS{1'b1}};
      assign s2_way_excl  = {`HYL_WAYS{1'b0}};
    end
  endgenerate

  wire s2_hit = |s2_hits;
  wire s2_use_held;
  wire [`HYL_WAYS-1:0] s2_locked = s2_locked_reg | s2_extra_locked;

  // A scan selects its visited way, and a filter scan brings the filter
  // entry's tag and valid bit in the LLC entry's place
  wire s2_scan = s2_kind_reg == `HYL_PASS_SCAN;
  wire [`HYL_WAY_W-1:0] s2_scan_way = s2_line_reg[SCAN_WAY_LSB+:`HYL_WAY_W];
  wire s2_filter_scan = s2_scan && s2_line_reg[SCAN_FILTER_BIT];
  wire [`HYL_WAY_W-1:0] s2_sel_way = s2_scan ? s2_scan_way : s2_use_held ? s2_pass_way : s2_hit_way;
  wire [TAG_ENTRY_W-1:0] s2_way_entry = s2_row[s2_sel_way*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire [TAG_ENTRY_W-1:0] s2_sel_entry = s2_filter_scan ?
      {{(TAG_ENTRY_W - TAG_W - 1) {1'b0}}, s2_sf_scan_hit, s2_sf_scan_tag} : s2_way_entry;
  wire s2_sel_locked = s2_filter_scan ? s2_sf_scan_locked :
      s2_locked[s2_scan ? s2_scan_way : s2_hit_way];
  wire [ROW_BITS-1:0] s2_rrpv = repl_rdata[s2_bank*ROW_BITS+:ROW_BITS];

  // Decide
  assign d_kind         = d_kind_reg;
  assign d_op           = d_op_reg;
  assign d_set          = d_line_reg[SET_W-1:0];
  assign d_agent        = d_agent_reg;
  assign d_head         = d_head_reg;
  assign d_hit          = d_hit_reg;
  assign d_hit_locked   = d_hit_locked_reg;
  assign d_valid_bit    = d_entry_reg[F_VALID];
  assign d_dirty_bit    = d_entry_reg[F_DIRTY];
  assign d_set_wait     = d_set_wait_reg;
  assign d_victim_found = repl_victim_found;
  assign d_vict_valid   = d_way_valid_reg[repl_victim_way];
  assign d_vict_dirty   = d_way_dirty_reg[repl_victim_way];
  assign d_vict_empty   = d_way_empty_reg[repl_victim_way];
  assign d_vict_excl    = d_way_excl_reg[repl_victim_way];
  assign d_snp_data     = d_flags_reg[0];
  assign d_snp_dirty    = d_flags_reg[1];
  assign d_snp_kept     = d_flags_reg[2];
  assign d_comp_mode    = d_flags_reg[3];
  assign d_fill_err     = d_flags_reg[4];

  generate
    if (INCLUSIVE != 0) begin : g_presence_fields
      assign d_cv   = d_entry_reg[F_CV+:`HYL_NUM_CORES];
      assign d_excl = d_entry_reg[F_EXCL];
      assign d_fwd  = d_entry_reg[F_FWD+:`HYL_CORE_W];
    end else begin : g_filter_fields
      assign d_cv   = sf_hit_vector;
      assign d_excl = sf_hit_excl;
      assign d_fwd  = sf_hit_fwd;
    end
  endgenerate

  wire d_scan = d_kind_reg == `HYL_PASS_SCAN;
  wire d_take = d_valid_reg && !d_scan;
  wire d_is_vict = d_kind_reg == `HYL_PASS_VICT;

  // A maintenance transaction works on its own line's way, never on a
  // replacement victim, and its dirty data sits in its writeback buffer slot
  wire d_maint = d_agent_reg == `HYL_MAINT_AGENT;
  wire [`HYL_LINE_W-1:0] d_scan_line = line_of(d_entry_reg[TAG_W-1:0], d_line_reg[SET_W-1:0]);

  assign repl_op_valid = d_take && a_repl_valid;
  assign repl_op = a_repl_op;
  assign repl_op_set = d_line_reg[SET_W-1:0];
  assign repl_op_way = d_sel_way_reg;
  assign repl_rrpv_in = d_rrpv_reg;
  assign repl_cand = d_cand_reg;
  assign repl_invalid = ~d_way_valid_reg;
  assign repl_empty = d_way_empty_reg;

  // Hit data and victim data leave from decide
  wire d_writer_read;
  wire [`HYL_WB_W-1:0] writer_index;
  wire [`HYL_WB_W-1:0] d_out_index = d_is_vict ? d_wb_index_reg : writer_index;
  assign da_rd_valid = d_take && (a_llc_read || d_is_vict || d_writer_read);
  assign da_rd_bank = d_line_reg[1:0];
  assign da_rd_set = d_line_reg[SET_W-1:2];
  assign da_rd_way = d_sel_way_reg;
  assign da_rd_slot  = (d_is_vict || d_writer_read) ?
      (`HYL_SLOT_WB_OUT + {{(`HYL_SLOT_W - `HYL_WB_W) {1'b0}}, d_out_index}) :
      {1'b0, d_id_reg[`HYL_ENTRY_W-1:0]};

  // New tag entry
  wire [TAG_W-1:0] d_new_tag = a_tag_new ? tag_of(d_line_reg) : d_entry_reg[TAG_W-1:0];
  wire [TAG_ENTRY_W-1:0] d_tag_word;
  generate
    if (INCLUSIVE != 0) begin : g_word_incl
      assign d_tag_word = {a_fwd, a_excl, a_cv, a_tag_dirty, a_tag_valid, d_new_tag};
    end else begin : g_word_nonincl
      assign d_tag_word = {a_tag_dirty, a_tag_valid, d_new_tag};
    end
  endgenerate

  // Write-stage way, and what the commit reports
  wire d_in_llc = a_tag_write && a_tag_valid;
  wire [`HYL_WAY_W-1:0] d_held_way;
  reg [`HYL_WAY_W-1:0] d_write_way;
  reg [`HYL_WAY_W-1:0] d_llc_way;
  reg [`HYL_NUM_CORES-1:0] d_commit_cv;
  reg d_commit_excl;
  reg d_commit_dirty;

  always @(*) begin
    if (INCLUSIVE != 0) begin
      d_write_way    = ((a_act == `HYL_ACT_MISS) && !d_maint) ? repl_victim_way : d_sel_way_reg;
      d_llc_way      = d_write_way;
      d_commit_cv    = d_in_llc ? a_cv : {`HYL_NUM_CORES{1'b0}};
      d_commit_excl  = d_in_llc && a_excl;
      d_commit_dirty = d_in_llc && a_tag_dirty;
    end else begin
      // A pass that keeps the entry's held way still writes the way it selected
      d_write_way    = (a_way_sel == WAY_PASS) ? d_sel_way_reg :
          (a_way_sel == WAY_VICTIM) ? repl_victim_way : d_held_way;
      d_llc_way = (a_way_sel == WAY_HELD) ? d_sel_way_reg : d_write_way;
      d_commit_cv = a_commit_cv;
      d_commit_excl = a_commit_excl;
      d_commit_dirty = a_commit_dirty;
    end
  end

  // Stage advance
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      d_valid_reg  <= 1'b0;
      w_valid_reg  <= 1'b0;
      w_scan_reg   <= 1'b0;
      v_valid_reg  <= 1'b0;
      c_valid_reg  <= 4'd0;
    end else begin
      s1_valid_reg <= arb_valid;
      s2_valid_reg <= s1_valid_reg;
      d_valid_reg  <= s2_valid_reg;
      w_valid_reg  <= d_valid_reg && !d_scan;
      w_scan_reg   <= d_valid_reg && d_scan;
      v_valid_reg  <= w_valid_reg && (w_reread_reg || w_sf_reread) && !w_hold;
      c_valid_reg  <= {c_valid_reg[2:0], w_valid_reg && w_commit_reg};
    end
  end

  always @(posedge clk) begin
    // Arbitrate to S1
    s1_id_reg <= arb_id;
    s1_kind_reg <= arb_kind;
    s1_line_reg <= arb_line;

    // S1 to S2
    s2_id_reg <= s1_id_reg;
    s2_kind_reg <= s1_kind_reg;
    s2_line_reg <= s1_line_reg;
    s2_evt_reg <= evt_s1;
    s2_head_reg <= s1_head;
    s2_agent_reg <= s1_agent;
    s2_op_reg <= s1_op;
    s2_way_reg <= s1_pass_way;
    s2_wb_index_reg <= s1_wb_index;
    s2_flags_reg <= {s1_fill_err, s1_comp_mode, s1_snp_kept, s1_snp_dirty, s1_snp_data};
    s2_locked_reg <= s1_locked;
    s2_allowed_reg <= s1_allowed;
    s2_set_wait_reg <= s1_set_members && !s1_set_head;

    // S2 to decide
    d_id_reg <= s2_id_reg;
    d_kind_reg <= s2_kind_reg;
    d_line_reg <= s2_line_reg;
    d_evt_reg <= s2_evt_reg || evt_s2;
    d_head_reg <= s2_head_reg;
    d_agent_reg <= s2_agent_reg;
    d_op_reg <= s2_op_reg;
    d_wb_index_reg <= s2_wb_index_reg;
    d_flags_reg <= s2_flags_reg;
    d_hit_reg <= s2_hit;
    d_sel_way_reg <= s2_sel_way;
    d_entry_reg <= s2_sel_entry;
    d_hit_locked_reg <= s2_sel_locked;
    d_way_valid_reg <= s2_way_valid;
    d_way_dirty_reg <= s2_way_dirty;
    d_way_empty_reg <= s2_way_empty;
    d_way_excl_reg <= s2_way_excl;
    d_rrpv_reg <= s2_rrpv;
    d_cand_reg <= s2_allowed_reg & ~s2_locked;
    d_set_wait_reg <= s2_set_wait_reg;

    // Decide to write
    w_id_reg <= d_id_reg;
    w_kind_reg <= d_kind_reg;
    w_evt_reg <= d_evt_reg || evt_d;
    w_act_reg <= a_act;
    w_reason_reg <= a_reason;
    w_retry_ok_reg <= a_retry_ok;
    w_grant_reg <= a_grant;
    w_read_reg <= a_llc_read;
    w_llc_write_reg <= a_llc_write;
    w_deliver_reg <= a_deliver;
    w_comp_reg <= a_comp;
    w_commit_reg <= a_commit;
    w_lock_reg <= a_lock;
    w_way_reg <= d_write_way;
    w_llc_way_reg <= d_llc_way;
    w_tag_write_reg <= a_tag_write;
    w_repl_write_reg <= a_repl_valid;
    w_snoop_reg <= a_snoop;
    w_snp_targets_reg <= a_snp_targets;
    w_snp_primary_valid_reg <= a_snp_primary_valid;
    w_snp_primary_reg <= a_snp_primary;
    w_snp_primary_op_reg <= a_snp_primary_op;
    w_snp_count_reg <= a_snp_count;
    w_vict_reg <= a_vict;
    w_vict_dirty_reg <= a_vict_dirty;
    w_need_wb_reg <= a_need_wb;
    w_need_snpq_reg <= a_need_snpq;
    w_mem_read_reg <= a_mem_read;
    w_reread_reg <= (a_act == `HYL_ACT_MISS) && a_vict && !a_sf_reread && !d_maint;
    w_hit_reg <= d_hit_reg;
    w_commit_cv_reg <= d_commit_cv;
    w_commit_excl_reg <= d_commit_excl;
    w_commit_dirty_reg <= d_commit_dirty;
    w_maint_reg <= d_maint;
    w_wb_index_reg <= d_wb_index_reg;
    w_scan_hit_reg <= d_entry_reg[F_VALID];
    w_scan_locked_reg <= d_hit_locked_reg;
    w_scan_way_reg <= d_line_reg[SCAN_WAY_LSB+:`HYL_WAY_W];
    w_scan_filter_reg <= d_line_reg[SCAN_FILTER_BIT];

    // Write to victim stage
    v_filter_reg <= w_sf_reread;
    v_id_reg <= w_id_reg;
    v_way_reg <= w_llc_way_reg;
    v_req_line_reg <= w_line_reg[SET_W-1:0];

    // Commit delay line
    c_data_reg[0] <= {
      w_read_reg, w_commit_dirty_reg, w_commit_excl_reg, w_commit_cv_reg, w_grant_reg, w_id_reg
    };
    c_data_reg[1] <= c_data_reg[0];
    c_data_reg[2] <= c_data_reg[1];
    c_data_reg[3] <= c_data_reg[2];
  end

  // The initialization walk counts rows in the write stage's line register
  // and writes zeros from its tag word and replacement row. The macros then
  // see those registers alone, and no walk flag sits on their data or
  // address pins.
  always @(posedge clk) begin
    if (rst) begin
      initializing_reg <= 1'b1;
      w_line_reg <= {`HYL_LINE_W{1'b0}};
      w_tag_word_reg <= {TAG_ENTRY_W{1'b0}};
      w_rrpv_reg <= {ROW_BITS{1'b0}};
    end else if (initializing) begin
      initializing_reg <= !(&w_line_reg[SET_W-1:2]);
      w_line_reg[SET_W-1:2] <= w_line_reg[SET_W-1:2] + 1'b1;
    end else begin
      w_line_reg <= d_scan ? d_scan_line : d_line_reg;
      w_tag_word_reg <= d_tag_word;
      w_rrpv_reg <= repl_rrpv_out;
    end
  end

  // Write stage
  wire w_take = w_valid_reg;
  wire w_side = w_take && !w_hold;
  wire [1:0] w_bank = w_line_reg[1:0];

  assign w_valid = w_valid_reg;
  assign w_id = w_id_reg;
  assign w_set = w_line_reg[SET_W-1:0];
  assign w_kind = w_kind_reg;
  assign w_act = w_act_reg;
  assign w_reason = w_reason_reg;
  assign w_retry = (w_act_reg == `HYL_ACT_PARK) && w_retry_ok_reg && (w_evt_reg || evt_w);
  assign w_grant = w_grant_reg;
  assign w_deliver = w_deliver_reg;
  assign w_comp = w_comp_reg;
  assign w_commit = w_commit_reg;
  assign w_way = w_way_reg;
  assign w_lock = w_lock_reg;
  assign w_snp_count = w_snp_count_reg;
  assign w_vict = w_vict_reg;
  assign w_vict_snoop = w_reread_reg || w_sf_reread;
  assign w_llc_hit = w_hit_reg;
  assign w_vict_dirty = w_vict_dirty_reg;
  assign w_need_wb = w_need_wb_reg;
  assign w_need_snpq = w_need_snpq_reg;
  assign w_mem_read = w_mem_read_reg;
  assign w_maint = w_maint_reg;

  // Scan result
  assign m_scan_rsp_valid = w_scan_reg;
  assign m_scan_rsp_set = w_line_reg[SET_W-1:0];
  assign m_scan_rsp_way = w_scan_way_reg;
  assign m_scan_rsp_filter = w_scan_filter_reg;
  assign m_scan_rsp_hit = w_scan_hit_reg;
  assign m_scan_rsp_locked = w_scan_locked_reg;
  assign m_scan_rsp_line = w_line_reg;

  assign da_wr_valid = w_take && w_llc_write_reg;
  assign da_wr_bank = w_bank;
  assign da_wr_set = w_line_reg[SET_W-1:2];
  assign da_wr_way = w_llc_way_reg;
  assign da_wr_slot = w_maint_reg ?
      (`HYL_SLOT_WB_OUT + {{(`HYL_SLOT_W - `HYL_WB_W) {1'b0}}, w_wb_index_reg}) : w_id_reg;

  assign job0_valid = w_side && w_snoop_reg;
  assign job0_targets = w_snp_targets_reg;
  assign job0_primary_valid = w_snp_primary_valid_reg;
  assign job0_primary = w_snp_primary_reg;
  assign job0_primary_op = w_snp_primary_op_reg;
  assign job0_line = w_line_reg;
  assign job0_entry = w_id_reg[`HYL_ENTRY_W-1:0];

  // Victim stage, one cycle after the write stage's re-read of the LLC or
  // filter victim
  wire [1:0] v_bank = v_req_line_reg[1:0];
  wire [5:0] v_column = {v_bank, v_way_reg};
  wire [TAG_ENTRY_W-1:0] v_entry = tag_rdata[v_column*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire unused_victim_bits = &{1'b0, v_entry[TAG_ENTRY_W-1:TAG_W]};
  wire unused_set_next = &{1'b0, req_set_next};
  wire [`HYL_NUM_CORES-1:0] v_cv;
  wire [TAG_W-1:0] v_tag = v_filter_reg ? sf_reread_early_tag : v_entry[TAG_W-1:0];
  generate
    if (INCLUSIVE != 0) begin : g_victim_cv
      assign v_cv = v_entry[F_CV+:`HYL_NUM_CORES];
    end else begin : g_victim_filter
      assign v_cv = v_filter_reg ? sf_reread_early_vector : {`HYL_NUM_CORES{1'b0}};
    end
  endgenerate

  reg [3:0] v_count;
  integer core;
  always @(*) begin
    v_count = 4'd0;
    for (core = 0; core < `HYL_NUM_CORES; core = core + 1) begin
      v_count = v_count + {3'd0, v_cv[core]};
    end
  end

  assign v_valid      = v_valid_reg;
  assign v_id         = v_id_reg;
  assign v_snp_count  = v_count;
  assign v_line       = line_of(v_tag, v_req_line_reg);
  assign job1_valid   = v_valid_reg && (v_cv != {`HYL_NUM_CORES{1'b0}});
  assign job1_targets = v_cv;
  assign job1_line    = v_line;
  assign job1_entry   = v_id_reg[`HYL_ENTRY_W-1:0];

  // Snoop filter side of the non-inclusive build
  generate
    if (INCLUSIVE == 0) begin : g_filter
      wire [`HYL_WAYS*TAG_W-1:0] s2_tags;
      wire [TAG_W-1:0] vw_send_tag;
      wire [SET_W-1:0] vw_send_set;

      genvar column;
      for (column = 0; column < `HYL_WAYS; column = column + 1) begin : g_tag
        assign s2_tags[column*TAG_W+:TAG_W] = s2_row[column*TAG_ENTRY_W+:TAG_W];
      end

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
          .req_set_member   (req_set_member),
          .s1_valid         (s1_valid_reg),
          .s1_id            (s1_id_reg),
          .s1_set           (s1_set),
          .s1_tag           (tag_of(s1_line_reg)),
          .s1_kind          (s1_kind_reg),
          .s1_way           (s1_way),
          .s1_snp_data      (s1_snp_data),
          .s1_snp_dirty     (s1_snp_dirty),
          .s1_pass_way      (s1_pass_way),
          .s1_writer_locked (s1_writer_locked),
          .s2_way           (s2_way_reg),
          .s2_way_valid     (s2_way_valid),
          .s2_tags          (s2_tags),
          .s2_locked        (s2_locked_reg),
          .s2_extra_locked  (s2_extra_locked),
          .s2_use_held      (s2_use_held),
          .s2_pass_way      (s2_pass_way),
          .s1_scan_way      (s1_line_reg[SCAN_WAY_LSB+:`HYL_WAY_W]),
          .s2_scan_way      (s2_scan_way),
          .s2_scan_tag      (s2_sf_scan_tag),
          .s2_scan_hit      (s2_sf_scan_hit),
          .s2_scan_locked   (s2_sf_scan_locked),
          .d_valid          (d_take),
          .d_id             (d_id_reg),
          .d_hit            (d_hit_reg),
          .d_tag            (d_entry_reg[TAG_W-1:0]),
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
          .d_held_way       (d_held_way),
          .writer_index     (writer_index),
          .a_sf_write       (a_sf_write),
          .a_sf_clear       (a_sf_clear),
          .a_sf_touch       (a_sf_touch),
          .a_sf_reread      (a_sf_reread),
          .a_sf_way_sel     (a_sf_way_sel),
          .a_sf_state_write (a_sf_state_write),
          .a_sf_state       (a_sf_state),
          .a_vw_claim       (a_vw_claim),
          .a_cv             (a_cv),
          .a_excl           (a_excl),
          .a_fwd            (a_fwd),
          .w_side           (w_side),
          .w_id             (w_id_reg),
          .w_set            (w_line_reg[SET_W-1:0]),
          .w_tag            (tag_of(w_line_reg)),
          .w_llc_way        (w_llc_way_reg),
          .w_sf_reread      (w_sf_reread),
          .v_tag            (sf_reread_early_tag),
          .v_vector         (sf_reread_early_vector),
          .vw_wb_ready      (vw_wb_ready),
          .vw_wb_index      (vw_wb_index),
          .vw_wb_take       (vw_wb_take),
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

      wire unused_filter = &{1'b0, s2_lookup, a_way_sel};
    end else begin : g_no_filter
      assign sf_init_done           = 1'b1;
      assign arb_duse               = req_duse;
      assign s1_writer_locked       = {`HYL_WAYS{1'b0}};
      assign s1_pass_way            = s1_way;
      assign s2_extra_locked        = {`HYL_WAYS{1'b0}};
      assign s2_use_held            = !s2_lookup;
      assign s2_pass_way            = s2_way_reg;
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
      assign vw_wb_take             = 1'b0;
      assign vw_send_valid          = 1'b0;
      assign vw_send_index          = {`HYL_WB_W{1'b0}};
      assign vw_send_line           = {`HYL_LINE_W{1'b0}};
      assign sf_wake                = 1'b0;

      wire unused_filter = &{
        1'b0,
        a_sf_write,
        a_sf_clear,
        a_sf_touch,
        a_sf_reread,
        a_sf_way_sel,
        a_sf_state_write,
        a_sf_state,
        a_way_sel,
        a_vw_claim,
        a_commit_cv,
        a_commit_excl,
        a_commit_dirty,
        vw_wb_ready,
        vw_wb_index,
        vw_send_free,
        retire_valid,
        retire_entry,
        da_done_slot,
        v_filter_reg,
        sf_hit_vector,
        sf_hit_excl,
        sf_hit_fwd,
        sf_reread_early_tag,
        sf_reread_early_vector,
        d_held_way
      };
    end
  endgenerate

  // Commit four cycles after the write stage, with the data read's error status
  wire [COMMIT_W-1:0] c_out = c_data_reg[3];
  wire c_read = c_out[COMMIT_W-1];
  assign commit_valid     = c_valid_reg[3];
  assign commit_id        = c_out[`HYL_ID_W-1:0];
  assign commit_read_err  = c_read && da_done_valid && da_done_err;
  assign commit_grant     = commit_read_err ? `HYL_GRANT_NONE : c_out[`HYL_ID_W+:2];
  assign commit_presence  = c_out[`HYL_ID_W+2+:`HYL_NUM_CORES];
  // A read error takes the exclusive bit back only where it takes back a grant
  assign commit_excl      = c_out[`HYL_ID_W+2+`HYL_NUM_CORES] &&
      !(commit_read_err && (c_out[`HYL_ID_W+:2] != `HYL_GRANT_NONE));
  assign commit_llc_dirty = c_out[`HYL_ID_W+3+`HYL_NUM_CORES];

  // SRAM ports: S1 reads, the write stage writes or reads the victim, and the
  // initialization walk writes every row of all four banks
  wire [1:0] s1_bank = s1_line_reg[1:0];
  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      wire s1_here = s1_valid_reg && (s1_bank == b);
      wire w_write_here = w_take && w_tag_write_reg && (w_bank == b);
      wire w_reread_here = w_side && w_reread_reg && (w_bank == b);
      wire w_repl_here = w_side && w_repl_write_reg && (w_bank == b);
      wire [`HYL_WAYS-1:0] w_way_bit = {{(`HYL_WAYS - 1) {1'b0}}, 1'b1} << w_llc_way_reg;

      assign tag_ce[b*`HYL_WAYS+:`HYL_WAYS] = (initializing || s1_here) ? {`HYL_WAYS{1'b1}} :
          (w_write_here || w_reread_here) ? w_way_bit : {`HYL_WAYS{1'b0}};
      assign tag_we[b] = initializing || (!s1_here && w_write_here);
      assign tag_addr[b*ROW_W+:ROW_W] = s1_here ? s1_line_reg[SET_W-1:2] : w_line_reg[SET_W-1:2];
      assign tag_wdata[b*TAG_ENTRY_W+:TAG_ENTRY_W] = w_tag_word_reg;

      assign repl_ce[b] = initializing || s1_here || w_repl_here;
      assign repl_we[b] = initializing || (!s1_here && w_repl_here);
      assign repl_addr[b*ROW_W+:ROW_W] = s1_here ? s1_line_reg[SET_W-1:2] : w_line_reg[SET_W-1:2];
      assign repl_wdata[b*ROW_BITS+:ROW_BITS] = w_rrpv_reg;
    end
  endgenerate

endmodule
