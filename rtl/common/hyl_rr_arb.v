`include "hyl_defs.vh"

// Round-robin arbiter. The pointer is kept as a thermometer mask of the
// requesters that rank first. It moves past the granted requester only when
// the caller reports the grant as taken (advance), which is what iSLIP needs.
module hyl_rr_arb #(
    parameter N = 4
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
  wire [N-1:0] masked_grant = masked_req & (~masked_req + 1'b1);
  wire [N-1:0] plain_grant = req & (~req + 1'b1);

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // Requesters above the granted one rank first next time. The grant is the
  // lowest request of its group, so we take the next mask from the requests
  // directly, beside the grant and not behind it.
  reg [N-1:0] masked_above;
  reg [N-1:0] plain_above;
  integer index;

  always @(*) begin
    masked_above[0] = 1'b0;
    plain_above[0]  = 1'b0;
    for (index = 1; index < N; index = index + 1) begin
      masked_above[index] = masked_above[index-1] || masked_req[index-1];
      plain_above[index]  = plain_above[index-1] || req[index-1];
    end
  end

  always @(*) begin
    mask_next = mask_reg;
    if (advance && (|req)) begin
      mask_next = (|masked_req) ? masked_above : plain_above;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
