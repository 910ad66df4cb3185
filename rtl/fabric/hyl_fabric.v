`include "hyl_defs.vh"

// Fabric between the nine agents (cores 0-7, I/O bridge 8) and the eight
// slices. Upstream, every agent has one credited ingress queue per class and
// every slice one round-robin arbiter per class, so no class waits on another.
// Downstream, snoops and responses are arbitrated per destination against its
// credits, and read data goes through an iSLIP match and a steered crossbar.
module hyl_fabric #(
    parameter REQ_DEPTH = 2,
    parameter URSP_DEPTH = 2,
    parameter SRSP_DEPTH = 2,
    parameter UDAT_DEPTH = 2,
    parameter DOWN_CREDIT_W = 6,
    parameter DDAT_LATENCY = 2
) (
    input wire clk,
    input wire rst,
    input wire [`HYL_NUM_SLICES-1:0] slice_init_done,

    // Agent side
    input  wire [            `HYL_NUM_AGENTS-1:0] s_req_valid,
    input  wire [ `HYL_NUM_AGENTS*`HYL_REQ_W-1:0] s_req_flit,
    output wire [            `HYL_NUM_AGENTS-1:0] s_req_credit,
    input  wire [            `HYL_NUM_AGENTS-1:0] s_ursp_valid,
    input  wire [`HYL_NUM_AGENTS*`HYL_URSP_W-1:0] s_ursp_flit,
    output wire [            `HYL_NUM_AGENTS-1:0] s_ursp_credit,
    input  wire [            `HYL_NUM_AGENTS-1:0] s_srsp_valid,
    input  wire [`HYL_NUM_AGENTS*`HYL_SRSP_W-1:0] s_srsp_flit,
    output wire [            `HYL_NUM_AGENTS-1:0] s_srsp_credit,
    input  wire [            `HYL_NUM_AGENTS-1:0] s_udat_valid,
    input  wire [`HYL_NUM_AGENTS*`HYL_UDAT_W-1:0] s_udat_flit,
    output wire [            `HYL_NUM_AGENTS-1:0] s_udat_credit,
    output wire [             `HYL_NUM_CORES-1:0] m_snp_valid,
    output wire [  `HYL_NUM_CORES*`HYL_SNP_W-1:0] m_snp_flit,
    input  wire [             `HYL_NUM_CORES-1:0] m_snp_credit,
    output wire [            `HYL_NUM_AGENTS-1:0] m_drsp_valid,
    output wire [`HYL_NUM_AGENTS*`HYL_DRSP_W-1:0] m_drsp_flit,
    input  wire [            `HYL_NUM_AGENTS-1:0] m_drsp_credit,
    output wire [            `HYL_NUM_AGENTS-1:0] m_ddat_valid,
    output wire [`HYL_NUM_AGENTS*`HYL_DDAT_W-1:0] m_ddat_flit,
    input  wire [            `HYL_NUM_AGENTS-1:0] m_ddat_credit,

    // Slice side
    output wire [`HYL_NUM_SLICES-1:0] m_req_valid,
    input wire [`HYL_NUM_SLICES-1:0] m_req_ready,
    output wire [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_REQ_W)-1:0] m_req_flit,
    output wire [`HYL_NUM_SLICES-1:0] m_ursp_valid,
    input wire [`HYL_NUM_SLICES-1:0] m_ursp_ready,
    output wire [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_URSP_W)-1:0] m_ursp_flit,
    output wire [`HYL_NUM_SLICES-1:0] m_srsp_valid,
    input wire [`HYL_NUM_SLICES-1:0] m_srsp_ready,
    output wire [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_SRSP_W)-1:0] m_srsp_flit,
    output wire [`HYL_NUM_SLICES-1:0] m_udat_valid,
    input wire [`HYL_NUM_SLICES-1:0] m_udat_ready,
    output wire [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_UDAT_W)-1:0] m_udat_flit,
    input wire [`HYL_NUM_SLICES-1:0] s_snp_valid,
    output wire [`HYL_NUM_SLICES-1:0] s_snp_ready,
    input wire [`HYL_NUM_SLICES*(`HYL_CORE_W+`HYL_SNP_W)-1:0] s_snp_flit,
    input wire [`HYL_NUM_SLICES-1:0] s_drsp_valid,
    output wire [`HYL_NUM_SLICES-1:0] s_drsp_ready,
    input wire [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_DRSP_W)-1:0] s_drsp_flit,
    input wire [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] s_ddat_req,
    output wire [`HYL_NUM_SLICES-1:0] s_ddat_go,
    output wire [`HYL_NUM_SLICES*`HYL_AGENT_W-1:0] s_ddat_go_agent,
    input wire [`HYL_NUM_SLICES-1:0] s_ddat_valid,
    input wire [`HYL_NUM_SLICES*`HYL_DDAT_W-1:0] s_ddat_flit
);

  localparam NA = `HYL_NUM_AGENTS;
  localparam NS = `HYL_NUM_SLICES;
  localparam NC = `HYL_NUM_CORES;
  localparam SW = `HYL_SLICE_W;
  localparam SNP_IN_W = `HYL_CORE_W + `HYL_SNP_W;
  localparam DRSP_IN_W = `HYL_AGENT_W + `HYL_DRSP_W;

  // Ingress queue heads, flattened over agents
  wire [NA-1:0] req_head_valid;
  wire [NA*SW-1:0] req_head_slice;
  wire [NA*`HYL_REQ_W-1:0] req_head_flit;
  wire [NA-1:0] req_pop;
  wire [NA-1:0] ursp_head_valid;
  wire [NA*SW-1:0] ursp_head_slice;
  wire [NA*`HYL_URSP_W-1:0] ursp_head_flit;
  wire [NA-1:0] ursp_pop;
  wire [NA-1:0] srsp_head_valid;
  wire [NA*SW-1:0] srsp_head_slice;
  wire [NA*`HYL_SRSP_W-1:0] srsp_head_flit;
  wire [NA-1:0] srsp_pop;
  wire [NA-1:0] udat_head_valid;
  wire [NA*SW-1:0] udat_head_slice;
  wire [NA*`HYL_UDAT_W-1:0] udat_head_flit;
  wire [NA-1:0] udat_pop;

  // Slice arbiter grants, slice s in bits [s*NA +: NA]
  wire [NS*NA-1:0] req_take;
  wire [NS*NA-1:0] ursp_take;
  wire [NS*NA-1:0] srsp_take;
  wire [NS*NA-1:0] udat_take;

  // Downstream grants, destination d in bits [d*NS +: NS]
  wire [NC*NS-1:0] snp_take;
  wire [NA*NS-1:0] drsp_take;

  reg init_done_reg;
  wire init_go = (&slice_init_done) && !init_done_reg;

  genvar a;
  genvar s;
  genvar d;

  // Credits go out only after every slice has cleared its arrays
  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else if (init_go) begin
      init_done_reg <= 1'b1;
    end
  end

  // Agent ingress
  generate
    for (a = 0; a < NA; a = a + 1) begin : g_agent
      wire [`HYL_REQ_W-1:0] req_flit = s_req_flit[a*`HYL_REQ_W+:`HYL_REQ_W];
      wire [`HYL_URSP_W-1:0] ursp_flit = s_ursp_flit[a*`HYL_URSP_W+:`HYL_URSP_W];
      wire [`HYL_SRSP_W-1:0] srsp_flit = s_srsp_flit[a*`HYL_SRSP_W+:`HYL_SRSP_W];
      wire [`HYL_UDAT_W-1:0] udat_flit = s_udat_flit[a*`HYL_UDAT_W+:`HYL_UDAT_W];
      wire [`HYL_LINE_W-1:0] req_line = req_flit[`HYL_REQ_LINE];
      wire [`HYL_LINE_W-1:0] ursp_line = ursp_flit[`HYL_URSP_LINE];
      wire [`HYL_URSP_OP_W-1:0] ursp_op = ursp_flit[`HYL_URSP_OP];

      // IoCommit and IoCancel name their slice, evictions go by the hash
      wire ursp_by_field = (ursp_op == `HYL_URSP_IO_COMMIT) || (ursp_op == `HYL_URSP_IO_CANCEL);
      wire [SW-1:0] req_slice = `HYL_SLICE_OF(req_line);
      wire [SW-1:0] ursp_slice = ursp_by_field ? ursp_flit[`HYL_URSP_SLICE] :
          `HYL_SLICE_OF(ursp_line);

      reg [NS-1:0] req_take_any;
      reg [NS-1:0] ursp_take_any;
      reg [NS-1:0] srsp_take_any;
      reg [NS-1:0] udat_take_any;

      integer slice;

      always @(*) begin
        for (slice = 0; slice < NS; slice = slice + 1) begin
          req_take_any[slice]  = req_take[slice*NA+a];
          ursp_take_any[slice] = ursp_take[slice*NA+a];
          srsp_take_any[slice] = srsp_take[slice*NA+a];
          udat_take_any[slice] = udat_take[slice*NA+a];
        end
      end

      assign req_pop[a]  = |req_take_any;
      assign ursp_pop[a] = |ursp_take_any;
      assign srsp_pop[a] = |srsp_take_any;
      assign udat_pop[a] = |udat_take_any;

      hyl_fabric_ingress #(
          .DEPTH(REQ_DEPTH),
          .WIDTH(`HYL_REQ_W)
      ) u_req_ingress (
          .clk     (clk),
          .rst     (rst),
          .init_go (init_go),
          .s_valid (s_req_valid[a]),
          .s_slice (req_slice),
          .s_flit  (req_flit),
          .s_credit(s_req_credit[a]),
          .m_valid (req_head_valid[a]),
          .m_ready (req_pop[a]),
          .m_slice (req_head_slice[a*SW+:SW]),
          .m_flit  (req_head_flit[a*`HYL_REQ_W+:`HYL_REQ_W])
      );

      hyl_fabric_ingress #(
          .DEPTH(URSP_DEPTH),
          .WIDTH(`HYL_URSP_W)
      ) u_ursp_ingress (
          .clk     (clk),
          .rst     (rst),
          .init_go (init_go),
          .s_valid (s_ursp_valid[a]),
          .s_slice (ursp_slice),
          .s_flit  (ursp_flit),
          .s_credit(s_ursp_credit[a]),
          .m_valid (ursp_head_valid[a]),
          .m_ready (ursp_pop[a]),
          .m_slice (ursp_head_slice[a*SW+:SW]),
          .m_flit  (ursp_head_flit[a*`HYL_URSP_W+:`HYL_URSP_W])
      );

      hyl_fabric_ingress #(
          .DEPTH(SRSP_DEPTH),
          .WIDTH(`HYL_SRSP_W)
      ) u_srsp_ingress (
          .clk     (clk),
          .rst     (rst),
          .init_go (init_go),
          .s_valid (s_srsp_valid[a]),
          .s_slice (srsp_flit[`HYL_SRSP_SLICE]),
          .s_flit  (srsp_flit),
          .s_credit(s_srsp_credit[a]),
          .m_valid (srsp_head_valid[a]),
          .m_ready (srsp_pop[a]),
          .m_slice (srsp_head_slice[a*SW+:SW]),
          .m_flit  (srsp_head_flit[a*`HYL_SRSP_W+:`HYL_SRSP_W])
      );

      hyl_fabric_ingress #(
          .DEPTH(UDAT_DEPTH),
          .WIDTH(`HYL_UDAT_W)
      ) u_udat_ingress (
          .clk     (clk),
          .rst     (rst),
          .init_go (init_go),
          .s_valid (s_udat_valid[a]),
          .s_slice (udat_flit[`HYL_UDAT_SLICE]),
          .s_flit  (udat_flit),
          .s_credit(s_udat_credit[a]),
          .m_valid (udat_head_valid[a]),
          .m_ready (udat_pop[a]),
          .m_slice (udat_head_slice[a*SW+:SW]),
          .m_flit  (udat_head_flit[a*`HYL_UDAT_W+:`HYL_UDAT_W])
      );
    end
  endgenerate

  // Slice inputs, one arbiter per class
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slice
      wire [NA-1:0] req_for_slice;
      wire [NA-1:0] ursp_for_slice;
      wire [NA-1:0] srsp_for_slice;
      wire [NA-1:0] udat_for_slice;

      for (a = 0; a < NA; a = a + 1) begin : g_source
        assign req_for_slice[a]  = req_head_valid[a] && (req_head_slice[a*SW+:SW] == s);
        assign ursp_for_slice[a] = ursp_head_valid[a] && (ursp_head_slice[a*SW+:SW] == s);
        assign srsp_for_slice[a] = srsp_head_valid[a] && (srsp_head_slice[a*SW+:SW] == s);
        assign udat_for_slice[a] = udat_head_valid[a] && (udat_head_slice[a*SW+:SW] == s);
      end

      hyl_fabric_up #(
          .WIDTH(`HYL_REQ_W)
      ) u_req_up (
          .clk    (clk),
          .rst    (rst),
          .s_valid(req_for_slice),
          .s_ready(req_take[s*NA+:NA]),
          .s_flit (req_head_flit),
          .m_valid(m_req_valid[s]),
          .m_ready(m_req_ready[s]),
          .m_flit (m_req_flit[s*(`HYL_AGENT_W+`HYL_REQ_W)+:(`HYL_AGENT_W+`HYL_REQ_W)])
      );

      hyl_fabric_up #(
          .WIDTH(`HYL_URSP_W)
      ) u_ursp_up (
          .clk    (clk),
          .rst    (rst),
          .s_valid(ursp_for_slice),
          .s_ready(ursp_take[s*NA+:NA]),
          .s_flit (ursp_head_flit),
          .m_valid(m_ursp_valid[s]),
          .m_ready(m_ursp_ready[s]),
          .m_flit (m_ursp_flit[s*(`HYL_AGENT_W+`HYL_URSP_W)+:(`HYL_AGENT_W+`HYL_URSP_W)])
      );

      hyl_fabric_up #(
          .WIDTH(`HYL_SRSP_W)
      ) u_srsp_up (
          .clk    (clk),
          .rst    (rst),
          .s_valid(srsp_for_slice),
          .s_ready(srsp_take[s*NA+:NA]),
          .s_flit (srsp_head_flit),
          .m_valid(m_srsp_valid[s]),
          .m_ready(m_srsp_ready[s]),
          .m_flit (m_srsp_flit[s*(`HYL_AGENT_W+`HYL_SRSP_W)+:(`HYL_AGENT_W+`HYL_SRSP_W)])
      );

      hyl_fabric_up #(
          .WIDTH(`HYL_UDAT_W)
      ) u_udat_up (
          .clk    (clk),
          .rst    (rst),
          .s_valid(udat_for_slice),
          .s_ready(udat_take[s*NA+:NA]),
          .s_flit (udat_head_flit),
          .m_valid(m_udat_valid[s]),
          .m_ready(m_udat_ready[s]),
          .m_flit (m_udat_flit[s*(`HYL_AGENT_W+`HYL_UDAT_W)+:(`HYL_AGENT_W+`HYL_UDAT_W)])
      );

      reg [NC-1:0] snp_take_any;
      reg [NA-1:0] drsp_take_any;

      integer dest;

      always @(*) begin
        for (dest = 0; dest < NC; dest = dest + 1) begin
          snp_take_any[dest] = snp_take[dest*NS+s];
        end
        for (dest = 0; dest < NA; dest = dest + 1) begin
          drsp_take_any[dest] = drsp_take[dest*NS+s];
        end
      end

      assign s_snp_ready[s]  = |snp_take_any;
      assign s_drsp_ready[s] = |drsp_take_any;
    end
  endgenerate

  // Snoops, per core
  generate
    for (d = 0; d < NC; d = d + 1) begin : g_snp_dest
      wire [NS-1:0] snp_for_dest;
      wire [NS*`HYL_SNP_W-1:0] snp_flits;

      for (s = 0; s < NS; s = s + 1) begin : g_source
        wire [SNP_IN_W-1:0] flit = s_snp_flit[s*SNP_IN_W+:SNP_IN_W];

        assign snp_for_dest[s] = s_snp_valid[s] && (flit[SNP_IN_W-1-:`HYL_CORE_W] == d);
        assign snp_flits[s*`HYL_SNP_W+:`HYL_SNP_W] = flit[`HYL_SNP_W-1:0];
      end

      hyl_fabric_down #(
          .NUM_SOURCES(NS),
          .WIDTH      (`HYL_SNP_W),
          .CREDIT_W   (DOWN_CREDIT_W)
      ) u_snp_down (
          .clk     (clk),
          .rst     (rst),
          .s_valid (snp_for_dest),
          .s_ready (snp_take[d*NS+:NS]),
          .s_flit  (snp_flits),
          .m_valid (m_snp_valid[d]),
          .m_flit  (m_snp_flit[d*`HYL_SNP_W+:`HYL_SNP_W]),
          .m_credit(m_snp_credit[d])
      );
    end
  endgenerate

  // Responses, per agent
  generate
    for (d = 0; d < NA; d = d + 1) begin : g_drsp_dest
      wire [NS-1:0] drsp_for_dest;
      wire [NS*`HYL_DRSP_W-1:0] drsp_flits;

      for (s = 0; s < NS; s = s + 1) begin : g_source
        wire [DRSP_IN_W-1:0] flit = s_drsp_flit[s*DRSP_IN_W+:DRSP_IN_W];

        assign drsp_for_dest[s] = s_drsp_valid[s] && (flit[DRSP_IN_W-1-:`HYL_AGENT_W] == d);
        assign drsp_flits[s*`HYL_DRSP_W+:`HYL_DRSP_W] = flit[`HYL_DRSP_W-1:0];
      end

      hyl_fabric_down #(
          .NUM_SOURCES(NS),
          .WIDTH      (`HYL_DRSP_W),
          .CREDIT_W   (DOWN_CREDIT_W)
      ) u_drsp_down (
          .clk     (clk),
          .rst     (rst),
          .s_valid (drsp_for_dest),
          .s_ready (drsp_take[d*NS+:NS]),
          .s_flit  (drsp_flits),
          .m_valid (m_drsp_valid[d]),
          .m_flit  (m_drsp_flit[d*`HYL_DRSP_W+:`HYL_DRSP_W]),
          .m_credit(m_drsp_credit[d])
      );
    end
  endgenerate

  // Read data
  hyl_fabric_match #(
      .CREDIT_W(DOWN_CREDIT_W)
  ) u_match (
      .clk            (clk),
      .rst            (rst),
      .s_ddat_req     (s_ddat_req),
      .s_ddat_go      (s_ddat_go),
      .s_ddat_go_agent(s_ddat_go_agent),
      .m_ddat_credit  (m_ddat_credit)
  );

  hyl_fabric_ddat #(
      .LATENCY(DDAT_LATENCY)
  ) u_ddat (
      .clk         (clk),
      .rst         (rst),
      .go          (s_ddat_go),
      .go_agent    (s_ddat_go_agent),
      .s_ddat_valid(s_ddat_valid),
      .s_ddat_flit (s_ddat_flit),
      .m_ddat_valid(m_ddat_valid),
      .m_ddat_flit (m_ddat_flit)
  );

endmodule
