`include "hyl_defs.vh"

// Maintenance walker of one slice. A walk by sets steps a cursor over the
// walked ways and sets, each visit a read-only scan pass, and hands every
// selected line to the tracker, with at most MAX_TXNS in flight. A result
// that cannot be used moves the cursor back to its own visit and drops the
// results behind it, so every visit completes once and in order. A range
// smaller than the slice is walked by address instead, with the request
// register stepping from the first line to the last and offering every line of
// this slice. The walker pulses done once its transactions have retired and
// the memory handler's fence has drained the writes issued so far.
module hyl_maint_walker #(
    parameter [`HYL_SLICE_W-1:0] SLICE_ID = 0,
    parameter INCLUSIVE = 1,
    parameter SET_W = `HYL_SET_W,
    parameter FILTER_WAYS = `HYL_FILTER_WAYS,
    parameter MAX_TXNS = 4,
    parameter MAX_SCANS = 7,
    parameter BACKOFF = 7
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    // Operation from the register block, stable while it runs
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

    // Scan passes, answered in grant order
    output wire                   m_scan_valid,
    input  wire                   m_scan_ready,
    output wire [      SET_W-1:0] m_scan_set,
    output wire [ `HYL_WAY_W-1:0] m_scan_way,
    output wire                   m_scan_filter,
    input  wire                   s_scan_rsp_valid,
    input  wire [      SET_W-1:0] s_scan_rsp_set,
    input  wire [ `HYL_WAY_W-1:0] s_scan_rsp_way,
    input  wire                   s_scan_rsp_filter,
    input  wire                   s_scan_rsp_hit,
    input  wire                   s_scan_rsp_locked,
    input  wire [`HYL_LINE_W-1:0] s_scan_rsp_line,

    // Transactions into the tracker
    output wire                   m_maint_valid,
    input  wire                   m_maint_ready,
    output wire [`HYL_LINE_W-1:0] m_maint_line,
    output wire                   m_maint_flush,
    input  wire                   s_maint_retire,

    // Memory write fence
    output wire m_fence_start,
    input  wire s_fence_done
);

  localparam WAYS = `HYL_WAYS;
  localparam WAY_W = `HYL_WAY_W;
  localparam SCAN_COUNT_W = $clog2(MAX_SCANS + 1);
  localparam TXN_COUNT_W = $clog2(MAX_TXNS + 1);
  localparam BACKOFF_W = $clog2(BACKOFF + 1);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WALK = 2'd1;
  localparam [1:0] STATE_FENCE = 2'd2;
  localparam [1:0] STATE_FORM = 2'd3;

  localparam [WAYS-1:0] FILTER_ALL = {{(WAYS - FILTER_WAYS) {1'b0}}, {FILTER_WAYS{1'b1}}};
  localparam [SCAN_COUNT_W-1:0] SCAN_LIMIT = MAX_SCANS;
  localparam [TXN_COUNT_W:0] TXN_LIMIT = MAX_TXNS;
  localparam [BACKOFF_W-1:0] BACKOFF_START = BACKOFF;
  localparam PLACES_W = SET_W + WAY_W;
  localparam COMPARE_W = 64;

  // Lowest way of a mask at or above a given way, with a found flag on top
  function [WAY_W:0] first_way_from;
    input [WAYS-1:0] mask;
    input [WAY_W:0] from;
    integer k;
    begin
      first_way_from = {(WAY_W + 1) {1'b0}};
      for (k = WAYS - 1; k >= 0; k = k - 1) begin
        if (mask[k] && (k >= from)) begin
          first_way_from = {1'b1, k[WAY_W-1:0]};
        end
      end
    end
  endfunction

  // Line compare as a tree of (greater, equal) pairs. A plain relational
  // operator is built as a carry chain, which is too slow in front of the
  // rollback decision.
  function line_greater;
    input [`HYL_LINE_W-1:0] a;
    input [`HYL_LINE_W-1:0] b;
    reg [COMPARE_W-1:0] greater;
    reg [COMPARE_W-1:0] equal;
    integer span;
    integer k;
    begin
      greater = {COMPARE_W{1'b0}};
      equal = {COMPARE_W{1'b1}};
      greater[`HYL_LINE_W-1:0] = a & ~b;
      equal[`HYL_LINE_W-1:0] = ~(a ^ b);
      for (span = 1; span < COMPARE_W; span = span * 2) begin
        for (k = 0; k + span < COMPARE_W; k = k + 2 * span) begin
          greater[k] = greater[k+span] || (equal[k+span] && greater[k]);
          equal[k]   = equal[k+span] && equal[k];
        end
      end
      line_greater = greater[0];
    end
  endfunction

  reg [1:0] state_reg;
  reg cursor_filter_reg;
  reg [WAY_W-1:0] cursor_way_reg;
  reg [SET_W-1:0] cursor_set_reg;
  reg cursor_end_reg;
  reg granted_reg;
  reg [SCAN_COUNT_W-1:0] scans_reg;
  reg [SCAN_COUNT_W-1:0] discard_reg;
  reg [TXN_COUNT_W-1:0] txns_reg;
  reg [BACKOFF_W-1:0] backoff_reg;
  reg request_valid_reg;
  reg [`HYL_LINE_W-1:0] request_line_reg;
  reg done_reg;
  reg address_reg;

  // Walk form: a range of fewer lines than the slice's LLC places goes by
  // address. A 42-bit subtraction does not fit a cycle, so a range start
  // subtracts the low PLACES_W bits into the cursor, which is not yet in use,
  // and the next cycle (STATE_FORM) compares the high bits, allowing for the
  // borrow. The operands cannot change meanwhile, because the register block
  // refuses writes to them while it is busy.
  wire [PLACES_W:0] low_span = {1'b0, maint_last_line[PLACES_W-1:0]} -
      {1'b0, maint_first_line[PLACES_W-1:0]};
  wire [`HYL_LINE_W-1:PLACES_W] first_high = maint_first_line[`HYL_LINE_W-1:PLACES_W];
  wire [`HYL_LINE_W-1:PLACES_W] last_high = maint_last_line[`HYL_LINE_W-1:PLACES_W];
  wire high_close = cursor_filter_reg ? (last_high == first_high + 1'b1) : (last_high == first_high);
  wire range_small = high_close && !(&{cursor_way_reg, cursor_set_reg});

  // Address steps. The request register holds the current line and its valid
  // bit says whether the line is ours. The last line ends the walk before any
  // increment, so a range at the top of the address space does not wrap.
  wire [`HYL_LINE_W-1:0] step_line = request_line_reg + 1'b1;
  wire first_ours = `HYL_SLICE_OF(maint_first_line) == SLICE_ID;
  wire step_ours = `HYL_SLICE_OF(step_line) == SLICE_ID;
  wire at_last = request_line_reg == maint_last_line;

  // Walked ways and sets
  wire [WAYS-1:0] llc_ways = maint_range ? {WAYS{1'b1}} : maint_llc_ways;
  wire [WAYS-1:0] filter_ways = (INCLUSIVE != 0) ? {WAYS{1'b0}} :
      (maint_range ? FILTER_ALL : {{(WAYS - FILTER_WAYS) {1'b0}}, maint_filter_ways});
  wire [SET_W-1:0] first_set = maint_range ? {SET_W{1'b0}} : maint_first_set;
  wire [SET_W-1:0] last_set = maint_range ? {SET_W{1'b1}} : maint_last_set;

  // Cursor steps. The cursor register holds the visit offered last cycle, and a
  // grant is taken into granted_reg and applied one cycle late. The grant
  // comes from the end of the pass arbitration, too late for the step logic.
  // A rollback loads the pause counter, which is how the cycle after it tells
  // that the cursor was reloaded and must not step for a grant.
  wire advance = granted_reg && (backoff_reg == {BACKOFF_W{1'b0}});
  wire [WAY_W:0] first_llc = first_way_from(llc_ways, {(WAY_W + 1) {1'b0}});
  wire [WAY_W:0] first_filter = first_way_from(filter_ways, {(WAY_W + 1) {1'b0}});
  wire [WAY_W:0] next_way = first_way_from(
      cursor_filter_reg ? filter_ways : llc_ways, {1'b0, cursor_way_reg} + 1'b1
  );

  reg visit_filter;
  reg [WAY_W-1:0] visit_way;
  reg [SET_W-1:0] visit_set;
  reg visit_end;

  always @(*) begin
    visit_filter = cursor_filter_reg;
    visit_way = cursor_way_reg;
    visit_set = cursor_set_reg;
    visit_end = cursor_end_reg;
    if (advance) begin
      visit_set = cursor_set_reg + 1'b1;
      if (cursor_set_reg == last_set) begin
        visit_set = first_set;
        if (next_way[WAY_W]) begin
          visit_way = next_way[WAY_W-1:0];
        end else if (cursor_filter_reg && first_llc[WAY_W]) begin
          visit_filter = 1'b0;
          visit_way = first_llc[WAY_W-1:0];
        end else begin
          visit_end = 1'b1;
        end
      end
    end
  end

  // Scan results
  wire txn_room = ({1'b0, txns_reg} + {{TXN_COUNT_W{1'b0}}, request_valid_reg}) < TXN_LIMIT;
  wire request_free = !request_valid_reg || m_maint_ready;
  wire result_live = s_scan_rsp_valid && (discard_reg == {SCAN_COUNT_W{1'b0}});
  wire in_range = !line_greater(
      maint_first_line, s_scan_rsp_line
  ) && !line_greater(
      s_scan_rsp_line, maint_last_line
  );
  wire selected = result_live && s_scan_rsp_hit && !s_scan_rsp_locked && (!maint_range || in_range);
  wire issue = selected && request_free && txn_room;
  wire back_locked = result_live && s_scan_rsp_locked;
  wire back_full = selected && !(request_free && txn_room);
  wire rollback = back_locked || back_full;

  // A visit is complete when its result is used, read by the checker and the unit test
  /* verilator lint_off UNUSEDSIGNAL */
  wire visit_valid = result_live && !rollback;
  /* verilator lint_on UNUSEDSIGNAL */

  wire scan_grant = m_scan_valid && m_scan_ready;
  wire request_taken = request_valid_reg && m_maint_ready;
  wire [SCAN_COUNT_W-1:0] scans_flight = scans_reg + {{(SCAN_COUNT_W - 1) {1'b0}}, granted_reg};
  wire [SCAN_COUNT_W-1:0] scans_next = scans_flight -
      {{(SCAN_COUNT_W - 1) {1'b0}}, s_scan_rsp_valid};
  wire discard_late = granted_reg && !advance;

  wire address_step = (state_reg == STATE_WALK) && address_reg && !cursor_end_reg &&
      request_free && txn_room;

  wire walk_over = (state_reg == STATE_WALK) && cursor_end_reg &&
      !granted_reg && (scans_reg == {SCAN_COUNT_W{1'b0}}) && !request_valid_reg &&
      (txns_reg == {TXN_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= STATE_IDLE;
      cursor_filter_reg <= 1'b0;
      cursor_way_reg    <= {WAY_W{1'b0}};
      cursor_set_reg    <= {SET_W{1'b0}};
      cursor_end_reg    <= 1'b1;
      granted_reg       <= 1'b0;
      scans_reg         <= {SCAN_COUNT_W{1'b0}};
      discard_reg       <= {SCAN_COUNT_W{1'b0}};
      txns_reg          <= {TXN_COUNT_W{1'b0}};
      backoff_reg       <= {BACKOFF_W{1'b0}};
      request_valid_reg <= 1'b0;
      done_reg          <= 1'b0;
      address_reg       <= 1'b0;
    end else begin
      done_reg <= 1'b0;

      // Operation state
      case (state_reg)
        STATE_IDLE: begin
          if (maint_start) begin
            state_reg <= maint_range ? STATE_FORM : STATE_WALK;
          end
        end
        STATE_FORM: begin
          state_reg <= STATE_WALK;
        end
        STATE_WALK: begin
          if (walk_over) begin
            state_reg <= STATE_FENCE;
          end
        end
        STATE_FENCE: begin
          if (s_fence_done) begin
            state_reg <= STATE_IDLE;
            done_reg  <= 1'b1;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase

      // Cursor, which holds the low span of a range until its form is known
      if (maint_start && (state_reg == STATE_IDLE) && maint_range) begin
        address_reg <= 1'b0;
        {cursor_filter_reg, cursor_way_reg, cursor_set_reg} <= low_span;
        cursor_end_reg <= 1'b1;
      end else if (((state_reg == STATE_IDLE) && maint_start) ||
                   ((state_reg == STATE_FORM) && !range_small)) begin
        address_reg       <= 1'b0;
        cursor_filter_reg <= first_filter[WAY_W];
        cursor_way_reg    <= first_filter[WAY_W] ? first_filter[WAY_W-1:0] : first_llc[WAY_W-1:0];
        cursor_set_reg    <= first_set;
        cursor_end_reg    <= !first_filter[WAY_W] && !first_llc[WAY_W];
      end else if (state_reg == STATE_FORM) begin
        address_reg    <= 1'b1;
        cursor_end_reg <= 1'b0;
      end else if (address_step && at_last) begin
        cursor_end_reg <= 1'b1;
      end else if (rollback) begin
        cursor_filter_reg <= s_scan_rsp_filter;
        cursor_way_reg    <= s_scan_rsp_way;
        cursor_set_reg    <= s_scan_rsp_set;
        cursor_end_reg    <= 1'b0;
      end else begin
        cursor_filter_reg <= visit_filter;
        cursor_way_reg    <= visit_way;
        cursor_set_reg    <= visit_set;
        cursor_end_reg    <= visit_end;
      end

      // Scans in flight, and those issued past a rolled-back visit. A grant in
      // the cycle of a rollback is counted as discarded in the next cycle.
      granted_reg <= scan_grant;
      scans_reg   <= scans_next;
      if (rollback) begin
        discard_reg <= scans_next;
      end else begin
        discard_reg <= discard_reg -
            {{(SCAN_COUNT_W - 1) {1'b0}}, s_scan_rsp_valid && (discard_reg != {SCAN_COUNT_W{1'b0}})} +
            {{(SCAN_COUNT_W - 1) {1'b0}}, discard_late};
      end

      // A locked way is tried again after a pause, and any other rollback
      // waits one cycle
      if (back_locked) begin
        backoff_reg <= BACKOFF_START;
      end else if (rollback) begin
        backoff_reg <= {{(BACKOFF_W - 1) {1'b0}}, 1'b1};
      end else if (backoff_reg != {BACKOFF_W{1'b0}}) begin
        backoff_reg <= backoff_reg - 1'b1;
      end

      // Transactions
      if (state_reg == STATE_FORM) begin
        request_valid_reg <= range_small && first_ours;
      end else if (address_step) begin
        request_valid_reg <= !at_last && step_ours;
      end else if (issue) begin
        request_valid_reg <= 1'b1;
      end else if (request_taken) begin
        request_valid_reg <= 1'b0;
      end
      txns_reg <= txns_reg + {{(TXN_COUNT_W - 1) {1'b0}}, request_taken} -
          {{(TXN_COUNT_W - 1) {1'b0}}, s_maint_retire};
    end
  end

  always @(posedge clk) begin
    if (maint_start && (state_reg == STATE_IDLE)) begin
      request_line_reg <= maint_first_line;
    end else if (address_step && !at_last) begin
      request_line_reg <= step_line;
    end else if (issue) begin
      request_line_reg <= s_scan_rsp_line;
    end
  end

  // No visit starts while a transaction waits for its tracker entry
  assign m_scan_valid = (state_reg == STATE_WALK) && !address_reg && init_done &&
      !visit_end && (scans_flight < SCAN_LIMIT) && (backoff_reg == {BACKOFF_W{1'b0}}) &&
      txn_room && !request_valid_reg;
  assign m_scan_set = visit_set;
  assign m_scan_way = visit_way;
  assign m_scan_filter = visit_filter;

  assign m_maint_valid = request_valid_reg;
  assign m_maint_line = request_line_reg;
  assign m_maint_flush = maint_flush;

  assign m_fence_start = walk_over;
  assign maint_done = done_reg;

endmodule
