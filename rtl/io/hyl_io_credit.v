`include "hyl_defs.vh"

// Credit counter of one upstream channel. It starts at zero, counts the
// credits the fabric returns, and counts down for every flit sent.
module hyl_io_credit #(
    parameter COUNT_W = 3
) (
    input  wire clk,
    input  wire rst,
    input  wire credit,
    input  wire take,
    output wire available
);

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  assign available = (count_reg != {COUNT_W{1'b0}});

  always @(*) begin
    count_next = count_reg;
    if (credit && !take) begin
      count_next = count_reg + 1'b1;
    end else if (take && !credit) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

endmodule
