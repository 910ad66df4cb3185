// Bound checker for hyl_fabric: every upstream flit reaches its slice once,
// unchanged and in order per agent and class, read data reaches its
// destination as sent, a match needs two data credits, and a line waits for
// its match no longer than the specification's bound
`include "hyl_defs.vh"

// The checker reads single fields of wide buses
/* verilator lint_off UNUSEDSIGNAL */

module hyl_fabric_fv_chk #(
    parameter REQ_DEPTH = 2,
    parameter URSP_DEPTH = 2,
    parameter SRSP_DEPTH = 2,
    parameter UDAT_DEPTH = 2,
    parameter DDAT_LATENCY = 2
) (
    input logic clk,
    input logic rst,

    input logic [            `HYL_NUM_AGENTS-1:0] s_req_valid,
    input logic [ `HYL_NUM_AGENTS*`HYL_REQ_W-1:0] s_req_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] s_ursp_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_URSP_W-1:0] s_ursp_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] s_srsp_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_SRSP_W-1:0] s_srsp_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] s_udat_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_UDAT_W-1:0] s_udat_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] m_ddat_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_DDAT_W-1:0] m_ddat_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] m_ddat_credit,

    input logic [`HYL_NUM_SLICES-1:0] m_req_valid,
    input logic [`HYL_NUM_SLICES-1:0] m_req_ready,
    input logic [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_REQ_W)-1:0] m_req_flit,
    input logic [`HYL_NUM_SLICES-1:0] m_ursp_valid,
    input logic [`HYL_NUM_SLICES-1:0] m_ursp_ready,
    input logic [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_URSP_W)-1:0] m_ursp_flit,
    input logic [`HYL_NUM_SLICES-1:0] m_srsp_valid,
    input logic [`HYL_NUM_SLICES-1:0] m_srsp_ready,
    input logic [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_SRSP_W)-1:0] m_srsp_flit,
    input logic [`HYL_NUM_SLICES-1:0] m_udat_valid,
    input logic [`HYL_NUM_SLICES-1:0] m_udat_ready,
    input logic [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_UDAT_W)-1:0] m_udat_flit,
    input logic [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] s_ddat_req,
    input logic [`HYL_NUM_SLICES-1:0] s_ddat_go,
    input logic [`HYL_NUM_SLICES*`HYL_AGENT_W-1:0] s_ddat_go_agent,
    input logic [`HYL_NUM_SLICES-1:0] s_ddat_valid,
    input logic [`HYL_NUM_SLICES*`HYL_DDAT_W-1:0] s_ddat_flit
);

  localparam int NA = `HYL_NUM_AGENTS;
  localparam int NS = `HYL_NUM_SLICES;
  localparam int AW = `HYL_AGENT_W;
  localparam int CLASSES = 4;
  localparam int MAX_W = `HYL_UDAT_W;

  // Longest wait for the read-data go, in cycles from the first request. The
  // line is taken by its grant two cycles before the go.
  localparam int WAIT_BOUND = 2 * NA + 2;

  typedef logic [MAX_W-1:0] flit_t;

  function automatic int width_of(int class_index);
    case (class_index)
      0: return `HYL_REQ_W;
      1: return `HYL_URSP_W;
      2: return `HYL_SRSP_W;
      default: return `HYL_UDAT_W;
    endcase
  endfunction

  function automatic int depth_of(int class_index);
    case (class_index)
      0: return REQ_DEPTH;
      1: return URSP_DEPTH;
      2: return SRSP_DEPTH;
      default: return UDAT_DEPTH;
    endcase
  endfunction

  // Slice of a flit, from the specification
  function automatic logic [2:0] hash_of(logic [`HYL_LINE_W-1:0] line);
    logic [2:0] slice = '0;
    for (int i = 0; i < `HYL_LINE_W; i++) slice[i%3] ^= line[i];
    return slice;
  endfunction

  function automatic int slice_of(int class_index, flit_t flit);
    case (class_index)
      0: return int'(hash_of(flit[`HYL_REQ_LINE]));
      1: return flit[1] ? int'(flit[`HYL_URSP_SLICE]) : int'(hash_of(flit[`HYL_URSP_LINE]));
      2: return int'(flit[`HYL_SRSP_SLICE]);
      default: return int'(flit[`HYL_UDAT_SLICE]);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Upstream: one reference queue per class, agent and slice

  generate
    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      localparam int W = width_of(c);

      logic [NA-1:0] up_valid;
      logic [NA*W-1:0] up_flit;
      logic [NS-1:0] out_take;
      logic [NS*(AW+W)-1:0] out_flit;

      if (c == 0) begin : g_req
        assign up_valid = s_req_valid;
        assign up_flit  = s_req_flit;
        assign out_take = m_req_valid & m_req_ready;
        assign out_flit = m_req_flit;
      end else if (c == 1) begin : g_ursp
        assign up_valid = s_ursp_valid;
        assign up_flit  = s_ursp_flit;
        assign out_take = m_ursp_valid & m_ursp_ready;
        assign out_flit = m_ursp_flit;
      end else if (c == 2) begin : g_srsp
        assign up_valid = s_srsp_valid;
        assign up_flit  = s_srsp_flit;
        assign out_take = m_srsp_valid & m_srsp_ready;
        assign out_flit = m_srsp_flit;
      end else begin : g_udat
        assign up_valid = s_udat_valid;
        assign up_flit  = s_udat_flit;
        assign out_take = m_udat_valid & m_udat_ready;
        assign out_flit = m_udat_flit;
      end

      flit_t sent[NA][NS][$];

      // Head and fill of each queue, kept in registers and refreshed only for
      // the queues that moved
      logic [NS-1:0] head_valid[NA];
      flit_t head_flit[NA][NS];
      logic [NA-1:0] too_many[NS];

      always_ff @(posedge clk) begin
        automatic int pushed_to[NA];
        if (rst) begin
          for (int a = 0; a < NA; a++) begin
            for (int s = 0; s < NS; s++) sent[a][s].delete();
            head_valid[a] <= '0;
          end
          for (int s = 0; s < NS; s++) too_many[s] <= '0;
        end else begin
          for (int s = 0; s < NS; s++) begin
            if (out_take[s]) begin
              automatic int source = int'(out_flit[s*(AW+W)+W+:AW]);
              if (source < NA && sent[source][s].size() > 0) void'(sent[source][s].pop_front());
            end
          end
          for (int a = 0; a < NA; a++) begin
            if (up_valid[a]) begin
              automatic flit_t flit = flit_t'(up_flit[a*W+:W]);
              pushed_to[a] = slice_of(c, flit);
              sent[a][pushed_to[a]].push_back(flit);
            end
          end

          for (int s = 0; s < NS; s++) begin
            automatic int source = int'(out_flit[s*(AW+W)+W+:AW]);
            if (out_take[s] && source < NA) begin
              head_valid[source][s] <= sent[source][s].size() > 0;
              head_flit[source][s] <= (sent[source][s].size() > 0) ? sent[source][s][0] : '0;
              too_many[s][source] <= sent[source][s].size() > depth_of(c) + 1;
            end
          end
          for (int a = 0; a < NA; a++) begin
            if (up_valid[a]) begin
              head_valid[a][pushed_to[a]] <= 1'b1;
              head_flit[a][pushed_to[a]] <= sent[a][pushed_to[a]][0];
              too_many[pushed_to[a]][a] <= sent[a][pushed_to[a]].size() > depth_of(c) + 1;
            end
          end
        end
      end

      for (genvar s = 0; s < NS; s++) begin : g_slice
        wire [AW-1:0] source = out_flit[s*(AW+W)+W+:AW];
        wire [W-1:0] flit = out_flit[s*(AW+W)+:W];

        // The agent's queue and the slice input register
        a_in_flight_bound :
        assert property (@(posedge clk) disable iff (rst) too_many[s] == '0)
        else
          $error("fabric: class %0d, agents %b over their depth at slice %0d", c, too_many[s], s);

        a_delivered_in_order :
        assert property (@(posedge clk) disable iff (rst)
            out_take[s] |-> source < NA && head_valid[source][s] &&
            flit == head_flit[source][s][W-1:0])
        else
          $error(
              "fabric: class %0d flit from agent %0d at slice %0d is not the next one sent",
              c,
              source,
              s
          );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read data: two credits per match, and each beat exactly as its slice sent it

  longint unsigned cycle;

  always_ff @(posedge clk) cycle <= cycle + 1;

  logic [`HYL_DDAT_W-1:0] ddat_before[NS];
  logic [NS-1:0] go_history[DDAT_LATENCY+2];
  logic [AW-1:0] agent_history[DDAT_LATENCY+2][NS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NS; s++) ddat_before[s] <= s_ddat_flit[s*`HYL_DDAT_W+:`HYL_DDAT_W];
    if (rst) begin
      for (int j = 0; j < DDAT_LATENCY + 2; j++) go_history[j] <= '0;
    end else begin
      go_history[0] <= s_ddat_go;
      for (int j = 1; j < DDAT_LATENCY + 2; j++) go_history[j] <= go_history[j-1];
    end
    for (int s = 0; s < NS; s++) begin
      agent_history[0][s] <= s_ddat_go_agent[s*AW+:AW];
      for (int j = 1; j < DDAT_LATENCY + 2; j++) agent_history[j][s] <= agent_history[j-1][s];
    end
  end

  generate
    for (genvar d = 0; d < NA; d++) begin : g_dest
      int credits;
      logic [NS-1:0] matched;
      logic [NS-1:0] beat_from;
      logic [`HYL_DDAT_W-1:0] expected_beat;

      always_comb begin
        expected_beat = '0;
        for (int s = 0; s < NS; s++) begin
          matched[s] = s_ddat_go[s] && (s_ddat_go_agent[s*AW+:AW] == d);
          beat_from[s] = (go_history[DDAT_LATENCY][s] && agent_history[DDAT_LATENCY][s] == d) ||
              (go_history[DDAT_LATENCY+1][s] && agent_history[DDAT_LATENCY+1][s] == d);
          if (beat_from[s]) expected_beat = ddat_before[s];
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          credits <= 0;
        end else begin
          credits <= credits + int'(m_ddat_credit[d]) - 2 * $countones(matched);
        end
      end

      a_two_credits :
      assert property (@(posedge clk) disable iff (rst) (|matched) |-> credits >= 2)
      else $error("fabric: agent %0d matched with %0d data credits", d, $sampled(credits));

      // A wait counts only while the destination will have two credits in
      // the match in the next cycle, after the line its go takes now
      wire short = credits - 2 * int'(|matched) + int'(m_ddat_credit[d]) < 2;

      // Each wait is kept as the cycle it started in, and the bound is checked
      // on the oldest wait, so the work is done only when a wait starts or ends
      bit [NS-1:0] waiting;
      longint unsigned since[NS];
      longint unsigned oldest;

      always_ff @(posedge clk) begin
        automatic bit [NS-1:0] counting = '0;
        if (!short) begin
          for (int s = 0; s < NS; s++) counting[s] = s_ddat_req[s*NA+d] && !matched[s];
        end
        if (rst) begin
          waiting <= '0;
        end else if (counting != waiting) begin
          automatic longint unsigned first = cycle;
          for (int s = 0; s < NS; s++) begin
            if (counting[s]) begin
              automatic longint unsigned start = waiting[s] ? since[s] : cycle;
              since[s] <= start;
              if (cycle - start > cycle - first) first = start;
            end
          end
          waiting <= counting;
          oldest  <= first;
        end
      end

      a_matched_in_time :
      assert property (@(posedge clk) disable iff (rst)
          waiting != '0 |-> cycle - oldest <= WAIT_BOUND)
      else
        $error(
            "fabric: slices %b waited up to %0d cycles for agent %0d",
            $sampled(waiting),
            $sampled(cycle - oldest),
            d
        );

      a_beat_intact :
      assert property (@(posedge clk) disable iff (rst) m_ddat_valid[d] |-> $onehot(
          beat_from
      ) && m_ddat_flit[d*`HYL_DDAT_W+:`HYL_DDAT_W] == expected_beat)
      else $error("fabric: read data beat to agent %0d is not the one its slice sent", d);
    end
  endgenerate

endmodule

bind hyl_fabric hyl_fabric_fv_chk #(
    .REQ_DEPTH   (REQ_DEPTH),
    .URSP_DEPTH  (URSP_DEPTH),
    .SRSP_DEPTH  (SRSP_DEPTH),
    .UDAT_DEPTH  (UDAT_DEPTH),
    .DDAT_LATENCY(DDAT_LATENCY)
) u_hyl_fabric_fv_chk (
    .clk            (clk),
    .rst            (rst),
    .s_req_valid    (s_req_valid),
    .s_req_flit     (s_req_flit),
    .s_ursp_valid   (s_ursp_valid),
    .s_ursp_flit    (s_ursp_flit),
    .s_srsp_valid   (s_srsp_valid),
    .s_srsp_flit    (s_srsp_flit),
    .s_udat_valid   (s_udat_valid),
    .s_udat_flit    (s_udat_flit),
    .m_ddat_valid   (m_ddat_valid),
    .m_ddat_flit    (m_ddat_flit),
    .m_ddat_credit  (m_ddat_credit),
    .m_req_valid    (m_req_valid),
    .m_req_ready    (m_req_ready),
    .m_req_flit     (m_req_flit),
    .m_ursp_valid   (m_ursp_valid),
    .m_ursp_ready   (m_ursp_ready),
    .m_ursp_flit    (m_ursp_flit),
    .m_srsp_valid   (m_srsp_valid),
    .m_srsp_ready   (m_srsp_ready),
    .m_srsp_flit    (m_srsp_flit),
    .m_udat_valid   (m_udat_valid),
    .m_udat_ready   (m_udat_ready),
    .m_udat_flit    (m_udat_flit),
    .s_ddat_req     (s_ddat_req),
    .s_ddat_go      (s_ddat_go),
    .s_ddat_go_agent(s_ddat_go_agent),
    .s_ddat_valid   (s_ddat_valid),
    .s_ddat_flit    (s_ddat_flit)
);
