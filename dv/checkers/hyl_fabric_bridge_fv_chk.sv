// Bound checker for hyl_fabric in the whole block: the I/O bridge keeps the
// data credits that the read-data bound asks of every agent
`include "hyl_defs.vh"

module hyl_fabric_bridge_fv_chk (
    input logic clk,
    input logic rst,

    input logic [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] s_ddat_req,
    input logic [                `HYL_NUM_SLICES-1:0] s_ddat_go,
    input logic [   `HYL_NUM_SLICES*`HYL_AGENT_W-1:0] s_ddat_go_agent,
    input logic [                `HYL_NUM_AGENTS-1:0] m_ddat_credit
);

  localparam int NA = `HYL_NUM_AGENTS;
  localparam int NS = `HYL_NUM_SLICES;
  localparam int AW = `HYL_AGENT_W;
  localparam int BRIDGE = int'(`HYL_IO_AGENT);

  logic [NS-1:0] matched;
  logic [NS-1:0] requested;
  logic matched_before;
  int credits;

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      matched[s]   = s_ddat_go[s] && (s_ddat_go_agent[s*AW+:AW] == BRIDGE);
      requested[s] = s_ddat_req[s*NA+BRIDGE];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      credits <= 0;
      matched_before <= 1'b0;
    end else begin
      credits <= credits + int'(m_ddat_credit[BRIDGE]) - 2 * $countones(matched);
      matched_before <= |matched;
    end
  end

  // The wait bound of hyl_fabric_fv_chk leaves out the cycles in which a
  // destination is short of credits. The unit testbench drives agent 8 as it
  // likes, so this checker is bound only in the top-level testbench.
  a_bridge_keeps_credits :
  assert property (@(posedge clk) disable iff (rst)
      (|requested) && !(|matched) && !matched_before |-> credits >= 2)
  else $error("fabric: a line waits for the bridge with %0d data credits", $sampled(credits));

endmodule

bind hyl_fabric hyl_fabric_bridge_fv_chk u_hyl_fabric_bridge_fv_chk (
    .clk            (clk),
    .rst            (rst),
    .s_ddat_req     (s_ddat_req),
    .s_ddat_go      (s_ddat_go),
    .s_ddat_go_agent(s_ddat_go_agent),
    .m_ddat_credit  (m_ddat_credit)
);
