// Simulation model of the ASAP7 fakeregfile_64x64 macro (one read and one write port)
module fakeregfile_64x64 (
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  localparam DEPTH = 64;
  localparam WIDTH = 64;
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

  // A read of the row being written returns the old contents.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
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
