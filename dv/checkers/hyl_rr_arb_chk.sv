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

      // Wait bound. The advance that takes a grant comes a cycle late, so
      // each cycle is judged in the next one, with its requests, its grant
      // and the advance that follows. Every request is low in an advance
      // cycle, so we skip that cycle rather than read it as the waiting
      // requesters dropping out. The immediate arbiters' wait is counted by
      // the proof checker's a_taken_within_n, which is bound in simulation
      // too.
      logic [N-1:0] last_req;
      logic [N-1:0] last_grant;
      logic         last_skipped;
      logic [N-1:0] waiting;
      logic [N-1:0] passed_by                        [N];

      wire          taken = advance && (|last_grant);

      always_ff @(posedge clk) begin
        last_req     <= req;
        last_grant   <= grant;
        last_skipped <= rst || advance;
      end

      // Every taken grant moves the pointer past its requester, which lies
      // between the pointer and a waiting requester in the round-robin order.
      // A requester that stays up is therefore passed over by each other
      // requester at most once, and so by at most N - 1 taken grants.
      always_ff @(posedge clk) begin
        if (rst) begin
          waiting <= '0;
        end else if (taken) begin
          for (int i = 0; i < N; i++) begin
            automatic logic [N-1:0] earlier = waiting[i] ? passed_by[i] : '0;

            if (last_req[i] && !last_grant[i]) begin
              a_deferred_passed_once :
              assert ((earlier & last_grant) == '0)
              else
                $error(
                    "hyl_rr_arb: requester %0d passed over twice by grant %b (%m)", i, last_grant
                );
            end
            passed_by[i] <= earlier | last_grant;
          end
          waiting <= last_req & ~last_grant;
        end else if (!last_skipped) begin
          waiting <= waiting & last_req;
        end
      end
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
