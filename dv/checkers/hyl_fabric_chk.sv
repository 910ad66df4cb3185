// Bound checker for hyl_fabric
`include "hyl_defs.vh"

// The checker reads single fields of wide buses
/* verilator lint_off UNUSEDSIGNAL */

module hyl_fabric_chk #(
    parameter REQ_DEPTH = 2,
    parameter URSP_DEPTH = 2,
    parameter SRSP_DEPTH = 2,
    parameter UDAT_DEPTH = 2,
    parameter DOWN_CREDIT_W = 6,
    parameter DDAT_LATENCY = 2
) (
    input logic clk,
    input logic rst,
    input logic [`HYL_NUM_SLICES-1:0] slice_init_done,

    input logic [`HYL_NUM_AGENTS-1:0] s_req_valid,
    input logic [`HYL_NUM_AGENTS-1:0] s_req_credit,
    input logic [`HYL_NUM_AGENTS-1:0] s_ursp_valid,
    input logic [`HYL_NUM_AGENTS-1:0] s_ursp_credit,
    input logic [`HYL_NUM_AGENTS-1:0] s_srsp_valid,
    input logic [`HYL_NUM_AGENTS-1:0] s_srsp_credit,
    input logic [`HYL_NUM_AGENTS-1:0] s_udat_valid,
    input logic [`HYL_NUM_AGENTS-1:0] s_udat_credit,
    input logic [`HYL_NUM_CORES-1:0] m_snp_valid,
    input logic [`HYL_NUM_CORES-1:0] m_snp_credit,
    input logic [`HYL_NUM_AGENTS-1:0] m_drsp_valid,
    input logic [`HYL_NUM_AGENTS-1:0] m_drsp_credit,
    input logic [`HYL_NUM_AGENTS-1:0] m_ddat_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_DDAT_W-1:0] m_ddat_flit,
    input logic [`HYL_NUM_AGENTS-1:0] m_ddat_credit,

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
    input logic [`HYL_NUM_SLICES-1:0] s_snp_valid,
    input logic [`HYL_NUM_SLICES*(`HYL_CORE_W+`HYL_SNP_W)-1:0] s_snp_flit,
    input logic [`HYL_NUM_SLICES-1:0] s_drsp_valid,
    input logic [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_DRSP_W)-1:0] s_drsp_flit,
    input logic [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] s_ddat_req,
    input logic [`HYL_NUM_SLICES-1:0] s_ddat_go,
    input logic [`HYL_NUM_SLICES*`HYL_AGENT_W-1:0] s_ddat_go_agent,
    input logic [`HYL_NUM_SLICES-1:0] s_ddat_valid,

    // Ingress queue heads inside the fabric
    input logic [`HYL_NUM_AGENTS-1:0] req_head_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_SLICE_W-1:0] req_head_slice,
    input logic [`HYL_NUM_AGENTS-1:0] ursp_head_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_SLICE_W-1:0] ursp_head_slice,
    input logic [`HYL_NUM_AGENTS-1:0] srsp_head_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_SLICE_W-1:0] srsp_head_slice,
    input logic [`HYL_NUM_AGENTS-1:0] udat_head_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_SLICE_W-1:0] udat_head_slice,

    // Top-priority diagonal and registered grants of the read-data match
    input logic [`HYL_NUM_AGENTS-1:0] ddat_diagonal,
    input logic [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] ddat_grant,
    input logic [`HYL_NUM_AGENTS*DOWN_CREDIT_W-1:0] ddat_credit_count
);

  localparam NA = `HYL_NUM_AGENTS;
  localparam NS = `HYL_NUM_SLICES;
  localparam NC = `HYL_NUM_CORES;
  localparam SW = `HYL_SLICE_W;
  localparam int CLASSES = 4;
  localparam int DOWN_CREDIT_MAX = (1 << DOWN_CREDIT_W) - 1;

  // Beats of a line on the data link, from the flit's data field
  logic [`HYL_DDAT_DATA] ddat_data_field;
  localparam int LINK_LINE_BEATS = `HYL_LINE_BITS / $bits(ddat_data_field);

  // The match takes one credit per beat, by the constant it is built with
  initial begin
    a_line_beats :
    assert (`HYL_LINE_BEATS == LINK_LINE_BEATS)
    else
      $fatal(
          1,
          "fabric: %0d beats per line assumed, the link carries %0d",
          `HYL_LINE_BEATS,
          LINK_LINE_BEATS
      );
  end

  function automatic int depth_of(int class_index);
    case (class_index)
      0: return REQ_DEPTH;
      1: return URSP_DEPTH;
      2: return SRSP_DEPTH;
      default: return UDAT_DEPTH;
    endcase
  endfunction

  logic [NA-1:0] up_valid[CLASSES];
  logic [NA-1:0] up_credit[CLASSES];
  logic [NA-1:0] head_valid[CLASSES];
  logic [NA*SW-1:0] head_slice[CLASSES];
  logic [NS-1:0] out_valid[CLASSES];
  logic [NS-1:0] out_ready[CLASSES];

  assign up_valid[0]   = s_req_valid;
  assign up_valid[1]   = s_ursp_valid;
  assign up_valid[2]   = s_srsp_valid;
  assign up_valid[3]   = s_udat_valid;
  assign up_credit[0]  = s_req_credit;
  assign up_credit[1]  = s_ursp_credit;
  assign up_credit[2]  = s_srsp_credit;
  assign up_credit[3]  = s_udat_credit;
  assign head_valid[0] = req_head_valid;
  assign head_valid[1] = ursp_head_valid;
  assign head_valid[2] = srsp_head_valid;
  assign head_valid[3] = udat_head_valid;
  assign head_slice[0] = req_head_slice;
  assign head_slice[1] = ursp_head_slice;
  assign head_slice[2] = srsp_head_slice;
  assign head_slice[3] = udat_head_slice;
  assign out_valid[0]  = m_req_valid;
  assign out_valid[1]  = m_ursp_valid;
  assign out_valid[2]  = m_srsp_valid;
  assign out_valid[3]  = m_udat_valid;
  assign out_ready[0]  = m_req_ready;
  assign out_ready[1]  = m_ursp_ready;
  assign out_ready[2]  = m_srsp_ready;
  assign out_ready[3]  = m_udat_ready;

  // Initialization
  logic init_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_seen <= 1'b0;
    end else if (&slice_init_done) begin
      init_seen <= 1'b1;
    end
  end

  // Upstream credits as an agent sees them
  generate
    for (genvar c = 0; c < CLASSES; c++) begin : g_up_class
      for (genvar a = 0; a < NA; a++) begin : g_agent
        int agent_credits;

        always_ff @(posedge clk) begin
          if (rst) begin
            agent_credits <= 0;
          end else begin
            agent_credits <= agent_credits + int'(up_credit[c][a]) - int'(up_valid[c][a]);
          end
        end

        a_up_credit_not_negative :
        assert property (@(posedge clk) disable iff (rst) agent_credits >= 0)
        else $error("fabric: agent %0d class %0d sent without a credit", a, c);

        a_up_credit_within_depth :
        assert property (@(posedge clk) disable iff (rst) agent_credits <= depth_of(c))
        else
          $error(
              "fabric: agent %0d class %0d holds %0d credits, depth %0d",
              a,
              c,
              agent_credits,
              depth_of(
                  c
              )
          );

        a_up_credit_after_init :
        assert property (@(posedge clk) disable iff (rst) up_credit[c][a] |-> init_seen)
        else $error("fabric: agent %0d class %0d got a credit before init", a, c);
      end

      // A class moves whenever its slice input is free, whatever the others do
      for (genvar s = 0; s < NS; s++) begin : g_slice
        logic [NA-1:0] waiting;

        for (genvar a = 0; a < NA; a++) begin : g_source
          assign waiting[a] = head_valid[c][a] && (head_slice[c][a*SW+:SW] == s);
        end

        a_no_cross_class_blocking :
        assert property (@(posedge clk) disable iff (rst)
            (|waiting) && (!out_valid[c][s] || out_ready[c][s]) |=> out_valid[c][s])
        else $error("fabric: class %0d blocked at slice %0d", c, s);
      end
    end
  endgenerate

  // Routing at the slice inputs
  generate
    for (genvar s = 0; s < NS; s++) begin : g_route
      wire [`HYL_REQ_W-1:0] req = m_req_flit[s*(`HYL_AGENT_W+`HYL_REQ_W)+:`HYL_REQ_W];
      wire [`HYL_URSP_W-1:0] ursp = m_ursp_flit[s*(`HYL_AGENT_W+`HYL_URSP_W)+:`HYL_URSP_W];
      wire [`HYL_SRSP_W-1:0] srsp = m_srsp_flit[s*(`HYL_AGENT_W+`HYL_SRSP_W)+:`HYL_SRSP_W];
      wire [`HYL_UDAT_W-1:0] udat = m_udat_flit[s*(`HYL_AGENT_W+`HYL_UDAT_W)+:`HYL_UDAT_W];
      wire [`HYL_LINE_W-1:0] req_line = req[`HYL_REQ_LINE];
      wire [`HYL_LINE_W-1:0] ursp_line = ursp[`HYL_URSP_LINE];
      wire ursp_by_field = ursp[1];
      wire [SW-1:0] req_hash = `HYL_SLICE_OF(req_line);
      wire [SW-1:0] ursp_hash = `HYL_SLICE_OF(ursp_line);

      a_req_routed :
      assert property (@(posedge clk) disable iff (rst) m_req_valid[s] |-> req_hash == s)
      else $error("fabric: request for slice %0d delivered to slice %0d", req_hash, s);

      a_ursp_routed :
      assert property (@(posedge clk) disable iff (rst)
          m_ursp_valid[s] |-> (ursp_by_field ? ursp[`HYL_URSP_SLICE] : ursp_hash) == s)
      else $error("fabric: response delivered to the wrong slice %0d", s);

      a_srsp_routed :
      assert property (@(posedge clk) disable iff (rst)
          m_srsp_valid[s] |-> srsp[`HYL_SRSP_SLICE] == s)
      else $error("fabric: snoop response delivered to the wrong slice %0d", s);

      a_udat_routed :
      assert property (@(posedge clk) disable iff (rst)
          m_udat_valid[s] |-> udat[`HYL_UDAT_SLICE] == s)
      else $error("fabric: data delivered to the wrong slice %0d", s);

      a_source_agent :
      assert property (@(posedge clk) disable iff (rst)
          m_req_valid[s] |-> m_req_flit[s*(`HYL_AGENT_W+`HYL_REQ_W)+`HYL_REQ_W+:`HYL_AGENT_W] < NA)
      else $error("fabric: bad source agent at slice %0d", s);
    end
  endgenerate

  // Downstream credits as the destination sees them
  generate
    for (genvar d = 0; d < NA; d++) begin : g_down
      int drsp_credits;
      int ddat_credits;
      logic [NS-1:0] drsp_waiting;

      always_ff @(posedge clk) begin
        if (rst) begin
          drsp_credits <= 0;
          ddat_credits <= 0;
        end else begin
          drsp_credits <= drsp_credits + int'(m_drsp_credit[d]) - int'(m_drsp_valid[d]);
          ddat_credits <= ddat_credits + int'(m_ddat_credit[d]) - int'(m_ddat_valid[d]);
        end
      end

      for (genvar s = 0; s < NS; s++) begin : g_source
        assign drsp_waiting[s] = s_drsp_valid[s] &&
            (s_drsp_flit[s*(`HYL_AGENT_W+`HYL_DRSP_W)+`HYL_DRSP_W+:`HYL_AGENT_W] == d);
      end

      a_drsp_credit_range :
      assert property (@(posedge clk) disable iff (rst)
          drsp_credits >= 0 && drsp_credits <= DOWN_CREDIT_MAX)
      else $error("fabric: response credits of agent %0d at %0d", d, drsp_credits);

      a_ddat_credit_range :
      assert property (@(posedge clk) disable iff (rst)
          ddat_credits >= 0 && ddat_credits <= DOWN_CREDIT_MAX)
      else $error("fabric: data credits of agent %0d at %0d", d, ddat_credits);

      // The match's count is the destination's own less the beats of the
      // lines it matched that have not arrived yet
      int   owed_beats;
      logic matched_here;

      always_comb begin
        matched_here = 1'b0;
        for (int s = 0; s < NS; s++) begin
          if (s_ddat_go[s] && s_ddat_go_agent[s*`HYL_AGENT_W+:`HYL_AGENT_W] == d) begin
            matched_here = 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          owed_beats <= 0;
        end else begin
          owed_beats <= owed_beats + (matched_here ? LINK_LINE_BEATS : 0) - int'(m_ddat_valid[d]);
        end
      end

      a_ddat_match_credits :
      assert property (@(posedge clk) disable iff (rst)
          int'(ddat_credit_count[d*DOWN_CREDIT_W+:DOWN_CREDIT_W]) == ddat_credits - owed_beats)
      else
        $error(
            "fabric: read-data match holds %0d credits of agent %0d, the agent %0d less %0d owed",
            ddat_credit_count[d*DOWN_CREDIT_W+:DOWN_CREDIT_W],
            d,
            ddat_credits,
            owed_beats
        );

      a_drsp_progress :
      assert property (@(posedge clk) disable iff (rst)
          (|drsp_waiting) && (drsp_credits - int'(m_drsp_valid[d]) > 0) |=> m_drsp_valid[d])
      else $error("fabric: response to agent %0d held with a credit", d);
    end

    for (genvar d = 0; d < NC; d++) begin : g_snp
      int snp_credits;
      logic [NS-1:0] snp_waiting;

      always_ff @(posedge clk) begin
        if (rst) begin
          snp_credits <= 0;
        end else begin
          snp_credits <= snp_credits + int'(m_snp_credit[d]) - int'(m_snp_valid[d]);
        end
      end

      for (genvar s = 0; s < NS; s++) begin : g_source
        assign snp_waiting[s] = s_snp_valid[s] &&
            (s_snp_flit[s*(`HYL_CORE_W+`HYL_SNP_W)+`HYL_SNP_W+:`HYL_CORE_W] == d);
      end

      a_snp_credit_range :
      assert property (@(posedge clk) disable iff (rst)
          snp_credits >= 0 && snp_credits <= DOWN_CREDIT_MAX)
      else $error("fabric: snoop credits of core %0d at %0d", d, snp_credits);

      a_snp_progress :
      assert property (@(posedge clk) disable iff (rst)
          (|snp_waiting) && (snp_credits - int'(m_snp_valid[d]) > 0) |=> m_snp_valid[d])
      else $error("fabric: snoop to core %0d held with a credit", d);
    end
  endgenerate

  // Read-data match and beats. A go answers the request of two cycles before.
  // A go seen with reset is not taken, since the slice is in reset too, so
  // the properties that follow a line leave it out.
  logic [NS*NA-1:0] req_history[2];

  a_one_diagonal :
  assert property (@(posedge clk) disable iff (rst) $onehot(ddat_diagonal))
  else $error("fabric: read-data match top diagonal %b is not one-hot", ddat_diagonal);

  always_ff @(posedge clk) begin
    req_history[0] <= s_ddat_req;
    req_history[1] <= req_history[0];
  end

  generate
    for (genvar d = 0; d < NA; d++) begin : g_match_dest
      logic [NS-1:0] go_here;
      logic [NS-1:0] previous_go;
      logic [DDAT_LATENCY+1:0] go_history;

      // Bit j holds the match of j + 1 cycles ago
      always_ff @(posedge clk) begin
        if (rst) begin
          go_history <= '0;
        end else begin
          go_history <= {go_history[DDAT_LATENCY:0], |go_here};
        end
      end

      // The go of the cycle before is kept in a flop for a_no_stale_grant,
      // because Verilator 5.052 evaluates |=> on go_here[s] with the
      // go_here of g_match_dest[0] in every destination.
      always_ff @(posedge clk) begin
        if (rst) begin
          previous_go <= '0;
        end else begin
          previous_go <= go_here;
        end
      end

      wire [`HYL_DDAT_W-1:0] beat = m_ddat_flit[d*`HYL_DDAT_W+:`HYL_DDAT_W];

      for (genvar s = 0; s < NS; s++) begin : g_slice
        assign go_here[s] = s_ddat_go[s] && (s_ddat_go_agent[s*`HYL_AGENT_W+:`HYL_AGENT_W] == d);

        a_two_beats :
        assert property (@(posedge clk) disable iff (rst)
            go_here[s] && !rst |-> ##(DDAT_LATENCY + 1)
            (m_ddat_valid[d] && beat[`HYL_DDAT_SLICE] == s) ##1
            (m_ddat_valid[d] && beat[`HYL_DDAT_SLICE] == s))
        else $error("fabric: line matched from slice %0d to agent %0d did not arrive whole", s, d);

        a_go_requested :
        assert property (@(posedge clk) disable iff (rst) go_here[s] |-> req_history[1][s*NA+d])
        else $error("fabric: slice %0d matched to agent %0d without a request", s, d);

        // In the cycle of a go the slice may still ask for the line it takes
        a_no_stale_grant :
        assert property (@(posedge clk) disable iff (rst) previous_go[s] |-> !ddat_grant[s*NA+d])
        else $error("fabric: slice %0d granted to agent %0d on the request its go took", s, d);

        a_no_stale_go :
        assert property (@(posedge clk) disable iff (rst) go_here[s] && !rst |-> ##2 !go_here[s])
        else $error("fabric: slice %0d matched to agent %0d twice for one request", s, d);
      end

      a_grant_onehot :
      assert property (@(posedge clk) disable iff (rst) $onehot0(go_here))
      else $error("fabric: agent %0d matched to several slices %b", d, go_here);

      // A registered grant is never dropped for a busy destination, since a
      // destination with a live grant is left out of the grant stage
      logic [NS-1:0] granted;

      for (genvar s = 0; s < NS; s++) begin : g_granted
        assign granted[s] = ddat_grant[s*NA+d];
      end

      a_registered_grant_one_slice :
      assert property (@(posedge clk) disable iff (rst) $onehot0(granted))
      else $error("fabric: agent %0d granted to several slices %b", d, granted);

      a_registered_grant_dest_free :
      assert property (@(posedge clk) disable iff (rst) (|granted) |-> !(|go_here))
      else $error("fabric: agent %0d granted in its busy cycle", d);

      a_no_extra_beat :
      assert property (@(posedge clk) disable iff (rst)
          m_ddat_valid[d] |-> go_history[DDAT_LATENCY] || go_history[DDAT_LATENCY+1])
      else $error("fabric: agent %0d got a beat it was not matched for", d);
    end

    for (genvar s = 0; s < NS; s++) begin : g_match_slice
      logic [DDAT_LATENCY:0] slice_go_history;

      always_ff @(posedge clk) begin
        if (rst) begin
          slice_go_history <= '0;
        end else begin
          slice_go_history <= {slice_go_history[DDAT_LATENCY-1:0], s_ddat_go[s]};
        end
      end

      a_go_agent_valid :
      assert property (@(posedge clk) disable iff (rst)
          s_ddat_go[s] |-> s_ddat_go_agent[s*`HYL_AGENT_W+:`HYL_AGENT_W] < NA)
      else $error("fabric: slice %0d matched to a bad agent", s);

      a_registered_grant_slice_free :
      assert property (@(posedge clk) disable iff (rst) (|ddat_grant[s*NA+:NA]) |-> !s_ddat_go[s])
      else $error("fabric: slice %0d granted in the cycle it sits out", s);

      a_slice_rests :
      assert property (@(posedge clk) disable iff (rst) s_ddat_go[s] |=> !s_ddat_go[s])
      else $error("fabric: slice %0d matched in two consecutive cycles", s);

      // The slice's side of the contract
      a_slice_beats_on_time :
      assert property (@(posedge clk) disable iff (rst)
          s_ddat_go[s] && !rst |-> ##DDAT_LATENCY s_ddat_valid[s] ##1 s_ddat_valid[s])
      else $error("fabric: slice %0d did not send its two beats on time", s);

      a_slice_no_stray_beat :
      assert property (@(posedge clk) disable iff (rst)
          s_ddat_valid[s] |-> slice_go_history[DDAT_LATENCY-1] || slice_go_history[DDAT_LATENCY])
      else $error("fabric: slice %0d sent a beat without a match", s);
    end
  endgenerate

endmodule

bind hyl_fabric hyl_fabric_chk #(
    .REQ_DEPTH(REQ_DEPTH),
    .URSP_DEPTH(URSP_DEPTH),
    .SRSP_DEPTH(SRSP_DEPTH),
    .UDAT_DEPTH(UDAT_DEPTH),
    .DOWN_CREDIT_W(DOWN_CREDIT_W),
    .DDAT_LATENCY(DDAT_LATENCY)
) u_hyl_fabric_chk (
    .clk(clk),
    .rst(rst),
    .slice_init_done(slice_init_done),
    .s_req_valid(s_req_valid),
    .s_req_credit(s_req_credit),
    .s_ursp_valid(s_ursp_valid),
    .s_ursp_credit(s_ursp_credit),
    .s_srsp_valid(s_srsp_valid),
    .s_srsp_credit(s_srsp_credit),
    .s_udat_valid(s_udat_valid),
    .s_udat_credit(s_udat_credit),
    .m_snp_valid(m_snp_valid),
    .m_snp_credit(m_snp_credit),
    .m_drsp_valid(m_drsp_valid),
    .m_drsp_credit(m_drsp_credit),
    .m_ddat_valid(m_ddat_valid),
    .m_ddat_flit(m_ddat_flit),
    .m_ddat_credit(m_ddat_credit),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_flit(m_req_flit),
    .m_ursp_valid(m_ursp_valid),
    .m_ursp_ready(m_ursp_ready),
    .m_ursp_flit(m_ursp_flit),
    .m_srsp_valid(m_srsp_valid),
    .m_srsp_ready(m_srsp_ready),
    .m_srsp_flit(m_srsp_flit),
    .m_udat_valid(m_udat_valid),
    .m_udat_ready(m_udat_ready),
    .m_udat_flit(m_udat_flit),
    .s_snp_valid(s_snp_valid),
    .s_snp_flit(s_snp_flit),
    .s_drsp_valid(s_drsp_valid),
    .s_drsp_flit(s_drsp_flit),
    .s_ddat_req(s_ddat_req),
    .s_ddat_go(s_ddat_go),
    .s_ddat_go_agent(s_ddat_go_agent),
    .s_ddat_valid(s_ddat_valid),
    .req_head_valid(req_head_valid),
    .req_head_slice(req_head_slice),
    .ursp_head_valid(ursp_head_valid),
    .ursp_head_slice(ursp_head_slice),
    .srsp_head_valid(srsp_head_valid),
    .srsp_head_slice(srsp_head_slice),
    .udat_head_valid(udat_head_valid),
    .udat_head_slice(udat_head_slice),
    .ddat_diagonal(u_match.diagonal_reg),
    .ddat_grant(u_match.grant_reg),
    .ddat_credit_count(u_match.credit_reg)
);
