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

  generate
    for (genvar i = 0; i < N; i++) begin : g_wait
      int unsigned passed;

      always_ff @(posedge clk) begin
        if (rst || !req[i] || (grant[i] && advance)) begin
          passed <= 0;
        end else if (taken) begin
          passed <= passed + 1;
        end
      end

      a_taken_within_n :
      assert property (@(posedge clk) disable iff (rst) passed <= N - 1)
      else
        $error(
            "hyl_rr_arb: requester %0d passed over by %0d taken grants (%m)", i, $sampled(passed)
        );
    end
  endgenerate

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
