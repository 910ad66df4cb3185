`include "hyl_defs.vh"

// Read-data matching between slices and destinations, one iSLIP iteration per
// two-beat line. A destination with two data credits grants one requesting
// slice round-robin, a slice accepts one of its grants round-robin, and a
// grant pointer moves only when its grant was accepted. The match is
// registered as go to the slice. The slice and the destination then sit out
// one cycle, so their next beats can follow back to back.
module hyl_fabric_match #(
    parameter CREDIT_W = 6
) (
    input  wire                                       clk,
    input  wire                                       rst,
    input  wire [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] s_ddat_req,
    output wire [                `HYL_NUM_SLICES-1:0] s_ddat_go,
    output wire [   `HYL_NUM_SLICES*`HYL_AGENT_W-1:0] s_ddat_go_agent,
    input  wire [                `HYL_NUM_AGENTS-1:0] m_ddat_credit
);

  localparam [CREDIT_W-1:0] LINE_CREDITS = 2;

  wire [`HYL_NUM_AGENTS*`HYL_NUM_SLICES-1:0] grant_by_dest;
  wire [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] grant_by_slice;
  wire [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] accept_by_slice;
  wire [`HYL_NUM_AGENTS*`HYL_NUM_SLICES-1:0] accept_by_dest;
  wire [`HYL_NUM_AGENTS-1:0] dest_ok;
  wire [`HYL_NUM_AGENTS-1:0] accepted;

  reg [`HYL_NUM_SLICES-1:0] go_reg;
  reg [`HYL_NUM_SLICES-1:0] go_next;
  reg [`HYL_NUM_SLICES*`HYL_AGENT_W-1:0] go_agent_reg;
  reg [`HYL_NUM_SLICES*`HYL_AGENT_W-1:0] go_agent_next;
  reg [`HYL_NUM_AGENTS-1:0] dest_busy_reg;
  reg [`HYL_NUM_AGENTS*CREDIT_W-1:0] credit_reg;
  reg [`HYL_NUM_AGENTS*CREDIT_W-1:0] credit_next;

  integer slice;
  integer dest;

  genvar s;
  genvar d;

  assign s_ddat_go = go_reg;
  assign s_ddat_go_agent = go_agent_reg;

  // Grant: one slice per destination
  generate
    for (d = 0; d < `HYL_NUM_AGENTS; d = d + 1) begin : g_dest
      wire [`HYL_NUM_SLICES-1:0] request;

      assign dest_ok[d] = !dest_busy_reg[d] && (credit_reg[d*CREDIT_W+:CREDIT_W] >= LINE_CREDITS);

      for (s = 0; s < `HYL_NUM_SLICES; s = s + 1) begin : g_request
        // A resting slice still holds the grant pointer, so the pointer can
        // never pass over a waiting slice; its grant is dropped that cycle.
        assign request[s] = s_ddat_req[s*`HYL_NUM_AGENTS+d] && dest_ok[d];
        assign grant_by_slice[s*`HYL_NUM_AGENTS+d] = grant_by_dest[d*`HYL_NUM_SLICES+s] && !go_reg[s];
        assign accept_by_dest[d*`HYL_NUM_SLICES+s] = accept_by_slice[s*`HYL_NUM_AGENTS+d];
      end

      assign accepted[d] = |accept_by_dest[d*`HYL_NUM_SLICES+:`HYL_NUM_SLICES];

      hyl_rr_arb #(
          .N(`HYL_NUM_SLICES)
      ) u_grant_arb (
          .clk    (clk),
          .rst    (rst),
          .req    (request),
          .advance(accepted[d]),
          .grant  (grant_by_dest[d*`HYL_NUM_SLICES+:`HYL_NUM_SLICES])
      );
    end
  endgenerate

  // Accept: one destination per slice
  generate
    for (s = 0; s < `HYL_NUM_SLICES; s = s + 1) begin : g_slice
      hyl_rr_arb #(
          .N(`HYL_NUM_AGENTS)
      ) u_accept_arb (
          .clk    (clk),
          .rst    (rst),
          .req    (grant_by_slice[s*`HYL_NUM_AGENTS+:`HYL_NUM_AGENTS]),
          .advance(1'b1),
          .grant  (accept_by_slice[s*`HYL_NUM_AGENTS+:`HYL_NUM_AGENTS])
      );
    end
  endgenerate

  // Go to the matched slices
  always @(*) begin
    go_next = {`HYL_NUM_SLICES{1'b0}};
    go_agent_next = {`HYL_NUM_SLICES * `HYL_AGENT_W{1'b0}};
    for (slice = 0; slice < `HYL_NUM_SLICES; slice = slice + 1) begin
      for (dest = 0; dest < `HYL_NUM_AGENTS; dest = dest + 1) begin
        if (accept_by_slice[slice*`HYL_NUM_AGENTS+dest]) begin
          go_next[slice] = 1'b1;
          go_agent_next[slice*`HYL_AGENT_W+:`HYL_AGENT_W] = dest[`HYL_AGENT_W-1:0];
        end
      end
    end
  end

  // Two data credits per matched line
  always @(*) begin
    credit_next = credit_reg;
    for (dest = 0; dest < `HYL_NUM_AGENTS; dest = dest + 1) begin
      if (m_ddat_credit[dest] && !accepted[dest]) begin
        credit_next[dest*CREDIT_W+:CREDIT_W] = credit_reg[dest*CREDIT_W+:CREDIT_W] + 1'b1;
      end else if (!m_ddat_credit[dest] && accepted[dest]) begin
        credit_next[dest*CREDIT_W+:CREDIT_W] = credit_reg[dest*CREDIT_W+:CREDIT_W] - LINE_CREDITS;
      end else if (m_ddat_credit[dest] && accepted[dest]) begin
        credit_next[dest*CREDIT_W+:CREDIT_W] = credit_reg[dest*CREDIT_W+:CREDIT_W] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      go_reg        <= {`HYL_NUM_SLICES{1'b0}};
      dest_busy_reg <= {`HYL_NUM_AGENTS{1'b0}};
      credit_reg    <= {`HYL_NUM_AGENTS * CREDIT_W{1'b0}};
    end else begin
      go_reg        <= go_next;
      dest_busy_reg <= accepted;
      credit_reg    <= credit_next;
    end
  end

  always @(posedge clk) begin
    go_agent_reg <= go_agent_next;
  end

endmodule
