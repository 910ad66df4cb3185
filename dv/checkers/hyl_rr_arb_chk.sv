// Bound checker for hyl_rr_arb
module hyl_rr_arb_chk #(
    parameter N = 4,
    parameter DEFER = 0
) (
    input logic         clk,
    input logic         rst,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("hyl_rr_arb: grant %b is not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (grant & ~req) == '0)
  else $error("hyl_rr_arb: grant %b without request %b", grant, req);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (rst) (|req) |-> (|grant))
  else $error("hyl_rr_arb: requests %b but no grant", req);

  // A deferred pointer moves in the cycle after its grant, when nobody requests
  generate
    if (DEFER != 0) begin : g_defer
      a_defer_idle :
      assert property (@(posedge clk) disable iff (rst) advance |-> (req == '0))
      else $error("hyl_rr_arb: deferred advance with requests %b", req);
    end
  endgenerate

endmodule

bind hyl_rr_arb hyl_rr_arb_chk #(
    .N    (N),
    .DEFER(DEFER)
) u_hyl_rr_arb_chk (
    .clk    (clk),
    .rst    (rst),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
