`include "hyl_defs.vh"

// Lookup and decide stages of the tag pipeline. In S2 the tag row of the
// pass's bank arrives and we compare all 16 ways, select the hit way's entry
// (or the held or scanned way) and register the per-way state bits. In
// decide the coherence engine and the replacement unit act on those
// registers, and we build the new tag word, the write-stage way and what the
// commit will report, and command hit and victim data reads.
module hyl_tag_lookup #(
    parameter INCLUSIVE = 1,
    parameter [`HYL_SLICE_W-1:0] SLICE_ID = 0,
    parameter SET_W = `HYL_SET_W,
    parameter TAG_ENTRY_W = 43
) (
    input wire clk,
    input wire rst,

    // Pass in S1 and the tracker's view of its entry
    input wire                    s1_stage_valid,
    input wire [   `HYL_ID_W-1:0] s1_id,
    input wire [ `HYL_PASS_W-1:0] s1_kind,
    input wire [ `HYL_LINE_W-1:0] s1_line,
    input wire                    s1_evt,
    input wire [   `HYL_WAYS-1:0] s1_locked,
    input wire [   `HYL_WAYS-1:0] s1_allowed,
    input wire                    s1_set_members,
    input wire                    s1_head,
    input wire [`HYL_AGENT_W-1:0] s1_agent,
    input wire [             2:0] s1_op,
    input wire [  `HYL_WAY_W-1:0] s1_pass_way,
    input wire [   `HYL_WB_W-1:0] s1_wb_index,
    input wire                    s1_snp_data,
    input wire                    s1_snp_dirty,
    input wire                    s1_snp_kept,
    input wire                    s1_comp_mode,
    input wire                    s1_fill_err,
    input wire                    s1_set_head,

    input wire             rel_valid,
    input wire [SET_W-1:0] rel_set,
    input wire             mask_update,

    input wire [4*`HYL_WAYS*TAG_ENTRY_W-1:0] tag_rdata,
    input wire [4*`HYL_WAYS*`HYL_RRPV_W-1:0] repl_rdata,

    // Filter side of the non-inclusive build
    input wire [        `HYL_WAYS-1:0] s2_extra_locked,
    input wire                         s2_use_held,
    input wire [       `HYL_WAY_W-1:0] s2_pass_way,
    input wire [`HYL_LINE_W-SET_W-4:0] s2_sf_scan_tag,
    input wire                         s2_sf_scan_hit,
    input wire                         s2_sf_scan_locked,
    input wire [   `HYL_NUM_CORES-1:0] sf_hit_vector,
    input wire                         sf_hit_excl,
    input wire [      `HYL_CORE_W-1:0] sf_hit_fwd,
    input wire [       `HYL_WAY_W-1:0] d_held_way,
    input wire                         d_writer_read,
    input wire [        `HYL_WB_W-1:0] writer_index,

    // S2 as the filter side sees it
    output wire                                       s2_valid,
    output wire                                       s2_lookup,
    output wire [                     `HYL_WAY_W-1:0] s2_way,
    output wire [                      `HYL_WAYS-1:0] s2_way_valid,
    output wire [                      `HYL_WAYS-1:0] s2_locked,
    output wire [                          SET_W-1:0] s2_set,
    output wire [                     `HYL_WAY_W-1:0] s2_scan_way,
    output wire [`HYL_WAYS*(`HYL_LINE_W-SET_W-3)-1:0] s2_tags,

    // Decide stage as the write stage and the filter side see it
    output wire                         d_valid,
    output wire                         d_scan,
    output wire                         d_take,
    output wire [        `HYL_ID_W-1:0] d_id,
    output wire [      `HYL_LINE_W-1:0] d_line,
    output wire [      `HYL_LINE_W-1:0] d_scan_line,
    output wire                         d_evt,
    output wire                         d_maint,
    output wire [        `HYL_WB_W-1:0] d_wb_index,
    output wire                         d_scan_hit,
    output wire [`HYL_LINE_W-SET_W-4:0] d_tag,
    output wire [       `HYL_WAY_W-1:0] d_write_way,
    output wire [       `HYL_WAY_W-1:0] d_llc_way,
    output wire [   `HYL_NUM_CORES-1:0] d_commit_cv,
    output wire                         d_commit_excl,
    output wire                         d_commit_dirty,
    output wire [      TAG_ENTRY_W-1:0] d_tag_word,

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
    input wire                      a_llc_read,
    input wire                      a_tag_write,
    input wire                      a_tag_new,
    input wire                      a_tag_valid,
    input wire                      a_tag_dirty,
    input wire [`HYL_NUM_CORES-1:0] a_cv,
    input wire                      a_excl,
    input wire [   `HYL_CORE_W-1:0] a_fwd,
    input wire                      a_repl_valid,
    input wire [               1:0] a_repl_op,
    input wire [               1:0] a_way_sel,
    input wire [`HYL_NUM_CORES-1:0] a_commit_cv,
    input wire                      a_commit_excl,
    input wire                      a_commit_dirty,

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

    // Data array reads
    output wire                   da_rd_valid,
    output wire [            1:0] da_rd_bank,
    output wire [      SET_W-3:0] da_rd_set,
    output wire [ `HYL_WAY_W-1:0] da_rd_way,
    output wire [`HYL_SLOT_W-1:0] da_rd_slot
);

  localparam TAG_W = `HYL_TAG_BITS(SET_W);
  localparam ROW_BITS = `HYL_WAYS * `HYL_RRPV_W;

  localparam SCAN_WAY_LSB = `HYL_SCAN_WAY_LSB(SET_W);
  localparam SCAN_FILTER_BIT = `HYL_SCAN_FILTER_BIT(SET_W);

  // Tag entry fields
  localparam F_VALID = TAG_W;
  localparam F_DIRTY = TAG_W + 1;
  localparam F_CV = TAG_W + 2;
  localparam F_EXCL = TAG_W + 2 + `HYL_NUM_CORES;
  localparam F_FWD = TAG_W + 3 + `HYL_NUM_CORES;

  `include "hyl_tag_fields.vh"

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
  reg [`HYL_WAYS-1:0] s2_cand_reg;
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
  reg [`HYL_WAYS-1:0] d_way_dirty_reg;
  reg [`HYL_WAYS-1:0] d_way_empty_reg;
  reg [`HYL_WAYS-1:0] d_way_excl_reg;
  reg [ROW_BITS-1:0] d_rrpv_reg;
  reg [`HYL_WAYS-1:0] d_cand_reg;
  reg d_take_invalid_reg;
  reg d_set_wait_reg;

  // Wake events on the set of each stage
  wire evt_s2 = mask_update || (rel_valid && (rel_set == s2_line_reg[SET_W-1:0]));
  wire evt_d = mask_update || (rel_valid && (rel_set == d_line_reg[SET_W-1:0]));

  // S2: compare
  wire [1:0] s2_bank = s2_line_reg[1:0];
  wire [`HYL_WAYS*TAG_ENTRY_W-1:0] s2_row = tag_rdata[s2_bank*`HYL_WAYS*TAG_ENTRY_W+:`HYL_WAYS*TAG_ENTRY_W];
  wire [TAG_W-1:0] s2_tag = tag_of(s2_line_reg);

  reg [`HYL_WAYS-1:0] s2_hits;
  reg [`HYL_WAYS-1:0] way_valid;
  reg [`HYL_WAYS-1:0] s2_way_dirty;
  wire [`HYL_WAYS-1:0] s2_way_empty;
  wire [`HYL_WAYS-1:0] s2_way_excl;
  reg [`HYL_WAY_W-1:0] s2_hit_way;
  integer way;

  always @(*) begin
    s2_hit_way = {`HYL_WAY_W{1'b0}};
    for (way = 0; way < `HYL_WAYS; way = way + 1) begin
      way_valid[way] = s2_row[way*TAG_ENTRY_W+F_VALID];
      s2_way_dirty[way] = s2_row[way*TAG_ENTRY_W+F_DIRTY];
      s2_hits[way] = way_valid[way] && (s2_row[way*TAG_ENTRY_W+:TAG_W] == s2_tag);
      if (s2_hits[way]) begin
        s2_hit_way = way[`HYL_WAY_W-1:0];
      end
    end
  end

  genvar column_way;
  generate
    for (column_way = 0; column_way < `HYL_WAYS; column_way = column_way + 1) begin : g_tag
      assign s2_tags[column_way*TAG_W+:TAG_W] = s2_row[column_way*TAG_ENTRY_W+:TAG_W];
    end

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
  wire [`HYL_WAYS-1:0] s2_all_locked = s2_locked_reg | s2_extra_locked;

  // Replacement candidates. S1 registers the allowed ways that no entry
  // holds as one mask. When some candidates are invalid, decide gets only
  // those, and the victim's valid bit is then the inverse of the flag. The
  // filter's extra locks stay out of the invalid test, because they mark ways
  // whose tags match a filter entry and are therefore valid.
  wire [`HYL_WAYS-1:0] s2_invalid_cand = s2_cand_reg & ~way_valid;
  wire s2_take_invalid = |s2_invalid_cand;
  wire [`HYL_WAYS-1:0] s2_cand = s2_take_invalid ? s2_invalid_cand : (s2_cand_reg & ~s2_extra_locked);

  // A scan selects its visited way, and a filter scan brings the filter
  // entry's tag and valid bit in the LLC entry's place
  wire s2_scan = s2_kind_reg == `HYL_PASS_SCAN;
  wire s2_filter_scan = s2_scan && s2_line_reg[SCAN_FILTER_BIT];
  wire [`HYL_WAY_W-1:0] s2_sel_way = s2_scan ? s2_scan_way : s2_use_held ? s2_pass_way : s2_hit_way;
  wire [TAG_ENTRY_W-1:0] s2_way_entry = s2_row[s2_sel_way*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire [TAG_ENTRY_W-1:0] s2_sel_entry = s2_filter_scan ?
      {{(TAG_ENTRY_W - TAG_W - 1) {1'b0}}, s2_sf_scan_hit, s2_sf_scan_tag} : s2_way_entry;
  wire s2_sel_locked = s2_filter_scan ? s2_sf_scan_locked :
      s2_all_locked[s2_scan ? s2_scan_way : s2_hit_way];
  wire [ROW_BITS-1:0] s2_rrpv = repl_rdata[s2_bank*ROW_BITS+:ROW_BITS];

  assign s2_valid = s2_valid_reg;
  assign s2_lookup = (s2_kind_reg == `HYL_PASS_REQ) || (s2_kind_reg == `HYL_PASS_EVICT);
  assign s2_way = s2_way_reg;
  assign s2_locked = s2_locked_reg;
  assign s2_set = s2_line_reg[SET_W-1:0];
  assign s2_way_valid = way_valid;
  assign s2_scan_way = s2_line_reg[SCAN_WAY_LSB+:`HYL_WAY_W];

  // Stage advance
  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      d_valid_reg  <= 1'b0;
    end else begin
      s2_valid_reg <= s1_stage_valid;
      d_valid_reg  <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    // S1 to S2
    s2_id_reg <= s1_id;
    s2_kind_reg <= s1_kind;
    s2_line_reg <= s1_line;
    s2_evt_reg <= s1_evt;
    s2_head_reg <= s1_head;
    s2_agent_reg <= s1_agent;
    s2_op_reg <= s1_op;
    s2_way_reg <= s1_pass_way;
    s2_wb_index_reg <= s1_wb_index;
    s2_flags_reg <= {s1_fill_err, s1_comp_mode, s1_snp_kept, s1_snp_dirty, s1_snp_data};
    s2_locked_reg <= s1_locked;
    s2_cand_reg <= s1_allowed & ~s1_locked;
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
    d_way_dirty_reg <= s2_way_dirty;
    d_way_empty_reg <= s2_way_empty;
    d_way_excl_reg <= s2_way_excl;
    d_rrpv_reg <= s2_rrpv;
    d_cand_reg <= s2_cand;
    d_take_invalid_reg <= s2_take_invalid;
    d_set_wait_reg <= s2_set_wait_reg;
  end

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
  assign d_vict_valid   = !d_take_invalid_reg;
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
      wire unused_filter = &{1'b0, sf_hit_vector, sf_hit_excl, sf_hit_fwd};
    end else begin : g_filter_fields
      assign d_cv   = sf_hit_vector;
      assign d_excl = sf_hit_excl;
      assign d_fwd  = sf_hit_fwd;
      wire unused_presence = &{1'b0, a_fwd};
    end
  endgenerate

  wire d_is_vict = d_kind_reg == `HYL_PASS_VICT;

  assign d_valid = d_valid_reg;
  assign d_scan = d_kind_reg == `HYL_PASS_SCAN;
  assign d_take = d_valid_reg && !d_scan;
  assign d_id = d_id_reg;
  assign d_line = d_line_reg;
  assign d_evt = d_evt_reg || evt_d;
  assign d_wb_index = d_wb_index_reg;
  assign d_scan_hit = d_entry_reg[F_VALID];
  assign d_tag = d_entry_reg[TAG_W-1:0];

  // A maintenance transaction works on its own line's way, never on a
  // replacement victim, and its dirty data sits in its writeback buffer slot
  assign d_maint = d_agent_reg == `HYL_MAINT_AGENT;
  assign d_scan_line = line_of(d_entry_reg[TAG_W-1:0], d_line_reg[SET_W-1:0]);

  assign repl_op_valid = d_take && a_repl_valid;
  assign repl_op = a_repl_op;
  assign repl_op_set = d_line_reg[SET_W-1:0];
  assign repl_op_way = d_sel_way_reg;
  assign repl_rrpv_in = d_rrpv_reg;
  assign repl_cand = d_cand_reg;
  assign repl_invalid = {`HYL_WAYS{d_take_invalid_reg}};
  assign repl_empty = d_way_empty_reg;

  // Hit data and victim data leave from decide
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
  generate
    if (INCLUSIVE != 0) begin : g_word_incl
      assign d_tag_word = {a_fwd, a_excl, a_cv, a_tag_dirty, a_tag_valid, d_new_tag};
    end else begin : g_word_nonincl
      assign d_tag_word = {a_tag_dirty, a_tag_valid, d_new_tag};
    end
  endgenerate

  // Write-stage way, and what the commit reports
  wire d_in_llc = a_tag_write && a_tag_valid;
  reg [`HYL_WAY_W-1:0] write_way;
  reg [`HYL_WAY_W-1:0] llc_way;
  reg [`HYL_NUM_CORES-1:0] commit_cv;
  reg commit_excl;
  reg commit_dirty;

  always @(*) begin
    if (INCLUSIVE != 0) begin
      write_way    = ((a_act == `HYL_ACT_MISS) && !d_maint) ? repl_victim_way : d_sel_way_reg;
      llc_way      = write_way;
      commit_cv    = d_in_llc ? a_cv : {`HYL_NUM_CORES{1'b0}};
      commit_excl  = d_in_llc && a_excl;
      commit_dirty = d_in_llc && a_tag_dirty;
    end else begin
      // A pass that keeps the entry's held way still writes the way it selected
      write_way    = (a_way_sel == `HYL_WAYSEL_PASS) ? d_sel_way_reg :
          (a_way_sel == `HYL_WAYSEL_VICTIM) ? repl_victim_way : d_held_way;
      llc_way = (a_way_sel == `HYL_WAYSEL_HELD) ? d_sel_way_reg : write_way;
      commit_cv = a_commit_cv;
      commit_excl = a_commit_excl;
      commit_dirty = a_commit_dirty;
    end
  end

  assign d_write_way = write_way;
  assign d_llc_way = llc_way;
  assign d_commit_cv = commit_cv;
  assign d_commit_excl = commit_excl;
  assign d_commit_dirty = commit_dirty;

endmodule
