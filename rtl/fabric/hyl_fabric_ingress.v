`include "hyl_defs.vh"

// One ingress queue of one agent for one message class. The queue is exactly
// as deep as the credits handed to the agent. The whole depth goes out once
// all slices have finished their array clear, and afterwards one credit per
// freed slot. Each flit is stored with the slice it is headed for.
module hyl_fabric_ingress #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    init_go,
    input  wire                    s_valid,
    input  wire [`HYL_SLICE_W-1:0] s_slice,
    input  wire [       WIDTH-1:0] s_flit,
    output wire                    s_credit,
    output wire                    m_valid,
    input  wire                    m_ready,
    output wire [`HYL_SLICE_W-1:0] m_slice,
    output wire [       WIDTH-1:0] m_flit
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [COUNT_W-1:0] FULL_CREDITS = DEPTH_WORD[COUNT_W-1:0];

  wire               fifo_pop;

  // Only the bound checker reads these: a push into a full queue is a credit fault
  /* verilator lint_off UNUSEDSIGNAL */
  wire               fifo_ready;
  wire [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [COUNT_W-1:0] owed_reg;
  reg  [COUNT_W-1:0] owed_next;

  assign fifo_pop = m_valid && m_ready;
  assign s_credit = (owed_reg != {COUNT_W{1'b0}});

  hyl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(`HYL_SLICE_W + WIDTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(fifo_ready),
      .s_data ({s_slice, s_flit}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data ({m_slice, m_flit}),
      .count  (fifo_count)
  );

  // Credits owed to the agent, one returned per cycle
  always @(*) begin
    owed_next = owed_reg;
    if (init_go) begin
      owed_next = owed_next + FULL_CREDITS;
    end
    if (fifo_pop) begin
      owed_next = owed_next + 1'b1;
    end
    if (s_credit) begin
      owed_next = owed_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      owed_reg <= {COUNT_W{1'b0}};
    end else begin
      owed_reg <= owed_next;
    end
  end

endmodule
