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

  // A requester that stays up is passed over by at most N - 1 taken grants
  generate
    for (genvar i = 0; i < N; i++) begin : g_wait
      int unsigned passed_over;

      always_ff @(posedge clk) begin
        if (rst || !req[i] || grant[i]) begin
          passed_over <= 0;
        end else if (advance && (|grant)) begin
          passed_over <= passed_over + 1;
        end
      end

      a_bounded_wait :
      assert property (@(posedge clk) disable iff (rst) passed_over < N)
      else $error("hyl_rr_arb: requester %0d passed over %0d times", i, passed_over);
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
