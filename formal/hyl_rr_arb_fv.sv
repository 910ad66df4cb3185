// Formal harness for hyl_rr_arb
module hyl_rr_arb_fv #(
    parameter N = 4
) (
    input logic         clk,
    input logic         reset_request,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam WAIT_W = $clog2(N + 1);
  localparam [WAIT_W-1:0] MAX_PASSED = N - 1;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire [N-1:0] grant;

  hyl_rr_arb #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  wire taken = advance && (|grant);

  always_comb begin
    if (!rst) begin
      a_grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_grant_requested : assert ((grant & ~req) == '0);
      a_grant_when_requested : assert (!(|req) || (|grant));
    end
  end

  // Taken grants to others while a requester waits. The count restarts when
  // the requester drops its request or has its own grant taken.
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_wait
      logic [WAIT_W-1:0] passed_reg;

      always_ff @(posedge clk) begin
        if (rst || !req[i] || (grant[i] && advance)) begin
          passed_reg <= '0;
        end else if (taken) begin
          passed_reg <= passed_reg + 1'b1;
        end
      end

      always_comb begin
        if (!rst) begin
          a_bounded_wait : assert (passed_reg <= MAX_PASSED);
          c_longest_wait : cover (req[i] && grant[i] && advance && (passed_reg == MAX_PASSED));
        end
      end
    end
  endgenerate

endmodule
