// Bound checker for hyl_io_bursts: B once per burst, after all its line
// operations, in start order per ID, with the burst's response
`include "hyl_defs.vh"

module hyl_io_bursts_fv_chk #(
    parameter BURSTS  = 16,
    parameter BURST_W = 4
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    free_valid,
    input logic [     BURST_W-1:0] free_index,
    input logic                    alloc_valid,
    input logic [`HYL_IO_ID_W-1:0] alloc_id,
    input logic                    alloc_err,
    input logic                    op_alloc_valid,
    input logic [     BURST_W-1:0] op_alloc_index,
    input logic                    data_done_valid,
    input logic [     BURST_W-1:0] data_done_index,
    input logic                    op_done_valid,
    input logic [     BURST_W-1:0] op_done_index,
    input logic                    op_done_err,
    input logic                    s_io_bvalid,
    input logic                    s_io_bready,
    input logic [`HYL_IO_ID_W-1:0] s_io_bid,
    input logic [             1:0] s_io_bresp,
    input logic [     BURST_W-1:0] b_entry
);

  wire b_take = s_io_bvalid && s_io_bready;

  logic [BURSTS-1:0] member;
  logic [`HYL_IO_ID_W-1:0] member_id[BURSTS];
  longint unsigned started[BURSTS];
  longint unsigned starts;
  int open[BURSTS];
  logic [BURSTS-1:0] data_done;
  logic [BURSTS-1:0] failed;
  logic b_oldest;

  always_ff @(posedge clk) begin
    if (rst) begin
      member <= '0;
      starts <= 0;
    end else begin
      for (int i = 0; i < BURSTS; i++) begin
        open[i] <= open[i] + int'(op_alloc_valid && op_alloc_index == i) -
            int'(op_done_valid && op_done_index == i);
        if (data_done_valid && data_done_index == i) data_done[i] <= 1'b1;
        if (op_done_valid && op_done_index == i && op_done_err) failed[i] <= 1'b1;
      end
      if (b_take) member[b_entry] <= 1'b0;
      if (alloc_valid) begin
        member[free_index] <= 1'b1;
        member_id[free_index] <= alloc_id;
        started[free_index] <= starts;
        starts <= starts + 1;
        open[free_index] <= 0;
        data_done[free_index] <= 1'b0;
        failed[free_index] <= alloc_err;
      end
    end
  end

  always_comb begin
    b_oldest = 1'b1;
    for (int j = 0; j < BURSTS; j++) begin
      if (member[j] && member_id[j] == member_id[b_entry] && started[j] < started[b_entry])
        b_oldest = 1'b0;
    end
  end

  a_b_for_member :
  assert property (@(posedge clk) disable iff (rst)
      s_io_bvalid |-> member[b_entry] && s_io_bid == member_id[b_entry])
  else $error("hyl_io_bursts: B with ID %h for no burst of that ID", $sampled(s_io_bid));

  a_free_entry :
  assert property (@(posedge clk) disable iff (rst) free_valid == !(&member))
  else $error("hyl_io_bursts: free_valid %b, bursts %b", $sampled(free_valid), $sampled(member));

  a_free_index :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> !member[free_index])
  else $error("hyl_io_bursts: free entry %0d is in use", $sampled(free_index));

  a_b_after_done :
  assert property (@(posedge clk) disable iff (rst)
      s_io_bvalid |-> data_done[b_entry] && open[b_entry] == 0)
  else
    $error("hyl_io_bursts: B for ID %h before all its line operations ended", $sampled(s_io_bid));

  a_b_in_order :
  assert property (@(posedge clk) disable iff (rst) s_io_bvalid |-> b_oldest)
  else $error("hyl_io_bursts: B for ID %h overtakes an older burst of that ID", $sampled(s_io_bid));

  a_b_resp :
  assert property (@(posedge clk) disable iff (rst)
      b_take |-> s_io_bresp == (failed[b_entry] ? 2'b10 : 2'b00))
  else $error("hyl_io_bursts: BRESP %b for ID %h", $sampled(s_io_bresp), $sampled(s_io_bid));

endmodule

bind hyl_io_bursts hyl_io_bursts_fv_chk #(
    .BURSTS (BURSTS),
    .BURST_W(BURST_W)
) u_hyl_io_bursts_fv_chk (
    .clk            (clk),
    .rst            (rst),
    .free_valid     (free_valid),
    .free_index     (free_index),
    .alloc_valid    (alloc_valid),
    .alloc_id       (alloc_id),
    .alloc_err      (alloc_err),
    .op_alloc_valid (op_alloc_valid),
    .op_alloc_index (op_alloc_index),
    .data_done_valid(data_done_valid),
    .data_done_index(data_done_index),
    .op_done_valid  (op_done_valid),
    .op_done_index  (op_done_index),
    .op_done_err    (op_done_err),
    .s_io_bvalid    (s_io_bvalid),
    .s_io_bready    (s_io_bready),
    .s_io_bid       (s_io_bid),
    .s_io_bresp     (s_io_bresp),
    .b_entry        (b_entry_reg)
);
