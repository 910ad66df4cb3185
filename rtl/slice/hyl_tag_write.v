`include "hyl_defs.vh"

// Write end of the tag pipeline. The write stage writes the tag column and
// replacement row of its pass, or re-reads a miss's victim column, and hands
// the tracker its result. A pass that the tracker holds for a writeback
// buffer entry or a snoop queue place writes nothing and comes back later.
// The victim stage one cycle later rebuilds the victim line from the column,
// and the commit is reported four cycles after the write stage with the data
// read's error status. After reset we walk every row of the four banks to
// clear the arrays.
module hyl_tag_write #(
    parameter INCLUSIVE = 1,
    parameter [`HYL_SLICE_W-1:0] SLICE_ID = 0,
    parameter SET_W = `HYL_SET_W,
    parameter TAG_ENTRY_W = 43
) (
    input wire clk,
    input wire rst,

    output wire initializing,

    // Pass in decide, and what the write stage registers from it
    input wire                      d_valid,
    input wire                      d_scan,
    input wire [     `HYL_ID_W-1:0] d_id,
    input wire [   `HYL_PASS_W-1:0] d_kind,
    input wire [   `HYL_LINE_W-1:0] d_line,
    input wire [   `HYL_LINE_W-1:0] d_scan_line,
    input wire                      d_evt,
    input wire                      d_hit,
    input wire                      d_maint,
    input wire [     `HYL_WB_W-1:0] d_wb_index,
    input wire                      d_scan_hit,
    input wire                      d_hit_locked,
    input wire [    `HYL_WAY_W-1:0] d_write_way,
    input wire [    `HYL_WAY_W-1:0] d_llc_way,
    input wire [`HYL_NUM_CORES-1:0] d_commit_cv,
    input wire                      d_commit_excl,
    input wire                      d_commit_dirty,
    input wire [   TAG_ENTRY_W-1:0] d_tag_word,

    input wire [           `HYL_ACT_W-1:0] a_act,
    input wire [          `HYL_WAIT_W-1:0] a_reason,
    input wire                             a_retry_ok,
    input wire [                      1:0] a_grant,
    input wire                             a_llc_read,
    input wire                             a_llc_write,
    input wire                             a_deliver,
    input wire                             a_comp,
    input wire                             a_commit,
    input wire                             a_lock,
    input wire                             a_tag_write,
    input wire                             a_repl_valid,
    input wire                             a_snoop,
    input wire [       `HYL_NUM_CORES-1:0] a_snp_targets,
    input wire                             a_snp_primary_valid,
    input wire [          `HYL_CORE_W-1:0] a_snp_primary,
    input wire [                      1:0] a_snp_primary_op,
    input wire [                      3:0] a_snp_count,
    input wire                             a_vict,
    input wire                             a_vict_dirty,
    input wire                             a_need_wb,
    input wire                             a_need_snpq,
    input wire                             a_mem_read,
    input wire                             a_sf_reread,
    input wire [`HYL_WAYS*`HYL_RRPV_W-1:0] repl_rrpv_out,

    // Wake events
    input wire             rel_valid,
    input wire [SET_W-1:0] rel_set,
    input wire             mask_update,

    // Filter re-read of the non-inclusive build
    input wire                         w_sf_reread,
    input wire [`HYL_LINE_W-SET_W-4:0] sf_reread_early_tag,
    input wire [   `HYL_NUM_CORES-1:0] sf_reread_early_vector,

    // S1 shares the SRAM ports
    input wire             s1_valid,
    input wire [SET_W-1:0] s1_set,

    // Write stage as the rest of the pipeline sees it
    output wire                   w_scan,
    output wire                   w_side,
    output wire [`HYL_LINE_W-1:0] w_line,
    output wire [ `HYL_WAY_W-1:0] w_llc_way,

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
    output wire                   w_llc_hit,
    input  wire                   w_hold,

    output wire                   m_scan_rsp_valid,
    output wire [      SET_W-1:0] m_scan_rsp_set,
    output wire [ `HYL_WAY_W-1:0] m_scan_rsp_way,
    output wire                   m_scan_rsp_filter,
    output wire                   m_scan_rsp_hit,
    output wire                   m_scan_rsp_locked,
    output wire [`HYL_LINE_W-1:0] m_scan_rsp_line,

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

    output wire                   v_valid,
    output wire [  `HYL_ID_W-1:0] v_id,
    output wire [            3:0] v_snp_count,
    output wire [`HYL_LINE_W-1:0] v_line,

    output wire                   da_wr_valid,
    output wire [            1:0] da_wr_bank,
    output wire [      SET_W-3:0] da_wr_set,
    output wire [ `HYL_WAY_W-1:0] da_wr_way,
    output wire [`HYL_SLOT_W-1:0] da_wr_slot,
    input  wire                   da_done_valid,
    input  wire                   da_done_err,

    output wire                      commit_valid,
    output wire [     `HYL_ID_W-1:0] commit_id,
    output wire [               1:0] commit_grant,
    output wire [`HYL_NUM_CORES-1:0] commit_presence,
    output wire                      commit_excl,
    output wire                      commit_llc_dirty,
    output wire                      commit_read_err,

    output wire [            4*`HYL_WAYS-1:0] tag_ce,
    output wire [                        3:0] tag_we,
    output wire [            4*(SET_W-2)-1:0] tag_addr,
    output wire [          4*TAG_ENTRY_W-1:0] tag_wdata,
    input  wire [4*`HYL_WAYS*TAG_ENTRY_W-1:0] tag_rdata,
    output wire [                        3:0] repl_ce,
    output wire [                        3:0] repl_we,
    output wire [            4*(SET_W-2)-1:0] repl_addr,
    output wire [4*`HYL_WAYS*`HYL_RRPV_W-1:0] repl_wdata
);

  localparam ROW_W = SET_W - 2;
  localparam TAG_W = `HYL_TAG_BITS(SET_W);
  localparam ROW_BITS = `HYL_WAYS * `HYL_RRPV_W;

  localparam SCAN_WAY_LSB = `HYL_SCAN_WAY_LSB(SET_W);
  localparam SCAN_FILTER_BIT = `HYL_SCAN_FILTER_BIT(SET_W);
  localparam F_CV = TAG_W + 2;

  `include "hyl_tag_fields.vh"

  // Write stage registers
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

  // Victim stage registers
  reg v_valid_reg;
  reg v_filter_reg;
  reg [`HYL_ID_W-1:0] v_id_reg;
  reg [`HYL_WAY_W-1:0] v_way_reg;
  reg [SET_W-1:0] v_req_line_reg;

  // Commit delay line, W+1 to W+4
  localparam COMMIT_W = `HYL_ID_W + 2 + `HYL_NUM_CORES + 3;
  reg [3:0] c_valid_reg;
  reg [COMMIT_W-1:0] c_data_reg[0:3];

  reg initializing_reg;
  assign initializing = initializing_reg;

  wire evt_w = mask_update || (rel_valid && (rel_set == w_line_reg[SET_W-1:0]));

  // Stage advance
  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      w_scan_reg  <= 1'b0;
      v_valid_reg <= 1'b0;
      c_valid_reg <= 4'd0;
    end else begin
      w_valid_reg <= d_valid && !d_scan;
      w_scan_reg  <= d_valid && d_scan;
      v_valid_reg <= w_valid_reg && (w_reread_reg || w_sf_reread) && !w_hold;
      c_valid_reg <= {c_valid_reg[2:0], w_valid_reg && w_commit_reg};
    end
  end

  always @(posedge clk) begin
    // Decide to write
    w_id_reg <= d_id;
    w_kind_reg <= d_kind;
    w_evt_reg <= d_evt;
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
    w_hit_reg <= d_hit;
    w_commit_cv_reg <= d_commit_cv;
    w_commit_excl_reg <= d_commit_excl;
    w_commit_dirty_reg <= d_commit_dirty;
    w_maint_reg <= d_maint;
    w_wb_index_reg <= d_wb_index;
    w_scan_hit_reg <= d_scan_hit;
    w_scan_locked_reg <= d_hit_locked;
    w_scan_way_reg <= d_line[SCAN_WAY_LSB+:`HYL_WAY_W];
    w_scan_filter_reg <= d_line[SCAN_FILTER_BIT];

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
      w_line_reg <= d_scan ? d_scan_line : d_line;
      w_tag_word_reg <= d_tag_word;
      w_rrpv_reg <= repl_rrpv_out;
    end
  end

  // Write stage. Every SRAM write, data array command and job of the stage
  // is gated by w_side, so a held pass leaves the arrays as they were and
  // makes its writes when it passes again. The commit line is not gated,
  // because a pass that can be held never carries a commit.
  wire w_take = w_valid_reg;
  wire [1:0] w_bank = w_line_reg[1:0];
  assign w_side = w_take && !w_hold;
  assign w_scan = w_scan_reg;
  assign w_line = w_line_reg;
  assign w_llc_way = w_llc_way_reg;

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

  assign da_wr_valid = w_side && w_llc_write_reg;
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
  wire [`HYL_NUM_CORES-1:0] v_cv;
  wire [TAG_W-1:0] v_tag = v_filter_reg ? sf_reread_early_tag : v_entry[TAG_W-1:0];
  generate
    if (INCLUSIVE != 0) begin : g_victim_cv
      assign v_cv = v_entry[F_CV+:`HYL_NUM_CORES];
      wire unused_filter_vector = &{1'b0, sf_reread_early_vector};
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

  // Commit four cycles after the write stage, with the data read's error status
  wire [COMMIT_W-1:0] c_out = c_data_reg[3];
  wire c_read = c_out[COMMIT_W-1];
  assign commit_valid = c_valid_reg[3];
  assign commit_id = c_out[`HYL_ID_W-1:0];
  assign commit_read_err = c_read && da_done_valid && da_done_err;
  assign commit_grant = commit_read_err ? `HYL_GRANT_NONE : c_out[`HYL_ID_W+:2];
  assign commit_presence = c_out[`HYL_ID_W+2+:`HYL_NUM_CORES];
  // A read error takes the exclusive bit back only where it takes back a grant
  assign commit_excl = c_out[`HYL_ID_W+2+`HYL_NUM_CORES] &&
      !(commit_read_err && (c_out[`HYL_ID_W+:2] != `HYL_GRANT_NONE));
  assign commit_llc_dirty = c_out[`HYL_ID_W+3+`HYL_NUM_CORES];

  // SRAM ports: S1 reads, the write stage writes or reads the victim, and the
  // initialization walk writes every row of all four banks
  wire [1:0] s1_bank = s1_set[1:0];
  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      wire s1_here = s1_valid && (s1_bank == b);
      wire w_write_here = w_side && w_tag_write_reg && (w_bank == b);
      wire w_reread_here = w_side && w_reread_reg && (w_bank == b);
      wire w_repl_here = w_side && w_repl_write_reg && (w_bank == b);
      wire [`HYL_WAYS-1:0] w_way_bit = {{(`HYL_WAYS - 1) {1'b0}}, 1'b1} << w_llc_way_reg;

      assign tag_ce[b*`HYL_WAYS+:`HYL_WAYS] = (initializing || s1_here) ? {`HYL_WAYS{1'b1}} :
          (w_write_here || w_reread_here) ? w_way_bit : {`HYL_WAYS{1'b0}};
      assign tag_we[b] = initializing || (!s1_here && w_write_here);
      assign tag_addr[b*ROW_W+:ROW_W] = s1_here ? s1_set[SET_W-1:2] : w_line_reg[SET_W-1:2];
      assign tag_wdata[b*TAG_ENTRY_W+:TAG_ENTRY_W] = w_tag_word_reg;

      assign repl_ce[b] = initializing || s1_here || w_repl_here;
      assign repl_we[b] = initializing || (!s1_here && w_repl_here);
      assign repl_addr[b*ROW_W+:ROW_W] = s1_here ? s1_set[SET_W-1:2] : w_line_reg[SET_W-1:2];
      assign repl_wdata[b*ROW_BITS+:ROW_BITS] = w_rrpv_reg;
    end
  endgenerate

endmodule
