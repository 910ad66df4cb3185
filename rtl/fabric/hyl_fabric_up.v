`include "hyl_defs.vh"

// Input of one slice for one message class. A round-robin arbiter picks one of
// the agents whose queue head is headed for this slice, and the flit, tagged
// with its source agent, is registered in front of the slice. The register
// reloads in the cycle the slice takes its flit, so a class streams at one
// flit per cycle.
module hyl_fabric_up #(
    parameter WIDTH = 8
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [      `HYL_NUM_AGENTS-1:0] s_valid,
    output wire [      `HYL_NUM_AGENTS-1:0] s_ready,
    input  wire [`HYL_NUM_AGENTS*WIDTH-1:0] s_flit,
    output wire                             m_valid,
    input  wire                             m_ready,
    output wire [   `HYL_AGENT_W+WIDTH-1:0] m_flit
);

  wire [`HYL_NUM_AGENTS-1:0] grant;
  wire load = !m_valid || m_ready;

  reg [`HYL_AGENT_W-1:0] source;
  reg [WIDTH-1:0] selected_flit;

  reg valid_reg;
  reg valid_next;
  reg [`HYL_AGENT_W+WIDTH-1:0] flit_reg;
  reg [`HYL_AGENT_W+WIDTH-1:0] flit_next;

  integer agent;

  hyl_rr_arb #(
      .N(`HYL_NUM_AGENTS)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (s_valid),
      .advance(load),
      .grant  (grant)
  );

  assign s_ready = load ? grant : {`HYL_NUM_AGENTS{1'b0}};
  assign m_valid = valid_reg;
  assign m_flit  = flit_reg;

  // Granted source
  always @(*) begin
    source = {`HYL_AGENT_W{1'b0}};
    selected_flit = {WIDTH{1'b0}};
    for (agent = 0; agent < `HYL_NUM_AGENTS; agent = agent + 1) begin
      if (grant[agent]) begin
        source = agent[`HYL_AGENT_W-1:0];
        selected_flit = selected_flit | s_flit[agent*WIDTH+:WIDTH];
      end
    end
  end

  // Output register
  always @(*) begin
    valid_next = valid_reg;
    flit_next  = flit_reg;
    if (load) begin
      valid_next = |s_valid;
      flit_next  = {source, selected_flit};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    flit_reg <= flit_next;
  end

endmodule
