// Formal harness for hyl_fifo
module hyl_fifo_fv #(
    parameter DEPTH = 4,
    parameter WIDTH = 4
) (
    input logic             clk,
    input logic             reset_request,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             track
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] FULL = DEPTH;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  hyl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Occupancy from the handshakes alone
  logic [COUNT_W-1:0] occupancy_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy_reg <= '0;
    end else if (push && !pop) begin
      occupancy_reg <= occupancy_reg + 1'b1;
    end else if (pop && !push) begin
      occupancy_reg <= occupancy_reg - 1'b1;
    end
  end

  // Tracked word. The environment picks any write, and we count the words
  // ahead of it, so the pop that takes it out is known.
  logic               tracking_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic [  WIDTH-1:0] tracked_data_reg;

  wire                track_start = push && track && !tracking_reg;
  wire                tracked_pop = tracking_reg && pop && (ahead_reg == '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg <= 1'b0;
    end else if (track_start) begin
      tracking_reg <= 1'b1;
    end else if (tracked_pop) begin
      tracking_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      ahead_reg        <= occupancy_reg - pop;
      tracked_data_reg <= s_data;
    end else if (tracking_reg && pop) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (!rst) begin
      a_count : assert (count == occupancy_reg);
      a_valid : assert (m_valid == (occupancy_reg != '0));
      a_ready : assert (s_ready == (occupancy_reg != FULL));
      a_tracked_inside : assert (!tracking_reg || (ahead_reg < occupancy_reg));
      a_order : assert (!tracked_pop || (m_data == tracked_data_reg));
    end
  end

endmodule
