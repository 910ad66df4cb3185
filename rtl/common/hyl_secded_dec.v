`include "hyl_defs.vh"

// Check and correction of one (72,64) Hsiao SECDED word. A syndrome of odd
// weight that names a column is corrected; any other nonzero syndrome is
// reported as uncorrectable.
module hyl_secded_dec (
    input  wire [63:0] data_in,
    input  wire [ 7:0] check_in,
    output wire [63:0] data_out,
    output wire        corrected,
    output wire        uncorrectable
);

  localparam DATA_W = 64;
  localparam CHECK_W = 8;

  // Same column set as hyl_secded_enc
  function [DATA_W*CHECK_W-1:0] code_column_table;
    input integer unused;
    integer first;
    integer second;
    integer third;
    integer index;
    begin
      code_column_table = {(DATA_W * CHECK_W) {1'b0}};
      index = 0;
      for (first = 0; first < CHECK_W; first = first + 1) begin
        for (second = first + 1; second < CHECK_W; second = second + 1) begin
          for (third = second + 1; third < CHECK_W; third = third + 1) begin
            code_column_table[index*CHECK_W+first] = 1'b1;
            code_column_table[index*CHECK_W+second] = 1'b1;
            code_column_table[index*CHECK_W+third] = 1'b1;
            index = index + 1;
          end
        end
      end
      for (first = 0; first < CHECK_W; first = first + 1) begin
        for (second = 0; second < 5; second = second + 1) begin
          code_column_table[(index+first)*CHECK_W+(first+second)%CHECK_W] = 1'b1;
        end
      end
    end
  endfunction

  localparam [DATA_W*CHECK_W-1:0] COLUMNS = code_column_table(0);

  wire [CHECK_W-1:0] expected_check;

  hyl_secded_enc u_enc (
      .data_in  (data_in),
      .check_out(expected_check)
  );

  wire [CHECK_W-1:0] syndrome = expected_check ^ check_in;

  // Data bit to flip
  wire [ DATA_W-1:0] flip;

  genvar column;
  generate
    for (column = 0; column < DATA_W; column = column + 1) begin : g_flip
      assign flip[column] = syndrome == COLUMNS[column*CHECK_W+:CHECK_W];
    end
  endgenerate

  // A check bit in error leaves the data alone
  wire check_bit_error = (syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}};
  wire syndrome_zero = syndrome == {CHECK_W{1'b0}};
  wire single = |flip || (check_bit_error && !syndrome_zero);

  assign data_out = data_in ^ flip;
  assign corrected = single;
  assign uncorrectable = !syndrome_zero && !single;

endmodule
