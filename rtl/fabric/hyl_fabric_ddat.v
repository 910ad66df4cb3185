`include "hyl_defs.vh"

// Read-data crossbar. A slice puts beat 0 of a matched line on its port exactly
// LATENCY cycles after its go, and beat 1 in the next cycle. We delay each go
// by the same amount to steer the beats, and register them at the destination.
module hyl_fabric_ddat #(
    parameter LATENCY = 2
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [             `HYL_NUM_SLICES-1:0] go,
    input  wire [`HYL_NUM_SLICES*`HYL_AGENT_W-1:0] go_agent,
    input  wire [             `HYL_NUM_SLICES-1:0] s_ddat_valid,
    input  wire [ `HYL_NUM_SLICES*`HYL_DDAT_W-1:0] s_ddat_flit,
    output wire [             `HYL_NUM_AGENTS-1:0] m_ddat_valid,
    output wire [ `HYL_NUM_AGENTS*`HYL_DDAT_W-1:0] m_ddat_flit
);

  // Stage k holds the go of k + 1 cycles ago
  reg [`HYL_NUM_SLICES*(LATENCY+1)-1:0] route_valid_reg;
  reg [`HYL_NUM_SLICES*(LATENCY+1)*`HYL_AGENT_W-1:0] route_agent_reg;

  reg [`HYL_NUM_SLICES-1:0] beat_valid;
  reg [`HYL_NUM_SLICES*`HYL_AGENT_W-1:0] beat_agent;

  reg [`HYL_NUM_AGENTS-1:0] valid_reg;
  reg [`HYL_NUM_AGENTS-1:0] valid_next;
  reg [`HYL_NUM_AGENTS*`HYL_DDAT_W-1:0] flit_reg;
  reg [`HYL_NUM_AGENTS*`HYL_DDAT_W-1:0] flit_next;

  integer slice;
  integer stage;
  integer dest;

  assign m_ddat_valid = valid_reg;
  assign m_ddat_flit  = flit_reg;

  // Route of the beat each slice sends now
  always @(*) begin
    for (slice = 0; slice < `HYL_NUM_SLICES; slice = slice + 1) begin
      if (route_valid_reg[slice*(LATENCY+1)+LATENCY-1]) begin
        beat_valid[slice] = 1'b1;
        beat_agent[slice*`HYL_AGENT_W+:`HYL_AGENT_W] =
            route_agent_reg[(slice*(LATENCY+1)+LATENCY-1)*`HYL_AGENT_W+:`HYL_AGENT_W];
      end else begin
        beat_valid[slice] = route_valid_reg[slice*(LATENCY+1)+LATENCY];
        beat_agent[slice*`HYL_AGENT_W+:`HYL_AGENT_W] =
            route_agent_reg[(slice*(LATENCY+1)+LATENCY)*`HYL_AGENT_W+:`HYL_AGENT_W];
      end
    end
  end

  // Destination registers
  always @(*) begin
    valid_next = {`HYL_NUM_AGENTS{1'b0}};
    flit_next  = {`HYL_NUM_AGENTS * `HYL_DDAT_W{1'b0}};
    for (dest = 0; dest < `HYL_NUM_AGENTS; dest = dest + 1) begin
      for (slice = 0; slice < `HYL_NUM_SLICES; slice = slice + 1) begin
        if (s_ddat_valid[slice] && beat_valid[slice] &&
            (beat_agent[slice*`HYL_AGENT_W+:`HYL_AGENT_W] == dest[`HYL_AGENT_W-1:0])) begin
          valid_next[dest] = 1'b1;
          flit_next[dest*`HYL_DDAT_W+:`HYL_DDAT_W] = flit_next[dest*`HYL_DDAT_W+:`HYL_DDAT_W] |
              s_ddat_flit[slice*`HYL_DDAT_W+:`HYL_DDAT_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      route_valid_reg <= {`HYL_NUM_SLICES * (LATENCY + 1) {1'b0}};
      valid_reg <= {`HYL_NUM_AGENTS{1'b0}};
    end else begin
      for (slice = 0; slice < `HYL_NUM_SLICES; slice = slice + 1) begin
        route_valid_reg[slice*(LATENCY+1)] <= go[slice];
        for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
          route_valid_reg[slice*(LATENCY+1)+stage] <= route_valid_reg[slice*(LATENCY+1)+stage-1];
        end
      end
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (slice = 0; slice < `HYL_NUM_SLICES; slice = slice + 1) begin
      route_agent_reg[slice*(LATENCY+1)*`HYL_AGENT_W+:`HYL_AGENT_W] <=
          go_agent[slice*`HYL_AGENT_W+:`HYL_AGENT_W];
      for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
        route_agent_reg[(slice*(LATENCY+1)+stage)*`HYL_AGENT_W+:`HYL_AGENT_W] <=
            route_agent_reg[(slice*(LATENCY+1)+stage-1)*`HYL_AGENT_W+:`HYL_AGENT_W];
      end
    end
    for (dest = 0; dest < `HYL_NUM_AGENTS; dest = dest + 1) begin
      if (valid_next[dest]) begin
        flit_reg[dest*`HYL_DDAT_W+:`HYL_DDAT_W] <= flit_next[dest*`HYL_DDAT_W+:`HYL_DDAT_W];
      end
    end
  end

endmodule
