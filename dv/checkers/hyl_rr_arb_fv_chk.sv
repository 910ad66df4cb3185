// Bound checker for hyl_rr_arb: a requester that stays up has its grant
// taken before N - 1 grants to others are taken
module hyl_rr_arb_fv_chk #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  wire taken = advance && (|grant);

  // The counts change only when a grant is taken. In other cycles a
  // requester that drops out only clears its bit in waiting, which marks the
  // counts that are live, so the loop runs on taken cycles alone.
  int unsigned passed  [N];
  bit          [N-1:0] waiting;
  bit          [N-1:0] over;

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting <= '0;
      over    <= '0;
    end else if (taken) begin
      for (int i = 0; i < N; i++) begin
        if (req[i] && !grant[i]) begin
          automatic int unsigned count = (waiting[i] ? passed[i] : 0) + 1;
          passed[i] <= count;
          over[i]   <= count > N - 1;
        end else begin
          over[i] <= 1'b0;
        end
      end
      waiting <= req & ~grant;
    end else begin
      waiting <= waiting & req;
      over    <= over & req;
    end
  end

  a_taken_within_n :
  assert property (@(posedge clk) disable iff (rst) over == '0)
  else
    $error(
        "hyl_rr_arb: requesters %b passed over by at least %0d taken grants (%m)", $sampled(over), N
    );

endmodule

bind hyl_rr_arb hyl_rr_arb_fv_chk #(
    .N(N)
) u_hyl_rr_arb_fv_chk (
    .clk    (clk),
    .rst    (rst),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
