// Bound checker for hyl_fabric_ingress
module hyl_fabric_ingress_chk #(
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               init_go,
    input logic               s_valid,
    input logic               s_credit,
    input logic               fifo_ready,
    input logic [COUNT_W-1:0] fifo_count,
    input logic [COUNT_W-1:0] owed_reg
);

  logic init_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_seen <= 1'b0;
    end else if (init_go) begin
      init_seen <= 1'b1;
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> fifo_ready)
  else $error("fabric ingress: flit pushed into a full queue (%m)");

  a_owed_in_range :
  assert property (@(posedge clk) disable iff (rst) owed_reg + fifo_count <= DEPTH)
  else
    $error(
        "fabric ingress: %0d credits owed with %0d queued, depth %0d (%m)",
        owed_reg,
        fifo_count,
        DEPTH
    );

  a_no_credit_before_init :
  assert property (@(posedge clk) disable iff (rst) s_credit |-> init_seen)
  else $error("fabric ingress: credit returned before every slice finished init (%m)");

endmodule

bind hyl_fabric_ingress hyl_fabric_ingress_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_hyl_fabric_ingress_chk (
    .clk       (clk),
    .rst       (rst),
    .init_go   (init_go),
    .s_valid   (s_valid),
    .s_credit  (s_credit),
    .fifo_ready(fifo_ready),
    .fifo_count(fifo_count),
    .owed_reg  (owed_reg)
);
