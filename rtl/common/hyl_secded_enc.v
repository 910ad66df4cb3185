`include "hyl_defs.vh"

// Check bits of the (72,64) Hsiao SECDED code
module hyl_secded_enc (
    input  wire [63:0] data_in,
    output wire [ 7:0] check_out
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;

  // H matrix columns: the 56 weight-3 columns in order, then the eight
  // rotations of 8'h1f. Every row then covers 26 data bits.
  function [DATA_W*CHECK_W-1:0] hsiao_column_table;
    input integer unused;
    integer first;
    integer second;
    integer third;
    integer index;
    begin
      hsiao_column_table = {(DATA_W * CHECK_W) {1'b0}};
      index = 0;
      for (first = 0; first < CHECK_W; first = first + 1) begin
        for (second = first + 1; second < CHECK_W; second = second + 1) begin
          for (third = second + 1; third < CHECK_W; third = third + 1) begin
            hsiao_column_table[index*CHECK_W+first] = 1'b1;
            hsiao_column_table[index*CHECK_W+second] = 1'b1;
            hsiao_column_table[index*CHECK_W+third] = 1'b1;
            index = index + 1;
          end
        end
      end
      for (first = 0; first < CHECK_W; first = first + 1) begin
        for (second = 0; second < 5; second = second + 1) begin
          hsiao_column_table[(index+first)*CHECK_W+(first+second)%CHECK_W] = 1'b1;
        end
      end
    end
  endfunction

  localparam [DATA_W*CHECK_W-1:0] COLUMNS = hsiao_column_table(0);

  genvar row;
  genvar column;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_check
      wire [DATA_W-1:0] row_mask;

      for (column = 0; column < DATA_W; column = column + 1) begin : g_mask
        assign row_mask[column] = COLUMNS[column*CHECK_W+row];
      end

      assign check_out[row] = ^(data_in & row_mask);
    end
  endgenerate

endmodule
