`include "hyl_defs.vh"

// Read data is matched by one iSLIP iteration per two-beat line, and a
// rotating top-priority diagonal bounds the wait. Diagonal k pairs slice s
// with destination (s + k) mod 9 and stays on top for two cycles. A requested
// top pair is matched as soon as its slice and destination are both free, and
// in the first cycle it keeps them out of iSLIP so that both are free in the
// second. The match is registered as go, and the slice and destination then
// sit out one cycle, so their next beats can follow back to back.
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
  localparam [CREDIT_W-1:0] LINE_CREDITS = 2;

  // There are more agents than slices, so NA diagonals cover every pair
  localparam NUM_DIAGONALS = NA;

  wire [NA*NS-1:0] grant_by_dest;
  wire [NS*NA-1:0] grant_by_slice;
  wire [NS*NA-1:0] accept_by_slice;
  wire [NA*NS-1:0] accept_by_dest;
  wire [NS*NA-1:0] top_pair;
  wire [NS*NA-1:0] top_match;
  wire [NS*NA-1:0] top_claim;
  wire [NS*NA-1:0] late_claim;
  wire [NS-1:0] slice_reserved;
  wire [NS-1:0] slice_late_reserved;
  wire [NA-1:0] dest_reserved;
  wire [NA-1:0] dest_ok;
  wire [NA-1:0] dest_ok_next;
  wire [NA-1:0] accepted;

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

  // Top-priority pairs
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_top_slice
      for (d = 0; d < NA; d = d + 1) begin : g_top_dest
        localparam DIAGONAL = (d - s + NUM_DIAGONALS) % NUM_DIAGONALS;

        assign top_pair[s*NA+d] = s_ddat_req[s*NA+d] && diagonal_reg[DIAGONAL];
        assign top_match[s*NA+d] = top_pair[s*NA+d] && !go_reg[s] && dest_ok[d];

        // In the first cycle a top pair also claims its destination while
        // the slice rests, and its slice while the destination is busy but
        // will be free with two credits in the second cycle. A claim that
        // cannot lead to a match is not made, since it would only idle its
        // slice.
        assign top_claim[s*NA+d] = second_cycle_reg ? top_match[s*NA+d] :
            top_pair[s*NA+d] && dest_ok[d];
        assign late_claim[s*NA+d] = !second_cycle_reg && top_pair[s*NA+d] && !go_reg[s] &&
            dest_ok_next[d];
      end

      assign slice_reserved[s] = |top_claim[s*NA+:NA];
      assign slice_late_reserved[s] = |late_claim[s*NA+:NA];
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

      assign dest_ok[d] = !dest_busy_reg[d] && (credit_reg[d*CREDIT_W+:CREDIT_W] >= LINE_CREDITS);

      // A busy destination is matched to nobody now, so this is its next
      // dest_ok. Its count still holds the two credits of its last line.
      assign dest_ok_next[d] = dest_busy_reg[d] &&
          ((credit_reg[d*CREDIT_W+:CREDIT_W] >= 2 * LINE_CREDITS) ||
           (m_ddat_credit[d] && (credit_reg[d*CREDIT_W+:CREDIT_W] == 2 * LINE_CREDITS - 1'b1)));

      for (s = 0; s < NS; s = s + 1) begin : g_request
        // A top match is the only request its destination sees and the only
        // grant its slice sees, so both pointers move as for an accepted grant
        assign request[s] = top_match[s*NA+d] || (s_ddat_req[s*NA+d] && dest_ok[d] &&
            !dest_reserved[d] && !go_reg[s] && !slice_reserved[s]);
        // The late claim depends on this cycle's credit return, so it drops
        // grants rather than requests to keep the path short
        assign grant_by_slice[s*NA+d] = grant_by_dest[d*NS+s] && !slice_late_reserved[s];
        assign accept_by_dest[d*NS+s] = accept_by_slice[s*NA+d];
      end

      assign accepted[d] = |accept_by_dest[d*NS+:NS];

      // The destination sits out the cycle after an accepted grant, so its
      // pointer moves then, on the registered acceptance
      hyl_rr_arb #(
          .N    (NS),
          .DEFER(1)
      ) u_grant_arb (
          .clk    (clk),
          .rst    (rst),
          .req    (request),
          .advance(dest_busy_reg[d]),
          .grant  (grant_by_dest[d*NS+:NS])
      );
    end
  endgenerate

  // Accept: one destination per slice
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slice
      // Likewise the slice sits out the cycle after its go
      hyl_rr_arb #(
          .N    (NA),
          .DEFER(1)
      ) u_accept_arb (
          .clk    (clk),
          .rst    (rst),
          .req    (grant_by_slice[s*NA+:NA]),
          .advance(go_reg[s]),
          .grant  (accept_by_slice[s*NA+:NA])
      );
    end
  endgenerate

  // Go to the matched slices. A slice with any grant accepts one, so its go
  // needs the grants alone.
  always @(*) begin
    go_next = {NS{1'b0}};
    go_agent_next = {NS * `HYL_AGENT_W{1'b0}};
    for (slice = 0; slice < NS; slice = slice + 1) begin
      go_next[slice] = |grant_by_slice[slice*NA+:NA];
      for (dest = 0; dest < NA; dest = dest + 1) begin
        if (accept_by_slice[slice*NA+dest]) begin
          go_agent_next[slice*`HYL_AGENT_W+:`HYL_AGENT_W] = dest[`HYL_AGENT_W-1:0];
        end
      end
    end
  end

  // Two data credits per matched line, taken in the busy cycle after the
  // match. The count is not read in that cycle, and taking them late keeps
  // the match result off the counter's path.
  always @(*) begin
    credit_next = credit_reg;
    for (dest = 0; dest < NA; dest = dest + 1) begin
      if (m_ddat_credit[dest] && !dest_busy_reg[dest]) begin
        credit_next[dest*CREDIT_W+:CREDIT_W] = credit_reg[dest*CREDIT_W+:CREDIT_W] + 1'b1;
      end else if (!m_ddat_credit[dest] && dest_busy_reg[dest]) begin
        credit_next[dest*CREDIT_W+:CREDIT_W] = credit_reg[dest*CREDIT_W+:CREDIT_W] - LINE_CREDITS;
      end else if (m_ddat_credit[dest] && dest_busy_reg[dest]) begin
        credit_next[dest*CREDIT_W+:CREDIT_W] = credit_reg[dest*CREDIT_W+:CREDIT_W] - 1'b1;
      end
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
      go_reg           <= {NS{1'b0}};
      dest_busy_reg    <= {NA{1'b0}};
      credit_reg       <= {NA * CREDIT_W{1'b0}};
      diagonal_reg     <= {{(NUM_DIAGONALS - 1) {1'b0}}, 1'b1};
      second_cycle_reg <= 1'b0;
    end else begin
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
