// Bound checker for hyl_fabric_ingress: credits owed go back, and flits
// reach the queue head whole and in order
`include "hyl_defs.vh"

module hyl_fabric_ingress_fv_chk #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    init_go,
    input logic                    s_valid,
    input logic [`HYL_SLICE_W-1:0] s_slice,
    input logic [       WIDTH-1:0] s_flit,
    input logic                    s_credit,
    input logic                    m_valid,
    input logic                    m_ready,
    input logic [`HYL_SLICE_W-1:0] m_slice,
    input logic [       WIDTH-1:0] m_flit
);

  localparam ENTRY_W = `HYL_SLICE_W + WIDTH;

  wire                pop = m_valid && m_ready;

  // The agent's counter, and the queue from outside
  logic               init_seen;
  int                 credits;
  logic [ENTRY_W-1:0] stored                   [$];
  logic               expected_valid;
  logic [ENTRY_W-1:0] expected_entry;
  int                 owed;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_seen <= 1'b0;
      credits   <= 0;
      stored.delete();
    end else begin
      if (init_go) begin
        init_seen <= 1'b1;
      end
      credits <= credits + int'(s_credit) - int'(s_valid);
      if (pop && stored.size() > 0) begin
        void'(stored.pop_front());
      end
      if (s_valid) begin
        stored.push_back({s_slice, s_flit});
      end
    end
  end

  always_comb begin
    expected_valid = stored.size() > 0;
    expected_entry = expected_valid ? stored[0] : '0;
    owed = (init_seen ? DEPTH : 0) - credits - stored.size();
  end

  a_credit_returned :
  assert property (@(posedge clk) disable iff (rst) owed > 0 |-> s_credit)
  else $error("fabric ingress: %0d credits owed but none returned (%m)", $sampled(owed));

  a_credits_within_depth :
  assert property (@(posedge clk) disable iff (rst) owed >= 0)
  else
    $error(
        "fabric ingress: %0d credits and %0d flits with depth %0d (%m)",
        $sampled(
            credits
        ),
        $sampled(
            stored.size()
        ),
        DEPTH
    );

  a_no_drop :
  assert property (@(posedge clk) disable iff (rst) m_valid == expected_valid)
  else
    $error(
        "fabric ingress: head valid %b with %0d flits sent (%m)",
        $sampled(
            m_valid
        ),
        $sampled(
            stored.size()
        )
    );

  a_order :
  assert property (@(posedge clk) disable iff (rst) pop |-> {m_slice, m_flit} == expected_entry)
  else $error("fabric ingress: flit left out of order (%m)");

endmodule

bind hyl_fabric_ingress hyl_fabric_ingress_fv_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_hyl_fabric_ingress_fv_chk (
    .clk     (clk),
    .rst     (rst),
    .init_go (init_go),
    .s_valid (s_valid),
    .s_slice (s_slice),
    .s_flit  (s_flit),
    .s_credit(s_credit),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_slice (m_slice),
    .m_flit  (m_flit)
);
