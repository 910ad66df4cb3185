`include "hyl_defs.vh"

// Synchronous FIFO in flops. The head is read straight from the storage, so a
// word written in cycle T is visible on m_data in T+1. There is no bypass.
module hyl_fifo #(
    parameter DEPTH   = 4,
    parameter WIDTH   = 8,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam [COUNT_W-1:0] FULL = DEPTH_WORD[COUNT_W-1:0];

  reg [WIDTH-1:0] storage_reg[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] wr_ptr_next;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != FULL);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = storage_reg[rd_ptr_reg];
  assign count   = count_reg;

  // Pointers and occupancy
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      storage_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
