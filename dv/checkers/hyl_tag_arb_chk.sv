// Bound checker for hyl_tag_arb
`include "hyl_defs.vh"

module hyl_tag_arb_chk #(
    parameter int NUM_REQ = 40,
    parameter int SET_W   = `HYL_SET_W
) (
    input logic                     clk,
    input logic                     rst,
    input logic [      NUM_REQ-1:0] req_want,
    input logic [SET_W*NUM_REQ-1:0] req_set,
    input logic [              3:0] flight_valid,
    input logic [      4*SET_W-1:0] flight_set,
    input logic [      NUM_REQ-1:0] blocked_reg,
    input logic                     grant_valid,
    input logic [      NUM_REQ-1:0] grant,
    input logic                     scan_grant
);

  // The registered blocked bit must equal a compare of the requester's set
  // with the sets now in S2, decide and write. The S1 set is compared in
  // the arbitration cycle itself.
  logic [NUM_REQ-1:0] same_set;
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      same_set[r] = 1'b0;
      for (int f = 1; f < 4; f++) begin
        if (flight_valid[f] && (flight_set[f*SET_W+:SET_W] == req_set[r*SET_W+:SET_W])) begin
          same_set[r] = 1'b1;
        end
      end
    end
  end

  wire [NUM_REQ-1:0] blocked_wrong = (blocked_reg ^ same_set) & req_want;

  a_blocked_matches :
  assert property (@(posedge clk) disable iff (rst) blocked_wrong == '0)
  else $error("hyl_tag_arb: blocked bits wrong for requesters %h", $sampled(blocked_wrong));

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0({grant, scan_grant}))
  else $error("hyl_tag_arb: grant %h with scan grant %b", grant, scan_grant);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) grant_valid == ((|grant) || scan_grant))
  else $error("hyl_tag_arb: grant valid %b with grant %h", grant_valid, grant);

  a_grant_wanted :
  assert property (@(posedge clk) disable iff (rst) (grant & ~req_want) == '0)
  else $error("hyl_tag_arb: grant %h to a requester that does not want", grant);

endmodule

bind hyl_tag_arb hyl_tag_arb_chk #(
    .NUM_REQ(NUM_REQ),
    .SET_W  (SET_W)
) u_hyl_tag_arb_chk (
    .clk         (clk),
    .rst         (rst),
    .req_want    (req_want),
    .req_set     (req_set),
    .flight_valid(flight_valid),
    .flight_set  (flight_set),
    .blocked_reg (blocked_reg),
    .grant_valid (grant_valid),
    .grant       (grant),
    .scan_grant  (scan_grant)
);
