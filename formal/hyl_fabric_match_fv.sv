// Formal harness for the read-data match and crossbar (hyl_fabric_match and
// hyl_fabric_ddat, wired as in hyl_fabric), with slices that keep their beat
// timing and destinations that keep the credit rules
`include "hyl_defs.vh"

module hyl_fabric_match_fv #(
    parameter CREDIT_W = 6,
    parameter LATENCY = 2,
    parameter DEST_DEPTH = 4,
    parameter PROGRESS = 0
) (
    input logic                                       clk,
    input logic                                       reset_request,
    input logic [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] s_ddat_req,
    input logic [                `HYL_NUM_AGENTS-1:0] dest_credit,
    input logic [                `HYL_NUM_AGENTS-1:0] dest_drain,
    input logic [    `HYL_NUM_SLICES*`HYL_DDAT_W-1:0] s_ddat_flit
);

  localparam NA = `HYL_NUM_AGENTS;
  localparam NS = `HYL_NUM_SLICES;
  localparam AW = `HYL_AGENT_W;
  localparam DW = `HYL_DDAT_W;

  // Beats of a line on the link, which the slices below send and the
  // destinations credit one by one. The match must take as many credits.
  localparam LINE_BEATS = `HYL_LINE_BITS / `HYL_BEAT_W;
  localparam HISTORY = LATENCY + LINE_BEATS;
  localparam COUNT_W = 8;
  localparam WAIT_W = 7;

  // A slice that keeps asking for one destination has its grant within two
  // cycles per diagonal, and its go two cycles later, while the destination
  // has credits
  localparam [WAIT_W-1:0] BOUND = 2 * NA + 2;
  localparam [WAIT_W-1:0] LONG_WAIT = 8;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire [NS-1:0] go;
  wire [NS*AW-1:0] go_agent;
  wire [NA-1:0] m_ddat_valid;
  wire [NA*DW-1:0] m_ddat_flit;
  logic [NS-1:0] s_ddat_valid;
  logic [NA-1:0] m_ddat_credit;

  hyl_fabric_match #(
      .CREDIT_W(CREDIT_W)
  ) dut_match (
      .clk            (clk),
      .rst            (rst),
      .s_ddat_req     (s_ddat_req),
      .s_ddat_go      (go),
      .s_ddat_go_agent(go_agent),
      .m_ddat_credit  (m_ddat_credit)
  );

  hyl_fabric_ddat #(
      .LATENCY(LATENCY)
  ) dut_ddat (
      .clk         (clk),
      .rst         (rst),
      .go          (go),
      .go_agent    (go_agent),
      .s_ddat_valid(s_ddat_valid),
      .s_ddat_flit (s_ddat_flit),
      .m_ddat_valid(m_ddat_valid),
      .m_ddat_flit (m_ddat_flit)
  );

  // ---------------------------------------------------------------------------
  // Slices send beat 0 exactly LATENCY cycles after their go, and the other
  // beats in the cycles that follow

  logic [NS-1:0] go_history_reg[0:HISTORY-1];
  logic [AW-1:0] agent_history_reg[0:HISTORY-1][0:NS-1];
  logic [NS*DW-1:0] flit_before_reg;
  integer step;
  integer slice;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (step = 0; step < HISTORY; step = step + 1) begin
        go_history_reg[step] <= '0;
      end
    end else begin
      go_history_reg[0] <= go;
      for (step = 1; step < HISTORY; step = step + 1) begin
        go_history_reg[step] <= go_history_reg[step-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (slice = 0; slice < NS; slice = slice + 1) begin
      agent_history_reg[0][slice] <= go_agent[slice*AW+:AW];
      for (step = 1; step < HISTORY; step = step + 1) begin
        agent_history_reg[step][slice] <= agent_history_reg[step-1][slice];
      end
    end
    flit_before_reg <= s_ddat_flit;
  end

  // Entry j of the history holds the go of j + 1 cycles ago
  always_comb begin
    s_ddat_valid = '0;
    for (step = LATENCY - 1; step < LATENCY - 1 + LINE_BEATS; step = step + 1) begin
      s_ddat_valid = s_ddat_valid | go_history_reg[step];
    end
  end

  // While progress is checked (PROGRESS = 1), the other properties are left to
  // the safety proof, which keeps the beat data out of the progress run

  // ---------------------------------------------------------------------------
  // Destinations: credits for free buffer slots only, and a buffer that
  // empties at the destination's own pace

  logic [COUNT_W-1:0] held_reg[0:NA-1];
  logic [COUNT_W-1:0] buffered_reg[0:NA-1];
  logic [COUNT_W-1:0] uncredited_reg[0:NA-1];
  logic [NA-1:0] drain;
  logic [NS-1:0] go_by_dest[0:NA-1];

  genvar d;
  genvar s;
  genvar stage;
  generate
    for (d = 0; d < NA; d = d + 1) begin : g_dest
      logic [NS-1:0] go_here;
      logic [NS-1:0] beat_from;

      for (s = 0; s < NS; s = s + 1) begin : g_slice
        logic [LINE_BEATS-1:0] beat_at_age;

        assign go_here[s] = go[s] && (go_agent[s*AW+:AW] == d);

        // The destination receives the beat that slice s sent one cycle ago
        for (stage = 0; stage < LINE_BEATS; stage = stage + 1) begin : g_beat
          assign beat_at_age[stage] = go_history_reg[LATENCY+stage][s] &&
              (agent_history_reg[LATENCY+stage][s] == d);
        end

        assign beat_from[s] = |beat_at_age;
      end

      wire matched = |go_here;

      assign go_by_dest[d] = go_here;

      assign m_ddat_credit[d] = dest_credit[d];
      assign drain[d] = dest_drain[d];

      // Credits the match holds for the destination, by our own count
      always_ff @(posedge clk) begin
        if (rst) begin
          held_reg[d]       <= '0;
          buffered_reg[d]   <= '0;
          uncredited_reg[d] <= DEST_DEPTH;
        end else begin
          held_reg[d] <= held_reg[d] + m_ddat_credit[d] - (matched ? LINE_BEATS : 0);
          buffered_reg[d] <= buffered_reg[d] + m_ddat_valid[d] - drain[d];
          uncredited_reg[d] <= uncredited_reg[d] - m_ddat_credit[d] + drain[d];
        end
      end

      // The progress proof lets credits come back at any time, early ones
      // included, as long as the match never holds more than DEST_DEPTH.
      // That keeps the beats and buffers out of its model.
      always_comb begin
        if (!rst && !PROGRESS) begin
          assume (!dest_credit[d] || (uncredited_reg[d] != '0));
          assume (!dest_drain[d] || (buffered_reg[d] != '0));
        end
        if (!rst && PROGRESS) begin
          assume (!dest_credit[d] || (held_reg[d] < DEST_DEPTH));
        end
      end

      // Flit the destination must see now
      logic [DW-1:0] expected_flit;
      integer source;

      always_comb begin
        expected_flit = '0;
        for (source = 0; source < NS; source = source + 1) begin
          if (beat_from[source]) begin
            expected_flit = flit_before_reg[source*DW+:DW];
          end
        end
      end

      // Helpers: the match's own count, its busy flag, and every credit of the
      // destination accounted for
      logic [COUNT_W-1:0] in_flight;
      logic [HISTORY:0] line_at_age;
      logic [HISTORY:0] lines_clash;
      integer age;

      always_comb begin
        in_flight   = '0;
        line_at_age = {{HISTORY{1'b0}}, matched};
        lines_clash = '0;
        for (age = 0; age < HISTORY; age = age + 1) begin
          for (source = 0; source < NS; source = source + 1) begin
            if (go_history_reg[age][source] && (agent_history_reg[age][source] == d)) begin
              in_flight = in_flight + ((age < LATENCY) ? LINE_BEATS : LATENCY + LINE_BEATS - age);
              lines_clash[age+1] = lines_clash[age+1] | line_at_age[age+1];
              line_at_age[age+1] = 1'b1;
            end
          end
        end
      end

      wire [ COUNT_W-1:0] total = held_reg[d] + buffered_reg[d] + uncredited_reg[d] + in_flight;
      wire [CREDIT_W-1:0] match_credits = dut_match.credit_reg[d*CREDIT_W+:CREDIT_W];

      always_comb begin
        if (!rst) begin
          h_credits : assert ({{(COUNT_W - CREDIT_W) {1'b0}}, match_credits} == held_reg[d]);
          h_busy : assert (dut_match.dest_busy_reg[d] == matched);
        end
        if (!rst && !PROGRESS) begin
          h_total : assert (total == DEST_DEPTH);
          h_one_line_per_age : assert (lines_clash == '0);
          h_in_range : assert ((uncredited_reg[d] <= DEST_DEPTH) && (in_flight <= DEST_DEPTH));
          h_lines_apart : assert ((line_at_age & (line_at_age >> 1)) == '0);
        end
      end

      always_comb begin
        if (!rst && !PROGRESS) begin
          a_one_slice : assert ((go_here & (go_here - 1'b1)) == '0);
          a_line_credits : assert (!matched || (held_reg[d] >= LINE_BEATS));
          a_credits_in_range : assert (held_reg[d] <= DEST_DEPTH);
          a_buffer_in_range : assert (buffered_reg[d] <= DEST_DEPTH);
          a_beats_from_one_slice : assert ((beat_from & (beat_from - 1'b1)) == '0);
          a_beat_when_matched : assert (m_ddat_valid[d] == (|beat_from));
          a_beat_intact : assert (!m_ddat_valid[d] || (m_ddat_flit[d*DW+:DW] == expected_flit));
        end
      end
    end
  endgenerate

  // Helper: exactly one top-priority diagonal
  always_comb begin
    if (!rst) begin
      h_one_diagonal :
      assert ((dut_match.diagonal_reg != '0) &&
              ((dut_match.diagonal_reg & (dut_match.diagonal_reg - 1'b1)) == '0));
    end
  end

  // Helpers: the crossbar's route pipeline matches the history
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_route
      for (stage = 0; stage <= LATENCY; stage = stage + 1) begin : g_stage
        wire route_valid = dut_ddat.route_valid_reg[s*(LATENCY+1)+stage];
        wire [AW-1:0] route_agent = dut_ddat.route_agent_reg[(s*(LATENCY+1)+stage)*AW+:AW];

        if (stage < LATENCY) begin : g_rest
          always_comb begin
            if (!rst && !PROGRESS) begin
              h_slice_rests :
              assert (!(go_history_reg[stage][s] && go_history_reg[stage+1][s]) && !(go[s] && go_history_reg[0][s]));
            end
          end
        end

        always_comb begin
          if (!rst && !PROGRESS) begin
            h_route_valid : assert (route_valid == go_history_reg[stage][s]);
            h_route_agent : assert (!route_valid || (route_agent == agent_history_reg[stage][s]));
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Matches follow requests, and name a real destination

  logic [NS*NA-1:0] req_before_reg;
  logic [NS*NA-1:0] req_before2_reg;

  always_ff @(posedge clk) begin
    req_before_reg  <= s_ddat_req;
    req_before2_reg <= req_before_reg;
  end

  generate
    for (s = 0; s < NS; s = s + 1) begin : g_request
      wire [AW-1:0] agent = go_agent[s*AW+:AW];

      always_comb begin
        if (!rst && go[s]) begin
          a_known_dest : assert (agent < NA);
        end
        if (!rst && !PROGRESS && go[s]) begin
          a_requested : assert (req_before2_reg[s*NA+agent]);

          // In the cycle of a go the slice may still ask for the line it
          // takes, so the same pair never has a go two cycles later
          a_not_stale : assert (!go_history_reg[1][s] || (agent_history_reg[1][s] != agent));
        end
      end
    end
  endgenerate

  // Helpers: a registered grant names a destination that is free with a
  // line's credits and a slice that does not sit out, and each destination
  // grants one slice at most
  generate
    for (d = 0; d < NA; d = d + 1) begin : g_grant_dest
      logic [NS-1:0] granted;

      for (s = 0; s < NS; s = s + 1) begin : g_slice
        assign granted[s] = dut_match.grant_reg[s*NA+d];
      end

      always_comb begin
        if (!rst) begin
          h_grant_one_slice : assert ((granted & (granted - 1'b1)) == '0);
          h_grant_dest_ready :
          assert (!(|granted) || (!dut_match.dest_busy_reg[d] && (held_reg[d] >= LINE_BEATS)));
        end
      end
    end

    for (s = 0; s < NS; s = s + 1) begin : g_grant_slice
      wire [NA-1:0] granted = dut_match.grant_reg[s*NA+:NA];

      always_comb begin
        if (!rst) begin
          h_grant_slice_ready : assert (!(|granted) || !go[s]);
        end
        if (!rst && !PROGRESS) begin
          h_grant_requested : assert ((granted & ~req_before_reg[s*NA+:NA]) == '0);
          h_grant_not_stale : assert (!go_history_reg[0][s] || !granted[agent_history_reg[0][s]]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // A slice that asks for a destination keeps asking until it is matched to
  // it, and is matched in time

  logic [NS*NA-1:0] asking_reg;
  logic [NS*NA-1:0] matched_now;

  always_comb begin
    matched_now = '0;
    for (slice = 0; slice < NS; slice = slice + 1) begin
      if (go[slice] && (go_agent[slice*AW+:AW] < NA)) begin
        matched_now[slice*NA+go_agent[slice*AW+:AW]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      asking_reg <= '0;
    end else begin
      asking_reg <= s_ddat_req & ~matched_now;
    end
  end

  logic [`HYL_SLICE_W-1:0] watched_slice_reg;
  logic [AW-1:0] watched_dest_reg;
  logic [WAIT_W-1:0] wait_reg;

  always_ff @(posedge clk) begin
    watched_slice_reg <= watched_slice_reg;
    watched_dest_reg  <= watched_dest_reg;
  end

  wire watched_req = s_ddat_req[watched_slice_reg*NA+watched_dest_reg];
  wire watched_go = go[watched_slice_reg] && (go_agent[watched_slice_reg*AW+:AW] == watched_dest_reg);

  // The destination is short when the match will hold less than a line's
  // credits in the next cycle, after the line its go takes now. The bound
  // only covers waits without that.
  wire watched_matched = |go_by_dest[watched_dest_reg];
  wire [COUNT_W-1:0] watched_next_credits = held_reg[watched_dest_reg] +
      m_ddat_credit[watched_dest_reg] - (watched_matched ? LINE_BEATS : 0);
  wire watched_short = watched_next_credits < LINE_BEATS;

  // The watched pair's grant is registered and is its slice's only grant
  wire [NA-1:0] watched_grants = dut_match.grant_reg[watched_slice_reg*NA+:NA];
  wire watched_in_flight = watched_grants == (NA'(1) << watched_dest_reg);

  always_ff @(posedge clk) begin
    if (rst || !watched_req || watched_go || watched_short) begin
      wait_reg <= '0;
    end else if (wait_reg != {WAIT_W{1'b1}}) begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  // Cycles until the second cycle of the watched pair's next turn on top
  integer diagonal_index;
  integer pair_diagonal;
  integer turn_distance;

  always_comb begin
    diagonal_index = 0;
    for (step = 0; step < NA; step = step + 1) begin
      if (dut_match.diagonal_reg[step]) begin
        diagonal_index = step;
      end
    end
    pair_diagonal = (watched_dest_reg + NA - watched_slice_reg) % NA;
    turn_distance = (2 * pair_diagonal + 1 - 2 * diagonal_index - dut_match.second_cycle_reg +
                     2 * NA) % (2 * NA);
  end

  always_comb begin
    if (!rst && PROGRESS) begin
      assume ((asking_reg & ~s_ddat_req) == '0);
      assume (watched_dest_reg < NA);
      a_matched_in_time : assert (wait_reg <= BOUND);

      // A wait reaches the grant stage of the pair's next second cycle on
      // top, and a grant made then is the slice's only one and has its go
      // two cycles later
      h_wait_to_turn :
      assert ((wait_reg + turn_distance <= 2 * NA) || (watched_go && (wait_reg <= BOUND)) ||
              (watched_in_flight && (turn_distance == 2 * NA - 1) && (wait_reg <= BOUND - 1)));
    end
  end

  always_comb begin
    if (!rst) begin
      c_back_to_back : cover (m_ddat_valid[0] && (&go_history_reg[LATENCY+1][1:0]));
      c_long_wait : cover (watched_go && (wait_reg > LONG_WAIT));
    end
  end

endmodule
