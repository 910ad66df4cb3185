// Simulation model of the ASAP7 fakeram7_64x21 macro (one port, no write mask in use)
module fakeram7_64x21 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [20:0] wd_in,
    output reg [20:0] rd_out
);

  localparam DEPTH = 64;
  localparam WIDTH = 21;
  localparam FILL_W = ((WIDTH + 31) / 32) * 32;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // random power-up contents
  integer row;
  integer chunk;
  // verilator lint_off UNUSEDSIGNAL
  reg [FILL_W-1:0] fill;
  // verilator lint_on UNUSEDSIGNAL
  initial begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (chunk = 0; chunk < FILL_W; chunk = chunk + 32) begin
        fill[chunk+:32] = $urandom;
      end
      mem[row] = fill[WIDTH-1:0];
    end
  end

  // A write leaves the read port undefined, as the macro does not promise a value there.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // Test hook. The argument names are part of its interface.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off VARHIDDEN
  task tb_flip(input integer addr, input integer bit_index);
    begin
      mem[addr][bit_index] = ~mem[addr][bit_index];
    end
  endtask
  // verilator lint_on VARHIDDEN
  // verilator lint_on UNUSEDSIGNAL

endmodule
