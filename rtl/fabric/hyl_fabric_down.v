`include "hyl_defs.vh"

// Output of one destination for one downstream class (snoops or responses).
// The slices whose head flit is for this destination are served round-robin
// while the destination has a credit, and the flit goes out through a
// register. The credit counter starts at zero after reset.
module hyl_fabric_down #(
    parameter NUM_SOURCES = 8,
    parameter WIDTH = 8,
    parameter CREDIT_W = 6
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [      NUM_SOURCES-1:0] s_valid,
    output wire [      NUM_SOURCES-1:0] s_ready,
    input  wire [NUM_SOURCES*WIDTH-1:0] s_flit,
    output wire                         m_valid,
    output wire [            WIDTH-1:0] m_flit,
    input  wire                         m_credit
);

  wire [NUM_SOURCES-1:0] grant;
  wire send;

  reg [WIDTH-1:0] selected_flit;

  reg [CREDIT_W-1:0] credit_reg;
  reg [CREDIT_W-1:0] credit_next;
  reg valid_reg;
  reg [WIDTH-1:0] flit_reg;

  integer source;

  hyl_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (s_valid),
      .advance(send),
      .grant  (grant)
  );

  assign send    = (credit_reg != {CREDIT_W{1'b0}}) && (|s_valid);
  assign s_ready = send ? grant : {NUM_SOURCES{1'b0}};
  assign m_valid = valid_reg;
  assign m_flit  = flit_reg;

  always @(*) begin
    selected_flit = {WIDTH{1'b0}};
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      if (grant[source]) begin
        selected_flit = selected_flit | s_flit[source*WIDTH+:WIDTH];
      end
    end
  end

  // Destination credits
  always @(*) begin
    credit_next = credit_reg;
    if (m_credit) begin
      credit_next = credit_next + 1'b1;
    end
    if (send) begin
      credit_next = credit_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= {CREDIT_W{1'b0}};
      valid_reg  <= 1'b0;
    end else begin
      credit_reg <= credit_next;
      valid_reg  <= send;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      flit_reg <= selected_flit;
    end
  end

endmodule
