// Bound checker for hyl_maint_walker
`include "hyl_defs.vh"

module hyl_maint_walker_chk #(
    parameter SLICE_ID = 0,
    parameter SET_W = `HYL_SET_W,
    parameter MAX_TXNS = 4,
    parameter MAX_SCANS = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   maint_start,
    input logic                   maint_range,
    input logic [`HYL_LINE_W-1:0] maint_first_line,
    input logic [`HYL_LINE_W-1:0] maint_last_line,
    input logic                   maint_done,
    input logic                   m_scan_valid,
    input logic                   m_scan_ready,
    input logic [      SET_W-1:0] m_scan_set,
    input logic [ `HYL_WAY_W-1:0] m_scan_way,
    input logic                   m_scan_filter,
    input logic                   s_scan_rsp_valid,
    input logic [      SET_W-1:0] s_scan_rsp_set,
    input logic [ `HYL_WAY_W-1:0] s_scan_rsp_way,
    input logic                   s_scan_rsp_filter,
    input logic                   m_maint_valid,
    input logic                   m_maint_ready,
    input logic [`HYL_LINE_W-1:0] m_maint_line,
    input logic                   m_maint_flush,
    input logic                   s_maint_retire,
    input logic                   m_fence_start,
    input logic                   s_fence_done,
    input logic                   rollback,
    input logic [            1:0] state_reg,
    input logic                   address_reg,
    input logic [            7:0] scans_reg,
    input logic [            7:0] txns_reg
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_FENCE = 2'd2;
  localparam int POS_W = SET_W + `HYL_WAY_W + 1;

  // Operation boundaries
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (rst) maint_start |-> state_reg == STATE_IDLE)
  else $error("hyl_maint_walker: start while an operation runs");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) maint_done |=> !maint_done)
  else $error("hyl_maint_walker: done longer than one cycle");

  a_done_after_fence :
  assert property (@(posedge clk) disable iff (rst) maint_done |-> $past(
      state_reg == STATE_FENCE && s_fence_done
  ))
  else $error("hyl_maint_walker: done without the fence");

  // Fence: only once everything of the walk has retired
  a_fence_start_quiet :
  assert property (@(posedge clk) disable iff (rst) m_fence_start |-> scans_reg == 0 &&
      txns_reg == 0 && !m_maint_valid)
  else $error("hyl_maint_walker: fence started with work in flight");

  a_fence_done_waited :
  assert property (@(posedge clk) disable iff (rst) s_fence_done |-> state_reg == STATE_FENCE &&
      !m_fence_start)
  else $error("hyl_maint_walker: fence done without a fence, or in its start cycle");

  // Scan passes
  a_scan_limit :
  assert property (@(posedge clk) disable iff (rst) scans_reg <= MAX_SCANS)
  else $error("hyl_maint_walker: %0d scans in flight", scans_reg);

  a_scan_rsp_expected :
  assert property (@(posedge clk) disable iff (rst) s_scan_rsp_valid |-> scans_reg != 0)
  else $error("hyl_maint_walker: scan result without a scan in flight");

  // The cursor steps a cycle after its grant, so no visit is offered in the
  // cycle after a rollback, whose grant must not step the reloaded cursor
  a_pause_after_rollback :
  assert property (@(posedge clk) disable iff (rst) rollback |=> !m_scan_valid)
  else $error("hyl_maint_walker: visit offered right after a rollback");

  a_scan_idle :
  assert property (@(posedge clk) disable iff (rst) m_scan_valid |-> state_reg != STATE_IDLE)
  else $error("hyl_maint_walker: scan requested while idle");

  // Results come back in grant order with their own set and way
  logic [POS_W-1:0] granted[MAX_SCANS];
  logic [$clog2(MAX_SCANS)-1:0] head_ptr;
  logic [$clog2(MAX_SCANS)-1:0] tail_ptr;

  always_ff @(posedge clk) begin
    if (rst) begin
      head_ptr <= '0;
      tail_ptr <= '0;
    end else begin
      if (m_scan_valid && m_scan_ready) begin
        granted[tail_ptr] <= {m_scan_filter, m_scan_way, m_scan_set};
        tail_ptr <= (tail_ptr == MAX_SCANS - 1) ? '0 : tail_ptr + 1'b1;
      end
      if (s_scan_rsp_valid) begin
        head_ptr <= (head_ptr == MAX_SCANS - 1) ? '0 : head_ptr + 1'b1;
      end
    end
  end

  a_scan_rsp_order :
  assert property (@(posedge clk) disable iff (rst) s_scan_rsp_valid |->
      granted[head_ptr] == {s_scan_rsp_filter, s_scan_rsp_way, s_scan_rsp_set})
  else $error("hyl_maint_walker: scan result out of grant order");

  // Transactions into the tracker
  a_maint_hold :
  assert property (@(posedge clk) disable iff (rst) m_maint_valid && !m_maint_ready |=>
      m_maint_valid && $stable(
      {m_maint_line, m_maint_flush}
  ))
  else $error("hyl_maint_walker: transaction dropped or changed before the tracker took it");

  a_txn_limit :
  assert property (@(posedge clk) disable iff (rst) txns_reg + m_maint_valid <= MAX_TXNS)
  else $error("hyl_maint_walker: more than %0d transactions in flight", MAX_TXNS);

  a_retire_expected :
  assert property (@(posedge clk) disable iff (rst) s_maint_retire |-> txns_reg != 0)
  else $error("hyl_maint_walker: retirement without a transaction in flight");

  // Reservation: a transaction that waits for the tracker stops the visits
  a_no_visit_while_waiting :
  assert property (@(posedge clk) disable iff (rst) m_maint_valid |-> !m_scan_valid)
  else $error("hyl_maint_walker: visit requested while a transaction waits");

  // Walk by address: no visits, and only lines of this slice
  a_address_no_scan :
  assert property (@(posedge clk) disable iff (rst) address_reg && state_reg != STATE_IDLE |->
      !m_scan_valid)
  else $error("hyl_maint_walker: scan pass in a walk by address");

  a_address_own_line :
  assert property (@(posedge clk) disable iff (rst) m_maint_valid && address_reg |->
  `HYL_SLICE_OF(m_maint_line)
  == SLICE_ID[`HYL_SLICE_W-1:0])
  else $error("hyl_maint_walker: line %h of another slice", m_maint_line);

  a_line_in_range :
  assert property (@(posedge clk) disable iff (rst) m_maint_valid && maint_range |->
      m_maint_line >= maint_first_line && m_maint_line <= maint_last_line)
  else $error("hyl_maint_walker: line %h outside the range", m_maint_line);

endmodule

bind hyl_maint_walker hyl_maint_walker_chk #(
    .SLICE_ID (SLICE_ID),
    .SET_W    (SET_W),
    .MAX_TXNS (MAX_TXNS),
    .MAX_SCANS(MAX_SCANS)
) u_hyl_maint_walker_chk (
    .clk              (clk),
    .rst              (rst),
    .maint_start      (maint_start),
    .maint_range      (maint_range),
    .maint_first_line (maint_first_line),
    .maint_last_line  (maint_last_line),
    .maint_done       (maint_done),
    .m_scan_valid     (m_scan_valid),
    .m_scan_ready     (m_scan_ready),
    .m_scan_set       (m_scan_set),
    .m_scan_way       (m_scan_way),
    .m_scan_filter    (m_scan_filter),
    .s_scan_rsp_valid (s_scan_rsp_valid),
    .s_scan_rsp_set   (s_scan_rsp_set),
    .s_scan_rsp_way   (s_scan_rsp_way),
    .s_scan_rsp_filter(s_scan_rsp_filter),
    .m_maint_valid    (m_maint_valid),
    .m_maint_ready    (m_maint_ready),
    .m_maint_line     (m_maint_line),
    .m_maint_flush    (m_maint_flush),
    .s_maint_retire   (s_maint_retire),
    .m_fence_start    (m_fence_start),
    .s_fence_done     (s_fence_done),
    .rollback         (rollback),
    .state_reg        (state_reg),
    .address_reg      (address_reg),
    .scans_reg        (8'(scans_reg)),
    .txns_reg         (8'(txns_reg))
);
