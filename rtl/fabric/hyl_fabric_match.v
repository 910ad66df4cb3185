`include "hyl_defs.vh"

// Read data is matched by one iSLIP iteration per line, split over two
// cycles. The grant arbiters run on the slices' requests and register one
// grant bit per pair, and in the next cycle the accept arbiters pick among the
// registered grants and register go. A rotating top-priority diagonal bounds
// the wait: diagonal k pairs slice s with destination (s + k) mod 9 and stays
// on top for two cycles.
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

  localparam NA = `HYL_NUM_AGENTS;
  localparam NS = `HYL_NUM_SLICES;
  localparam [CREDIT_W-1:0] LINE_CREDITS = `HYL_LINE_BEATS;

  // There are more agents than slices, so NA diagonals cover every pair
  localparam NUM_DIAGONALS = NA;

  // Grant stage
  wire [NS*NA-1:0] stale;
  wire [NS*NA-1:0] pair_req;
  wire [NS*NA-1:0] top_pair;
  wire [NS*NA-1:0] top_match;
  wire [NS*NA-1:0] top_claim;
  wire [NS-1:0] slice_free;
  wire [NS-1:0] slice_reserved;
  wire [NA-1:0] dest_free;
  wire [NA-1:0] dest_reserved;
  wire [NA-1:0] credit_ok;
  wire [NA*NS-1:0] grant_by_dest;
  wire [NS*NA-1:0] grant_by_slice;

  // Accept stage
  wire [NS*NA-1:0] grant_live;
  wire [NS*NA-1:0] accept_by_slice;
  wire [NA*NS-1:0] accept_by_dest;
  wire [NA*NS-1:0] live_by_dest;
  wire [NS-1:0] slice_granted;
  wire [NA-1:0] dest_granted;
  wire [NA-1:0] accepted;

  reg [NS*NA-1:0] grant_reg;
  reg [NS-1:0] go_reg;
  reg [NS-1:0] go_next;
  reg [NS*`HYL_AGENT_W-1:0] go_agent_reg;
  reg [NS*`HYL_AGENT_W-1:0] go_agent_next;
  reg [NA-1:0] dest_busy_reg;
  reg [NA*CREDIT_W-1:0] credit_reg;
  reg [NA*CREDIT_W-1:0] credit_next;
  reg [NUM_DIAGONALS-1:0] diagonal_reg;
  reg [NUM_DIAGONALS-1:0] diagonal_next;
  reg second_cycle_reg;

  integer slice;
  integer dest;

  genvar s;
  genvar d;

  assign s_ddat_go = go_reg;
  assign s_ddat_go_agent = go_agent_reg;

  // Live grants and who they tie up
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_live_slice
      for (d = 0; d < NA; d = d + 1) begin : g_live_dest
        assign grant_live[s*NA+d]   = grant_reg[s*NA+d] && !go_reg[s] && !dest_busy_reg[d];
        assign live_by_dest[d*NS+s] = grant_live[s*NA+d];
      end

      assign slice_granted[s] = |grant_live[s*NA+:NA];
    end

    for (d = 0; d < NA; d = d + 1) begin : g_live_column
      assign dest_granted[d] = |live_by_dest[d*NS+:NS];
    end
  endgenerate

  // Readiness for the next accept stage. A slice or destination with a live
  // grant is accepted now and sits out the next accept stage, so it is left
  // out of this grant stage. A destination also needs a line's credits in the
  // next cycle, after the line taken in its busy cycle.
  assign slice_free = ~slice_granted;

  generate
    for (d = 0; d < NA; d = d + 1) begin : g_dest_free
      wire [CREDIT_W-1:0] count = credit_reg[d*CREDIT_W+:CREDIT_W];

      assign credit_ok[d] = dest_busy_reg[d] ?
          ((count >= 2 * LINE_CREDITS) || (m_ddat_credit[d] && (count == 2 * LINE_CREDITS - 1'b1))) :
          ((count >= LINE_CREDITS) || (m_ddat_credit[d] && (count == LINE_CREDITS - 1'b1)));
      assign dest_free[d] = !dest_granted[d] && credit_ok[d];
    end
  endgenerate

  // Top-priority pairs
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_top_slice
      for (d = 0; d < NA; d = d + 1) begin : g_top_dest
        localparam DIAGONAL = (d - s + NUM_DIAGONALS) % NUM_DIAGONALS;

        // The slice still asks for the line its go takes in this cycle, so
        // that pair is masked until the request has dropped
        assign stale[s*NA+d] = go_reg[s] && (go_agent_reg[s*`HYL_AGENT_W+:`HYL_AGENT_W] == d);
        assign pair_req[s*NA+d] = s_ddat_req[s*NA+d] && !stale[s*NA+d];

        assign top_pair[s*NA+d] = pair_req[s*NA+d] && diagonal_reg[DIAGONAL] && credit_ok[d];
        assign top_match[s*NA+d] = top_pair[s*NA+d] && slice_free[s] && dest_free[d];

        // In the first cycle a top pair claims its slice and its destination
        // even when one of them is taken now. Neither is then granted to
        // anyone else, so both are free in the second cycle.
        assign top_claim[s*NA+d] = second_cycle_reg ? top_match[s*NA+d] : top_pair[s*NA+d];
      end

      assign slice_reserved[s] = |top_claim[s*NA+:NA];
    end

    for (d = 0; d < NA; d = d + 1) begin : g_top_column
      wire [NS-1:0] column;

      for (s = 0; s < NS; s = s + 1) begin : g_row
        assign column[s] = top_claim[s*NA+d];
      end

      assign dest_reserved[d] = |column;
    end
  endgenerate

  // Grant: one slice per destination
  generate
    for (d = 0; d < NA; d = d + 1) begin : g_dest
      wire [NS-1:0] request;

      for (s = 0; s < NS; s = s + 1) begin : g_request
        // A top match is the only request its destination sees and the only
        // grant its slice sees, so both pointers move as for an accepted grant
        assign request[s] = top_match[s*NA+d] || (pair_req[s*NA+d] && dest_free[d] &&
            !dest_reserved[d] && slice_free[s] && !slice_reserved[s]);
        assign grant_by_slice[s*NA+d] = grant_by_dest[d*NS+s];
        assign accept_by_dest[d*NS+s] = accept_by_slice[s*NA+d];
      end

      assign accepted[d] = |accept_by_dest[d*NS+:NS];

      // The pointer moves when the accept stage takes this grant. A
      // destination with a live grant requests nothing in that cycle.
      hyl_rr_arb #(
          .N    (NS),
          .DEFER(1)
      ) u_grant_arb (
          .clk    (clk),
          .rst    (rst),
          .req    (request),
          .advance(accepted[d]),
          .grant  (grant_by_dest[d*NS+:NS])
      );
    end
  endgenerate

  // Accept: one destination per slice
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slice
      // The slice sits out the cycle after its go
      hyl_rr_arb #(
          .N    (NA),
          .DEFER(1)
      ) u_accept_arb (
          .clk    (clk),
          .rst    (rst),
          .req    (grant_live[s*NA+:NA]),
          .advance(go_reg[s]),
          .grant  (accept_by_slice[s*NA+:NA])
      );
    end
  endgenerate

  // Go to the matched slices. A slice with any live grant accepts one, so its
  // go needs the grants alone.
  always @(*) begin
    go_next = {NS{1'b0}};
    go_agent_next = {NS * `HYL_AGENT_W{1'b0}};
    for (slice = 0; slice < NS; slice = slice + 1) begin
      go_next[slice] = slice_granted[slice];
      for (dest = 0; dest < NA; dest = dest + 1) begin
        if (accept_by_slice[slice*NA+dest]) begin
          go_agent_next[slice*`HYL_AGENT_W+:`HYL_AGENT_W] = dest[`HYL_AGENT_W-1:0];
        end
      end
    end
  end

  // One data credit per beat of a matched line, taken in the busy cycle,
  // which is the cycle of the go
  always @(*) begin
    for (dest = 0; dest < NA; dest = dest + 1) begin
      credit_next[dest*CREDIT_W+:CREDIT_W] = credit_reg[dest*CREDIT_W+:CREDIT_W] +
          {{(CREDIT_W - 1) {1'b0}}, m_ddat_credit[dest]} -
          (dest_busy_reg[dest] ? LINE_CREDITS : {CREDIT_W{1'b0}});
    end
  end

  // Next diagonal after two cycles
  always @(*) begin
    diagonal_next = diagonal_reg;
    if (second_cycle_reg) begin
      diagonal_next = {diagonal_reg[NUM_DIAGONALS-2:0], diagonal_reg[NUM_DIAGONALS-1]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      grant_reg        <= {NS * NA{1'b0}};
      go_reg           <= {NS{1'b0}};
      dest_busy_reg    <= {NA{1'b0}};
      credit_reg       <= {NA * CREDIT_W{1'b0}};
      diagonal_reg     <= {{(NUM_DIAGONALS - 1) {1'b0}}, 1'b1};
      second_cycle_reg <= 1'b0;
    end else begin
      grant_reg        <= grant_by_slice;
      go_reg           <= go_next;
      dest_busy_reg    <= accepted;
      credit_reg       <= credit_next;
      diagonal_reg     <= diagonal_next;
      second_cycle_reg <= !second_cycle_reg;
    end
  end

  always @(posedge clk) begin
    go_agent_reg <= go_agent_next;
  end

endmodule
