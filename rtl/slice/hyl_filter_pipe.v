`include "hyl_defs.vh"

// Snoop filter side of the non-inclusive tag pipeline. The filter is looked
// up beside the LLC tags and written in the write stage. In the second SRAM
// cycle we match the filter row against the LLC row, so a pass knows where a
// filter victim's line sits in the LLC, and the LLC ways of victims under
// back-invalidation stay locked. The filter ways that entries hold and the
// victim writer of WriteBack allocations live here too.
module hyl_filter_pipe #(
    parameter SET_W = `HYL_SET_W
) (
    input wire clk,
    input wire rst,

    output wire init_done,

    // Arbitration and the tracker's entries
    input  wire [                        39:0] arb_grant,
    input  wire [          `HYL_DUSE_W*40-1:0] req_duse,
    output wire [          `HYL_DUSE_W*40-1:0] arb_duse,
    input  wire [`HYL_LINE_W*`HYL_ENTRIES-1:0] ent_line,
    input  wire [            `HYL_ENTRIES-1:0] ent_holds,
    input  wire [            `HYL_ENTRIES-1:0] ent_front_filter,

    // First SRAM cycle
    input  wire                         s1_valid,
    input  wire [        `HYL_ID_W-1:0] s1_id,
    input  wire [            SET_W-1:0] s1_set,
    input  wire [`HYL_LINE_W-SET_W-4:0] s1_tag,
    input  wire [      `HYL_PASS_W-1:0] s1_kind,
    input  wire [       `HYL_WAY_W-1:0] s1_way,
    input  wire                         s1_snp_data,
    input  wire                         s1_snp_dirty,
    output wire [       `HYL_WAY_W-1:0] s1_pass_way,
    output wire [        `HYL_WAYS-1:0] s1_writer_locked,

    // Second SRAM cycle: the LLC row and the way the pass works on
    input  wire [                     `HYL_WAY_W-1:0] s2_way,
    input  wire [                      `HYL_WAYS-1:0] s2_way_valid,
    input  wire [`HYL_WAYS*(`HYL_LINE_W-SET_W-3)-1:0] s2_tags,
    input  wire [                      `HYL_WAYS-1:0] s2_locked,
    output wire [                      `HYL_WAYS-1:0] s2_extra_locked,
    output wire                                       s2_use_held,
    output wire [                     `HYL_WAY_W-1:0] s2_pass_way,

    // Maintenance scan of one filter way
    input  wire [       `HYL_WAY_W-1:0] s1_scan_way,
    input  wire [       `HYL_WAY_W-1:0] s2_scan_way,
    output wire [`HYL_LINE_W-SET_W-4:0] s2_scan_tag,
    output wire                         s2_scan_hit,
    output wire                         s2_scan_locked,

    // Decide
    input  wire                         d_valid,
    input  wire [        `HYL_ID_W-1:0] d_id,
    input  wire                         d_hit,
    input  wire [`HYL_LINE_W-SET_W-4:0] d_tag,
    input  wire                         repl_victim_found,
    input  wire [       `HYL_WAY_W-1:0] repl_victim_way,
    output wire [   `HYL_NUM_CORES-1:0] d_sf_vector,
    output wire                         d_sf_excl,
    output wire [      `HYL_CORE_W-1:0] d_sf_fwd,
    output wire                         d_sf_hit,
    output wire                         d_sf_hit_locked,
    output wire                         d_sf_free,
    output wire                         d_sf_victim,
    output wire                         d_sf_vict_excl,
    output wire                         d_sf_vict_in_llc,
    output wire                         d_sf_vict_busy,
    output wire                         d_sf_vict_at_fill,
    output wire                         d_sf_own_in_llc,
    output wire [                  1:0] d_sf_state,
    output wire                         d_busy,
    output wire                         d_holds,
    output wire                         d_vw_read,
    output wire                         d_vw_mine,
    output wire                         d_vw_free,
    output wire                         d_front_filter,
    output wire [       `HYL_WAY_W-1:0] d_held_way,
    output wire [        `HYL_WB_W-1:0] writer_index,

    // Filter actions from decide
    input wire                      a_sf_write,
    input wire                      a_sf_clear,
    input wire                      a_sf_touch,
    input wire                      a_sf_reread,
    input wire [               1:0] a_sf_way_sel,
    input wire                      a_sf_state_write,
    input wire [               1:0] a_sf_state,
    input wire [`HYL_NUM_CORES-1:0] a_cv,
    input wire                      a_excl,
    input wire [   `HYL_CORE_W-1:0] a_fwd,

    // Write stage, and the victim entry one cycle later
    input  wire                         w_side,
    input  wire                         w_need_wb,
    input  wire [        `HYL_ID_W-1:0] w_id,
    input  wire [            SET_W-1:0] w_set,
    input  wire [`HYL_LINE_W-SET_W-4:0] w_tag,
    input  wire [       `HYL_WAY_W-1:0] w_llc_way,
    output wire                         w_sf_reread,
    output wire [`HYL_LINE_W-SET_W-4:0] v_tag,
    output wire [   `HYL_NUM_CORES-1:0] v_vector,

    // Victim writer's writeback buffer entry, state, data read and send
    input  wire                         vw_reserve_valid,
    input  wire [      `HYL_CORE_W-1:0] vw_reserve_slot,
    input  wire [        `HYL_WB_W-1:0] vw_wb_index,
    output wire                         vw_idle,
    output wire                         vw_reserved,
    output wire [      `HYL_CORE_W-1:0] vw_slot,
    input  wire                         da_done_valid,
    input  wire [      `HYL_SLOT_W-1:0] da_done_slot,
    input  wire                         vw_send_free,
    output wire                         vw_send_valid,
    output wire [        `HYL_WB_W-1:0] vw_send_index,
    output wire [            SET_W-1:0] vw_send_set,
    output wire [`HYL_LINE_W-SET_W-4:0] vw_send_tag,

    // Retirements, and a wake for releases the tracker does not see
    input  wire                 retire_valid,
    input  wire [`HYL_ID_W-1:0] retire_entry,
    output wire                 wake
);

  localparam TAG_W = `HYL_TAG_BITS(SET_W);
  localparam SF_WAYS = `HYL_FILTER_WAYS;
  localparam SF_WAY_W = 4;
  localparam [`HYL_ID_W-1:0] SLOT_BASE = `HYL_ENTRIES;

  // Victim writer
  wire writer_claimed;
  wire writer_busy;
  wire [`HYL_CORE_W-1:0] writer_slot;
  wire [SET_W-1:0] writer_set;
  wire [`HYL_WAY_W-1:0] writer_way;
  wire [`HYL_ID_W-1:0] writer_id = SLOT_BASE | {{(`HYL_ID_W - `HYL_CORE_W) {1'b0}}, writer_slot};
  wire [`HYL_NUM_CORES-1:0] slot_grant = arb_grant[`HYL_ENTRIES+:`HYL_NUM_CORES];

  // Filter lookup results
  wire sf_hit;
  wire [SF_WAY_W-1:0] sf_hit_way;
  wire sf_hit_locked;
  wire sf_free_found;
  wire sf_victim_found;
  wire [SF_WAY_W-1:0] sf_victim_way;
  wire [SF_WAYS*TAG_W-1:0] sf_row_tag;
  wire [SF_WAYS-1:0] sf_row_valid;
  wire [SF_WAYS-1:0] sf_row_excl;
  wire [SF_WAY_W-1:0] sf_row_victim_way;
  wire [TAG_W-1:0] sf_reread_tag;
  wire [`HYL_NUM_CORES-1:0] sf_reread_vector;
  wire sf_reread_excl;

  // Pipeline registers
  reg s1_writer_read_reg;
  reg [1:0] s2_state_reg;
  reg [SF_WAY_W-1:0] s2_table_way_reg;
  reg [SF_WAYS-1:0] s2_evicting_reg;
  reg s2_busy_reg;
  reg s2_holds_reg;
  reg s2_held_reg;
  reg s2_use_victim_way_reg;
  reg s2_writer_read_reg;
  reg s2_scan_locked_reg;
  reg s2_front_filter_reg;
  reg [1:0] d_state_reg;
  reg [SF_WAY_W-1:0] d_table_way_reg;
  reg d_busy_reg;
  reg d_holds_reg;
  reg d_writer_read_reg;
  reg [`HYL_WAY_W-1:0] d_held_way_reg;
  reg d_vict_in_llc_reg;
  reg [`HYL_WAY_W-1:0] d_vict_llc_way_reg;
  reg d_vict_busy_reg;
  reg d_vict_excl_reg;
  reg d_own_in_llc_reg;
  reg d_front_filter_reg;
  reg w_sf_write_reg;
  reg w_sf_clear_reg;
  reg w_sf_touch_reg;
  reg w_sf_reread_reg;
  reg [SF_WAY_W-1:0] w_sf_way_reg;
  reg [`HYL_NUM_CORES-1:0] w_sf_vector_reg;
  reg w_sf_excl_reg;
  reg [`HYL_CORE_W-1:0] w_sf_fwd_reg;
  reg w_sf_state_write_reg;
  reg [1:0] w_sf_state_reg;

  // S1: the entry's filter state and the ways other entries hold
  wire [1:0] s1_state;
  wire [SF_WAY_W-1:0] s1_table_way;
  wire [SF_WAYS-1:0] s1_sf_locked;
  wire [SF_WAYS-1:0] s1_evicting;
  wire s1_front_filter;
  wire retire_owned;

  hyl_filter_ctl #(
      .SET_W(SET_W),
      .WAYS (SF_WAYS),
      .WAY_W(SF_WAY_W)
  ) u_filter_ctl (
      .clk             (clk),
      .rst             (rst),
      .ent_line        (ent_line),
      .ent_front_filter(ent_front_filter),
      .s1_id           (s1_id),
      .s1_set          (s1_set),
      .s1_state        (s1_state),
      .s1_way          (s1_table_way),
      .s1_locked       (s1_sf_locked),
      .s1_evicting     (s1_evicting),
      .s1_front_filter (s1_front_filter),
      .update_valid    (w_side && w_sf_state_write_reg && !w_id[`HYL_ID_W-1]),
      .update_entry    (w_id[`HYL_ENTRY_W-1:0]),
      .update_state    (w_sf_state_reg),
      .update_way      (w_sf_way_reg),
      .retire_valid    (retire_valid),
      .retire_entry    (retire_entry),
      .retire_owned    (retire_owned)
  );

  wire s1_is_entry = !s1_id[`HYL_ID_W-1];
  wire s1_holds = s1_is_entry && ent_holds[s1_id[`HYL_ENTRY_W-1:0]];
  wire s1_busy = s1_holds || (s1_state != `HYL_SF_NONE);

  // Passes that work on the way the entry holds rather than on a hit, and
  // the passes that place a victim's dirty data in the victim's own way
  wire s1_use_victim_way = (s1_state == `HYL_SF_EVICT) && ((s1_kind == `HYL_PASS_FILL) ||
      ((s1_kind == `HYL_PASS_SNPDONE) && s1_snp_data && s1_snp_dirty));
  wire s1_held = s1_writer_read_reg || (s1_kind == `HYL_PASS_FILL) ||
      (s1_kind == `HYL_PASS_VICT) || (s1_kind == `HYL_PASS_FIX) ||
      ((s1_kind == `HYL_PASS_SNPDONE) && (s1_state == `HYL_SF_OWN));

  assign s1_pass_way = s1_writer_read_reg ? writer_way : s1_way;
  assign s1_writer_locked = (writer_busy && (writer_set == s1_set)) ?
      ({{(`HYL_WAYS - 1) {1'b0}}, 1'b1} << writer_way) : {`HYL_WAYS{1'b0}};

  hyl_snoop_filter #(
      .SET_W(SET_W),
      .WAYS (SF_WAYS),
      .WAY_W(SF_WAY_W)
  ) u_snoop_filter (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .lookup_valid       (s1_valid),
      .lookup_set         (s1_set),
      .lookup_tag         (s1_tag),
      .lookup_locked      (s1_sf_locked),
      .hit                (sf_hit),
      .hit_way            (sf_hit_way),
      .hit_locked         (sf_hit_locked),
      .hit_vector         (d_sf_vector),
      .hit_excl           (d_sf_excl),
      .hit_fwd            (d_sf_fwd),
      .free_found         (sf_free_found),
      .victim_found       (sf_victim_found),
      .victim_way         (sf_victim_way),
      .row_tag            (sf_row_tag),
      .row_valid          (sf_row_valid),
      .row_excl           (sf_row_excl),
      .row_victim_way     (sf_row_victim_way),
      .write_entry        (w_side && w_sf_write_reg),
      .write_touch        (w_side && w_sf_touch_reg),
      .write_reread       (w_side && w_sf_reread_reg),
      .write_set          (w_set),
      .write_way          (w_sf_way_reg),
      .write_tag          (w_tag),
      .write_vector       (w_sf_clear_reg ? {`HYL_NUM_CORES{1'b0}} : w_sf_vector_reg),
      .write_excl         (!w_sf_clear_reg && w_sf_excl_reg),
      .write_fwd          (w_sf_fwd_reg),
      .reread_tag         (sf_reread_tag),
      .reread_vector      (sf_reread_vector),
      .reread_excl        (sf_reread_excl),
      .reread_early_tag   (v_tag),
      .reread_early_vector(v_vector)
  );

  // S2: which filter entries also sit in the LLC row, and in which way. The
  // LLC ways of victims that other entries back-invalidate are locked, so
  // their dirty data always finds its line there.
  reg [15:0] s2_in_llc;
  reg [15:0] s2_llc_busy;
  reg [16*`HYL_WAY_W-1:0] s2_llc_way;
  reg [`HYL_WAYS-1:0] s2_evict_lock;
  reg match;
  integer entry;
  integer column;

  always @(*) begin
    s2_in_llc     = 16'd0;
    s2_llc_busy   = 16'd0;
    s2_llc_way    = {16 * `HYL_WAY_W{1'b0}};
    s2_evict_lock = {`HYL_WAYS{1'b0}};
    for (entry = 0; entry < SF_WAYS; entry = entry + 1) begin
      for (column = 0; column < `HYL_WAYS; column = column + 1) begin
        match = sf_row_valid[entry] && s2_way_valid[column] &&
            (sf_row_tag[entry*TAG_W+:TAG_W] == s2_tags[column*TAG_W+:TAG_W]);
        if (match) begin
          s2_in_llc[entry] = 1'b1;
          s2_llc_busy[entry] = s2_llc_busy[entry] || s2_locked[column];
          s2_llc_way[entry*`HYL_WAY_W+:`HYL_WAY_W] = column[`HYL_WAY_W-1:0];
          if (s2_evicting_reg[entry]) begin
            s2_evict_lock[column] = 1'b1;
          end
        end
      end
    end
  end

  // The visited filter way of a scan. The rows are padded to sixteen ways,
  // and a way the filter does not have reads as locked and empty.
  wire [16*TAG_W-1:0] s2_scan_tags = {{((16 - SF_WAYS) * TAG_W) {1'b0}}, sf_row_tag};
  wire [15:0] s2_scan_valid = {{(16 - SF_WAYS) {1'b0}}, sf_row_valid};
  wire [15:0] s1_scan_locked = {{(16 - SF_WAYS) {1'b1}}, s1_sf_locked};
  assign s2_scan_tag = s2_scan_tags[s2_scan_way*TAG_W+:TAG_W];
  assign s2_scan_hit = s2_scan_valid[s2_scan_way];
  assign s2_scan_locked = s2_scan_locked_reg;

  wire [15:0] s2_row_excl = {{(16 - SF_WAYS) {1'b0}}, sf_row_excl};
  wire s2_own_in_llc = s2_in_llc[s2_table_way_reg];
  wire [`HYL_WAY_W-1:0] s2_own_llc_way = s2_llc_way[s2_table_way_reg*`HYL_WAY_W+:`HYL_WAY_W];

  assign s2_extra_locked = s2_evict_lock;
  assign s2_use_held = s2_held_reg || s2_use_victim_way_reg;
  assign s2_pass_way = (s2_use_victim_way_reg && s2_own_in_llc) ? s2_own_llc_way : s2_way;

  // Stages
  always @(posedge clk) begin
    if (rst) begin
      s1_writer_read_reg <= 1'b0;
    end else begin
      s1_writer_read_reg <= writer_claimed && slot_grant[writer_slot];
    end

    s2_state_reg <= s1_state;
    s2_table_way_reg <= s1_table_way;
    s2_evicting_reg <= s1_evicting;
    s2_busy_reg <= s1_busy;
    s2_holds_reg <= s1_holds;
    s2_held_reg <= s1_held;
    s2_use_victim_way_reg <= s1_use_victim_way;
    s2_writer_read_reg <= s1_writer_read_reg;
    s2_scan_locked_reg <= s1_scan_locked[s1_scan_way];
    s2_front_filter_reg <= s1_front_filter;

    d_state_reg <= s2_state_reg;
    d_table_way_reg <= s2_table_way_reg;
    d_busy_reg <= s2_busy_reg;
    d_holds_reg <= s2_holds_reg;
    d_writer_read_reg <= s2_writer_read_reg;
    d_held_way_reg <= s2_way;
    d_vict_in_llc_reg <= s2_in_llc[sf_row_victim_way];
    d_vict_llc_way_reg <= s2_llc_way[sf_row_victim_way*`HYL_WAY_W+:`HYL_WAY_W];
    d_vict_busy_reg <= s2_llc_busy[sf_row_victim_way];
    d_vict_excl_reg <= s2_row_excl[sf_row_victim_way];
    d_own_in_llc_reg <= s2_own_in_llc;
    d_front_filter_reg <= s2_front_filter_reg;

    w_sf_write_reg <= a_sf_write;
    w_sf_clear_reg <= a_sf_clear;
    w_sf_touch_reg <= a_sf_touch;
    w_sf_reread_reg <= a_sf_reread;
    w_sf_way_reg          <= (a_sf_way_sel == `HYL_SFW_OWN) ? d_table_way_reg :
        (a_sf_way_sel == `HYL_SFW_HIT) ? sf_hit_way : sf_victim_way;
    w_sf_vector_reg <= a_cv;
    w_sf_excl_reg <= a_excl;
    w_sf_fwd_reg <= a_fwd;
    w_sf_state_write_reg <= a_sf_state_write;
    w_sf_state_reg <= a_sf_state;
  end

  assign d_held_way = d_held_way_reg;
  assign w_sf_reread = w_sf_reread_reg;

  assign d_sf_hit = sf_hit;
  assign d_sf_hit_locked = sf_hit_locked;
  assign d_sf_free = sf_free_found;
  assign d_sf_victim = sf_victim_found;
  assign d_sf_vict_excl = d_vict_excl_reg;
  assign d_sf_vict_in_llc = d_vict_in_llc_reg;
  assign d_sf_vict_busy = d_vict_busy_reg;
  assign d_sf_vict_at_fill = !d_hit && repl_victim_found && d_vict_in_llc_reg &&
      (d_vict_llc_way_reg == repl_victim_way);
  assign d_sf_own_in_llc = d_own_in_llc_reg;
  assign d_sf_state = d_state_reg;
  assign d_busy = d_busy_reg;
  assign d_holds = d_holds_reg;
  assign d_vw_read = d_writer_read_reg;
  assign d_vw_mine = writer_busy && (d_id == writer_id) && !d_writer_read_reg;
  assign d_vw_free = vw_idle || (vw_reserved && (d_id == writer_id));
  assign d_front_filter = d_front_filter_reg;

  // Reads of the victim writer's line take the data slot of its slot's pass
  genvar slot;
  generate
    for (slot = 0; slot < 40; slot = slot + 1) begin : g_duse
      if (slot >= `HYL_ENTRIES) begin : g_slot
        localparam [`HYL_ID_W-1:0] ID = slot;
        assign arb_duse[slot*`HYL_DUSE_W+:`HYL_DUSE_W] =
            (writer_claimed && (writer_id == ID)) ? `HYL_DUSE_READ :
            req_duse[slot*`HYL_DUSE_W+:`HYL_DUSE_W];
      end else begin : g_entry
        assign arb_duse[slot*`HYL_DUSE_W+:`HYL_DUSE_W] = req_duse[slot*`HYL_DUSE_W+:`HYL_DUSE_W];
      end
    end
  endgenerate

  // A slot asks for a writeback buffer entry only to claim the writer
  wire writer_claim = w_need_wb && w_id[`HYL_ID_W-1];
  wire writer_drop = vw_reserved && w_side && !writer_claim && (w_id == writer_id);

  hyl_victim_writer #(
      .SET_W(SET_W)
  ) u_victim_writer (
      .clk          (clk),
      .rst          (rst),
      .reserve_valid(vw_reserve_valid),
      .reserve_slot (vw_reserve_slot),
      .wb_index     (vw_wb_index),
      .claim_valid  (w_side && writer_claim),
      .claim_slot   (w_id[`HYL_CORE_W-1:0]),
      .claim_set    (w_set),
      .claim_way    (w_llc_way),
      .drop_valid   (writer_drop),
      .read_valid   (d_valid && d_writer_read_reg),
      .read_tag     (d_tag),
      .done_valid   (da_done_valid),
      .done_slot    (da_done_slot),
      .send_free    (vw_send_free),
      .idle         (vw_idle),
      .reserved     (vw_reserved),
      .claimed      (writer_claimed),
      .busy         (writer_busy),
      .slot         (writer_slot),
      .set          (writer_set),
      .way          (writer_way),
      .index        (writer_index),
      .tag          (vw_send_tag),
      .send_valid   (vw_send_valid)
  );

  assign vw_send_index = writer_index;
  assign vw_send_set   = writer_set;
  assign vw_slot       = writer_slot;

  // Ways that the tracker does not see go free: a filter way whose entry
  // holds no LLC way, and the victim writer's way. Entries parked on a set
  // are woken as by a mask write, because no release event covers them. The
  // wake is not limited to cycles with a set waiter, because a pass in flight
  // that parks a few cycles later has to see it as an event to retry. A slot
  // that gives the writer back wakes them too, since slots that found the
  // writer taken wait on their sets.
  wire retire_filter_only = retire_valid && !retire_entry[`HYL_ID_W-1] && retire_owned &&
      !ent_holds[retire_entry[`HYL_ENTRY_W-1:0]];
  assign wake = retire_filter_only || vw_send_valid || writer_drop;

  // The registered copy of the re-read entry serves the filter's own unit
  // test, and only the writeback slots' grants matter here
  wire unused_ok = &{
    1'b0, sf_reread_tag, sf_reread_vector, sf_reread_excl, arb_grant[`HYL_ENTRIES-1:0]
  };

endmodule
