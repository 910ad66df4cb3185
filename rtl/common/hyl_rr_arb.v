`include "hyl_defs.vh"

// Round-robin arbiter. The pointer is kept as a thermometer mask of the
// requesters that rank first. It moves past the granted requester only when
// the caller reports the grant as taken (advance), which is what iSLIP needs.
// With DEFER set, advance reports the grant of the previous cycle, and the
// caller must hold every request low in that cycle.
module hyl_rr_arb #(
    parameter N = 4,
    parameter DEFER = 0
) (
    input  wire         clk,
    input  wire         rst,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg  [N-1:0] mask_reg;
  reg  [N-1:0] mask_next;

  wire [N-1:0] masked_req = req & mask_reg;

  // Requesters above the lowest request of each group, by a log-depth prefix
  // OR. Above the grant is the next mask.
  function [N-1:0] above_lowest;
    input [N-1:0] bits;
    integer span;
    begin
      above_lowest = bits << 1;
      for (span = 1; span < N; span = span * 2) begin
        above_lowest = above_lowest | (above_lowest << span);
      end
    end
  endfunction

  wire [N-1:0] masked_above = above_lowest(masked_req);
  wire [N-1:0] plain_above = above_lowest(req);

  assign grant = (|masked_req) ? (masked_req & ~masked_above) : (req & ~plain_above);

  generate
    if (DEFER != 0) begin : g_defer
      // A taken grant moves the pointer one cycle late, from the requests
      // kept for it. Nobody requests in that cycle, so nobody sees the old
      // pointer, and neither the taken signal nor the next mask lies on the
      // grant's path.
      reg  [N-1:0] req_reg;
      wire [N-1:0] masked_taken = req_reg & mask_reg;

      always @(posedge clk) begin
        req_reg <= req;
      end

      always @(*) begin
        mask_next = mask_reg;
        if (advance) begin
          mask_next = (|masked_taken) ? above_lowest(masked_taken) : above_lowest(req_reg);
        end
      end
    end else begin : g_now
      always @(*) begin
        mask_next = mask_reg;
        if (advance && (|req)) begin
          mask_next = (|masked_req) ? masked_above : plain_above;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
