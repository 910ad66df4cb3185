// Formal harness for hyl_fabric_ingress, with the agent's credit counter
module hyl_fabric_ingress_fv #(
    parameter DEPTH = 4,
    parameter WIDTH = 4
) (
    input logic             clk,
    input logic             reset_request,
    input logic             init_request,
    input logic             s_valid,
    input logic [      2:0] s_slice,
    input logic [WIDTH-1:0] s_flit,
    input logic             m_ready,
    input logic             track
);

  localparam COUNT_W = $clog2(DEPTH + 2);
  localparam [COUNT_W-1:0] FULL = DEPTH;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // One init pulse after reset, as the fabric gives it
  logic init_done_reg;
  wire  init_go = init_request && !init_done_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else if (init_go) begin
      init_done_reg <= 1'b1;
    end
  end

  wire             s_credit;
  wire             m_valid;
  wire [      2:0] m_slice;
  wire [WIDTH-1:0] m_flit;

  hyl_fabric_ingress #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk     (clk),
      .rst     (rst),
      .init_go (init_go),
      .s_valid (s_valid),
      .s_slice (s_slice),
      .s_flit  (s_flit),
      .s_credit(s_credit),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_slice (m_slice),
      .m_flit  (m_flit)
  );

  wire pop = m_valid && m_ready;

  // The agent's counter and the queue as seen from outside
  logic [COUNT_W-1:0] credits_reg;
  logic [COUNT_W-1:0] queued_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      credits_reg <= '0;
      queued_reg  <= '0;
    end else begin
      credits_reg <= credits_reg + s_credit - s_valid;
      queued_reg  <= queued_reg + s_valid - pop;
    end
  end

  // The agent sends only while it holds a credit
  always_comb begin
    if (!rst) begin
      assume (!s_valid || (credits_reg != '0));
    end
  end

  // Tracked flit, followed from the agent to the queue head
  logic               tracking_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic [        2:0] tracked_slice_reg;
  logic [  WIDTH-1:0] tracked_flit_reg;

  wire                track_start = s_valid && track && !tracking_reg;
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
      ahead_reg         <= queued_reg - pop;
      tracked_slice_reg <= s_slice;
      tracked_flit_reg  <= s_flit;
    end else if (tracking_reg && pop) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // Credits owed to the agent, by conservation
  wire [COUNT_W-1:0] owed = (init_done_reg ? FULL : '0) - credits_reg - queued_reg;

  always_comb begin
    if (!rst) begin
      a_credits_within_depth : assert (credits_reg + queued_reg <= FULL);
      a_credit_after_init : assert (!s_credit || init_done_reg);
      a_credit_returned : assert ((owed == '0) || s_credit);
      a_no_drop : assert (m_valid == (queued_reg != '0));
      a_tracked_inside : assert (!tracking_reg || (ahead_reg < queued_reg));
      a_order :
      assert (!tracked_pop || ({m_slice, m_flit} == {tracked_slice_reg, tracked_flit_reg}));
      c_full_and_order : cover (tracked_pop && (ahead_reg == '0) && (queued_reg == FULL));
    end
  end

endmodule
