// Formal harness for hyl_fabric: one upstream class followed from every agent
// to every slice, with the other three classes left entirely free
`include "hyl_defs.vh"

module hyl_fabric_fv #(
    parameter CLASS = 0,
    parameter DEPTH = 2
) (
    input logic clk,
    input logic reset_request,
    input logic [`HYL_NUM_SLICES-1:0] slice_init_done,
    input logic track,
    input logic [`HYL_AGENT_W-1:0] track_agent,

    input logic [            `HYL_NUM_AGENTS-1:0] s_req_valid,
    input logic [ `HYL_NUM_AGENTS*`HYL_REQ_W-1:0] s_req_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] s_ursp_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_URSP_W-1:0] s_ursp_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] s_srsp_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_SRSP_W-1:0] s_srsp_flit,
    input logic [            `HYL_NUM_AGENTS-1:0] s_udat_valid,
    input logic [`HYL_NUM_AGENTS*`HYL_UDAT_W-1:0] s_udat_flit,
    input logic [             `HYL_NUM_CORES-1:0] m_snp_credit,
    input logic [            `HYL_NUM_AGENTS-1:0] m_drsp_credit,
    input logic [            `HYL_NUM_AGENTS-1:0] m_ddat_credit,

    input logic [`HYL_NUM_SLICES-1:0] m_req_ready,
    input logic [`HYL_NUM_SLICES-1:0] m_ursp_ready,
    input logic [`HYL_NUM_SLICES-1:0] m_srsp_ready,
    input logic [`HYL_NUM_SLICES-1:0] m_udat_ready,
    input logic [`HYL_NUM_SLICES-1:0] s_snp_valid,
    input logic [`HYL_NUM_SLICES*(`HYL_CORE_W+`HYL_SNP_W)-1:0] s_snp_flit,
    input logic [`HYL_NUM_SLICES-1:0] s_drsp_valid,
    input logic [`HYL_NUM_SLICES*(`HYL_AGENT_W+`HYL_DRSP_W)-1:0] s_drsp_flit,
    input logic [`HYL_NUM_SLICES*`HYL_NUM_AGENTS-1:0] s_ddat_req,
    input logic [`HYL_NUM_SLICES-1:0] s_ddat_valid,
    input logic [`HYL_NUM_SLICES*`HYL_DDAT_W-1:0] s_ddat_flit
);

  localparam NA = `HYL_NUM_AGENTS;
  localparam NS = `HYL_NUM_SLICES;
  localparam AW = `HYL_AGENT_W;
  localparam W = (CLASS == 0) ? `HYL_REQ_W : (CLASS == 1) ? `HYL_URSP_W :
      (CLASS == 2) ? `HYL_SRSP_W : `HYL_UDAT_W;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FIFO_COUNT_W = $clog2(DEPTH + 1);
  localparam ENTRY_W = 3 + W;
  localparam COUNT_W = 4;

  // The fabric treats a flit as an opaque vector, so the tracked flit is
  // compared on its low 64 bits (the whole flit but for data beats)
  localparam CHECK_W = (W > 64) ? 64 : W;

  // Flits from one agent to one slice carry a running number in a field that
  // the fabric does not read: txid for requests, entry for the others. Three
  // bits are enough, since at most DEPTH + 1 such flits are on their way.
  localparam TAG_W = 3;
  localparam TAG_LSB = (CLASS == 0) ? 45 : (CLASS == 1) ? 47 : (CLASS == 2) ? 4 : 5;

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire [NA-1:0] s_req_credit;
  wire [NA-1:0] s_ursp_credit;
  wire [NA-1:0] s_srsp_credit;
  wire [NA-1:0] s_udat_credit;
  wire [`HYL_NUM_CORES-1:0] m_snp_valid;
  wire [`HYL_NUM_CORES*`HYL_SNP_W-1:0] m_snp_flit;
  wire [NA-1:0] m_drsp_valid;
  wire [NA*`HYL_DRSP_W-1:0] m_drsp_flit;
  wire [NA-1:0] m_ddat_valid;
  wire [NA*`HYL_DDAT_W-1:0] m_ddat_flit;
  wire [NS-1:0] m_req_valid;
  wire [NS*(AW+`HYL_REQ_W)-1:0] m_req_flit;
  wire [NS-1:0] m_ursp_valid;
  wire [NS*(AW+`HYL_URSP_W)-1:0] m_ursp_flit;
  wire [NS-1:0] m_srsp_valid;
  wire [NS*(AW+`HYL_SRSP_W)-1:0] m_srsp_flit;
  wire [NS-1:0] m_udat_valid;
  wire [NS*(AW+`HYL_UDAT_W)-1:0] m_udat_flit;
  wire [NS-1:0] s_snp_ready;
  wire [NS-1:0] s_drsp_ready;
  wire [NS-1:0] s_ddat_go;
  wire [NS*AW-1:0] s_ddat_go_agent;

  hyl_fabric #(
      .REQ_DEPTH (DEPTH),
      .URSP_DEPTH(DEPTH),
      .SRSP_DEPTH(DEPTH),
      .UDAT_DEPTH(DEPTH)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .slice_init_done(slice_init_done),
      .s_req_valid    (s_req_valid),
      .s_req_flit     (s_req_flit),
      .s_req_credit   (s_req_credit),
      .s_ursp_valid   (s_ursp_valid),
      .s_ursp_flit    (s_ursp_flit),
      .s_ursp_credit  (s_ursp_credit),
      .s_srsp_valid   (s_srsp_valid),
      .s_srsp_flit    (s_srsp_flit),
      .s_srsp_credit  (s_srsp_credit),
      .s_udat_valid   (s_udat_valid),
      .s_udat_flit    (s_udat_flit),
      .s_udat_credit  (s_udat_credit),
      .m_snp_valid    (m_snp_valid),
      .m_snp_flit     (m_snp_flit),
      .m_snp_credit   (m_snp_credit),
      .m_drsp_valid   (m_drsp_valid),
      .m_drsp_flit    (m_drsp_flit),
      .m_drsp_credit  (m_drsp_credit),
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
      .s_snp_valid    (s_snp_valid),
      .s_snp_ready    (s_snp_ready),
      .s_snp_flit     (s_snp_flit),
      .s_drsp_valid   (s_drsp_valid),
      .s_drsp_ready   (s_drsp_ready),
      .s_drsp_flit    (s_drsp_flit),
      .s_ddat_req     (s_ddat_req),
      .s_ddat_go      (s_ddat_go),
      .s_ddat_go_agent(s_ddat_go_agent),
      .s_ddat_valid   (s_ddat_valid),
      .s_ddat_flit    (s_ddat_flit)
  );

  // Slice select from the specification: bit i is the XOR of line bits 3k + i
  function automatic [2:0] hash_of(input [`HYL_LINE_W-1:0] line);
    integer bit_index;
    begin
      hash_of = 3'd0;
      for (bit_index = 0; bit_index < `HYL_LINE_W; bit_index = bit_index + 1) begin
        hash_of[bit_index%3] = hash_of[bit_index%3] ^ line[bit_index];
      end
    end
  endfunction

  // Ports and state of the followed class
  logic [NA-1:0] up_valid;
  logic [NA*W-1:0] up_flit;
  logic [NA-1:0] up_credit;
  logic [NS-1:0] out_valid;
  logic [NS-1:0] out_ready;
  logic [NS*(AW+W)-1:0] out_flit;
  logic [2:0] flit_slice[0:NA-1];
  logic [ENTRY_W-1:0] queue_entry[0:NA-1][0:DEPTH-1];
  logic [ADDR_W-1:0] queue_rd_ptr[0:NA-1];
  logic [ADDR_W-1:0] queue_wr_ptr[0:NA-1];
  logic [FIFO_COUNT_W-1:0] queue_count[0:NA-1];
  logic [FIFO_COUNT_W-1:0] queue_owed[0:NA-1];
  logic [NA-1:0] head_valid;
  logic [NA*3-1:0] head_slice;
  logic [NS-1:0] register_valid;
  logic [AW+W-1:0] register_flit[0:NS-1];

  genvar a;
  genvar s;
  genvar k;

  generate
    if (CLASS == 0) begin : g_req
      assign up_valid = s_req_valid;
      assign up_flit = s_req_flit;
      assign up_credit = s_req_credit;
      assign out_valid = m_req_valid;
      assign out_ready = m_req_ready;
      assign out_flit = m_req_flit;
      assign head_valid = dut.req_head_valid;
      assign head_slice = dut.req_head_slice;
      for (a = 0; a < NA; a = a + 1) begin : g_agent
        assign flit_slice[a] = hash_of(up_flit[a*W+3+:`HYL_LINE_W]);
        for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
          assign queue_entry[a][k] = dut.g_agent[a].u_req_ingress.u_fifo.storage_reg[k];
        end
        assign queue_rd_ptr[a] = dut.g_agent[a].u_req_ingress.u_fifo.rd_ptr_reg;
        assign queue_wr_ptr[a] = dut.g_agent[a].u_req_ingress.u_fifo.wr_ptr_reg;
        assign queue_count[a]  = dut.g_agent[a].u_req_ingress.u_fifo.count_reg;
        assign queue_owed[a]   = dut.g_agent[a].u_req_ingress.owed_reg;
      end
      for (s = 0; s < NS; s = s + 1) begin : g_slice
        assign register_valid[s] = dut.g_slice[s].u_req_up.valid_reg;
        assign register_flit[s]  = dut.g_slice[s].u_req_up.flit_reg;
      end
    end else if (CLASS == 1) begin : g_ursp
      assign up_valid = s_ursp_valid;
      assign up_flit = s_ursp_flit;
      assign up_credit = s_ursp_credit;
      assign out_valid = m_ursp_valid;
      assign out_ready = m_ursp_ready;
      assign out_flit = m_ursp_flit;
      assign head_valid = dut.ursp_head_valid;
      assign head_slice = dut.ursp_head_slice;
      for (a = 0; a < NA; a = a + 1) begin : g_agent
        // IoCommit and IoCancel name their slice, evictions go by the hash
        assign flit_slice[a] = up_flit[a*W+1] ? up_flit[a*W+44+:3] : hash_of(
            up_flit[a*W+2+:`HYL_LINE_W]
        );
        for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
          assign queue_entry[a][k] = dut.g_agent[a].u_ursp_ingress.u_fifo.storage_reg[k];
        end
        assign queue_rd_ptr[a] = dut.g_agent[a].u_ursp_ingress.u_fifo.rd_ptr_reg;
        assign queue_wr_ptr[a] = dut.g_agent[a].u_ursp_ingress.u_fifo.wr_ptr_reg;
        assign queue_count[a]  = dut.g_agent[a].u_ursp_ingress.u_fifo.count_reg;
        assign queue_owed[a]   = dut.g_agent[a].u_ursp_ingress.owed_reg;
      end
      for (s = 0; s < NS; s = s + 1) begin : g_slice
        assign register_valid[s] = dut.g_slice[s].u_ursp_up.valid_reg;
        assign register_flit[s]  = dut.g_slice[s].u_ursp_up.flit_reg;
      end
    end else if (CLASS == 2) begin : g_srsp
      assign up_valid = s_srsp_valid;
      assign up_flit = s_srsp_flit;
      assign up_credit = s_srsp_credit;
      assign out_valid = m_srsp_valid;
      assign out_ready = m_srsp_ready;
      assign out_flit = m_srsp_flit;
      assign head_valid = dut.srsp_head_valid;
      assign head_slice = dut.srsp_head_slice;
      for (a = 0; a < NA; a = a + 1) begin : g_agent
        assign flit_slice[a] = up_flit[a*W+1+:3];
        for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
          assign queue_entry[a][k] = dut.g_agent[a].u_srsp_ingress.u_fifo.storage_reg[k];
        end
        assign queue_rd_ptr[a] = dut.g_agent[a].u_srsp_ingress.u_fifo.rd_ptr_reg;
        assign queue_wr_ptr[a] = dut.g_agent[a].u_srsp_ingress.u_fifo.wr_ptr_reg;
        assign queue_count[a]  = dut.g_agent[a].u_srsp_ingress.u_fifo.count_reg;
        assign queue_owed[a]   = dut.g_agent[a].u_srsp_ingress.owed_reg;
      end
      for (s = 0; s < NS; s = s + 1) begin : g_slice
        assign register_valid[s] = dut.g_slice[s].u_srsp_up.valid_reg;
        assign register_flit[s]  = dut.g_slice[s].u_srsp_up.flit_reg;
      end
    end else begin : g_udat
      assign up_valid = s_udat_valid;
      assign up_flit = s_udat_flit;
      assign up_credit = s_udat_credit;
      assign out_valid = m_udat_valid;
      assign out_ready = m_udat_ready;
      assign out_flit = m_udat_flit;
      assign head_valid = dut.udat_head_valid;
      assign head_slice = dut.udat_head_slice;
      for (a = 0; a < NA; a = a + 1) begin : g_agent
        assign flit_slice[a] = up_flit[a*W+2+:3];
        for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
          assign queue_entry[a][k] = dut.g_agent[a].u_udat_ingress.u_fifo.storage_reg[k];
        end
        assign queue_rd_ptr[a] = dut.g_agent[a].u_udat_ingress.u_fifo.rd_ptr_reg;
        assign queue_wr_ptr[a] = dut.g_agent[a].u_udat_ingress.u_fifo.wr_ptr_reg;
        assign queue_count[a]  = dut.g_agent[a].u_udat_ingress.u_fifo.count_reg;
        assign queue_owed[a]   = dut.g_agent[a].u_udat_ingress.owed_reg;
      end
      for (s = 0; s < NS; s = s + 1) begin : g_slice
        assign register_valid[s] = dut.g_slice[s].u_udat_up.valid_reg;
        assign register_flit[s]  = dut.g_slice[s].u_udat_up.flit_reg;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Agents: the credit rule, and a running number per slice

  logic [COUNT_W-1:0] outstanding_reg[0:NA-1][0:NS-1];
  logic [TAG_W-1:0] next_tag_reg[0:NA-1][0:NS-1];
  logic [TAG_W-1:0] expected_tag_reg[0:NA-1][0:NS-1];

  generate
    for (a = 0; a < NA; a = a + 1) begin : g_agent
      logic [COUNT_W-1:0] credits_reg;

      wire [W-1:0] flit = up_flit[a*W+:W];
      wire [COUNT_W-1:0] total = credits_reg + queue_count[a] + queue_owed[a];

      always_ff @(posedge clk) begin
        if (rst) begin
          credits_reg <= '0;
        end else begin
          credits_reg <= credits_reg + up_credit[a] - up_valid[a];
        end
      end

      always_comb begin
        if (!rst) begin
          assume (!up_valid[a] || (credits_reg != '0));
          assume (!up_valid[a] || (flit[TAG_LSB+:TAG_W] == next_tag_reg[a][flit_slice[a]]));
          a_credits_within_depth : assert (credits_reg <= DEPTH);
          h_credits : assert (total == (dut.init_done_reg ? DEPTH : 0));
          h_queue_span :
          assert ((queue_count[a] <= DEPTH) &&
              (queue_wr_ptr[a] == queue_rd_ptr[a] + queue_count[a][ADDR_W-1:0]));
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Every agent and slice pair: nothing lost, duplicated, reordered or made up

  generate
    for (a = 0; a < NA; a = a + 1) begin : g_source
      for (s = 0; s < NS; s = s + 1) begin : g_slice
        wire sent = up_valid[a] && (flit_slice[a] == s);
        wire [AW+W-1:0] slice_flit = out_flit[s*(AW+W)+:(AW+W)];
        wire delivered = out_valid[s] && out_ready[s] && (slice_flit[AW+W-1-:AW] == a);

        always_ff @(posedge clk) begin
          if (rst) begin
            outstanding_reg[a][s]  <= '0;
            next_tag_reg[a][s]     <= '0;
            expected_tag_reg[a][s] <= '0;
          end else begin
            outstanding_reg[a][s] <= outstanding_reg[a][s] + sent - delivered;
            if (sent) begin
              next_tag_reg[a][s] <= next_tag_reg[a][s] + 1'b1;
            end
            if (delivered) begin
              expected_tag_reg[a][s] <= expected_tag_reg[a][s] + 1'b1;
            end
          end
        end

        always_comb begin
          if (!rst) begin
            a_nothing_invented : assert (!delivered || (outstanding_reg[a][s] != '0));
            a_order : assert (!delivered || (slice_flit[TAG_LSB+:TAG_W] == expected_tag_reg[a][s]));
            a_outstanding_bound : assert (outstanding_reg[a][s] <= DEPTH + 1);
          end
        end

        // Helpers: the pair's flits in the agent's queue and the slice
        // register are numbered in order from the expected number on
        logic register_mine;
        logic [COUNT_W-1:0] here_count;
        logic [DEPTH-1:0] queued_here;
        logic [TAG_W-1:0] queued_tag[0:DEPTH-1];
        logic [TAG_W-1:0] queued_expected[0:DEPTH-1];
        integer position;

        always_comb begin
          register_mine = register_valid[s] && (register_flit[s][AW+W-1-:AW] == a);
          here_count = {{(COUNT_W - 1) {1'b0}}, register_mine};
          for (position = 0; position < DEPTH; position = position + 1) begin
            queued_here[position] = (position < queue_count[a]) &&
                (queue_entry[a][queue_rd_ptr[a]+position[ADDR_W-1:0]][ENTRY_W-1-:3] == s);
            queued_tag[position] = queue_entry[a][queue_rd_ptr[a]+position[ADDR_W-1:0]][TAG_LSB+:TAG_W];
            queued_expected[position] = expected_tag_reg[a][s] + here_count[TAG_W-1:0];
            here_count = here_count + queued_here[position];
          end
        end

        always_comb begin
          if (!rst) begin
            h_outstanding : assert (outstanding_reg[a][s] == here_count);
            h_next_tag :
            assert (next_tag_reg[a][s] == expected_tag_reg[a][s] + outstanding_reg[a][s][TAG_W-1:0]);
            h_register_tag :
            assert (!register_mine || (register_flit[s][TAG_LSB+:TAG_W] == expected_tag_reg[a][s]));
          end
        end

        for (k = 0; k < DEPTH; k = k + 1) begin : g_position
          always_comb begin
            if (!rst && queued_here[k]) begin
              h_queued_tag : assert (queued_tag[k] == queued_expected[k]);
            end
          end
        end
      end
    end
  endgenerate

  // Only agents deliver
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_output
      wire [AW-1:0] source = out_flit[s*(AW+W)+W+:AW];

      always_comb begin
        if (!rst) begin
          a_known_source : assert (!out_valid[s] || (source < NA));
          h_register_source : assert (!register_valid[s] || (register_flit[s][AW+W-1-:AW] < NA));
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // One tracked flit, checked whole when it is delivered

  logic tracking_reg;
  logic [AW-1:0] tracked_agent_reg;
  logic [2:0] tracked_slice_reg;
  logic [TAG_W-1:0] tracked_tag_reg;
  logic [CHECK_W-1:0] tracked_flit_reg;

  wire [AW-1:0] track_index = (track_agent < NA) ? track_agent : '0;
  wire [W-1:0] track_flit = up_flit[track_index*W+:W];
  wire track_start = track && (track_agent < NA) && up_valid[track_index] && !tracking_reg;
  wire [AW+W-1:0] tracked_slice_flit = out_flit[tracked_slice_reg*(AW+W)+:(AW+W)];
  wire tracked_out = tracking_reg && out_valid[tracked_slice_reg] && out_ready[tracked_slice_reg] &&
      (tracked_slice_flit[AW+W-1-:AW] == tracked_agent_reg) &&
      (tracked_slice_flit[TAG_LSB+:TAG_W] == tracked_tag_reg);

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg <= 1'b0;
    end else if (track_start) begin
      tracking_reg <= 1'b1;
    end else if (tracked_out) begin
      tracking_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_agent_reg <= track_agent;
      tracked_slice_reg <= flit_slice[track_index];
      tracked_tag_reg   <= track_flit[TAG_LSB+:TAG_W];
      tracked_flit_reg  <= track_flit[CHECK_W-1:0];
    end
  end

  // Helpers: the tracked flit is still on its way, and unchanged wherever it is
  wire [AW-1:0] tracked_index = (tracked_agent_reg < NA) ? tracked_agent_reg : '0;
  wire [TAG_W-1:0] tracked_distance =
      tracked_tag_reg - expected_tag_reg[tracked_index][tracked_slice_reg];
  wire [AW+W-1:0] tracked_register = register_flit[tracked_slice_reg];
  wire tracked_in_register = register_valid[tracked_slice_reg] &&
      (tracked_register[AW+W-1-:AW] == tracked_agent_reg) &&
      (tracked_register[TAG_LSB+:TAG_W] == tracked_tag_reg);
  logic [DEPTH-1:0] tracked_queued;
  logic [DEPTH-1:0] tracked_intact;
  logic [ADDR_W-1:0] tracked_offset;
  integer entry;

  always_comb begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      tracked_offset = entry[ADDR_W-1:0] - queue_rd_ptr[tracked_index];
      tracked_queued[entry] = (tracked_offset < queue_count[tracked_index]) &&
          (queue_entry[tracked_index][entry][ENTRY_W-1-:3] == tracked_slice_reg) &&
          (queue_entry[tracked_index][entry][TAG_LSB+:TAG_W] == tracked_tag_reg);
      tracked_intact[entry] = queue_entry[tracked_index][entry][CHECK_W-1:0] == tracked_flit_reg;
    end
  end

  always_comb begin
    if (!rst) begin
      a_flit_intact :
      assert (!tracked_out || (tracked_slice_flit[CHECK_W-1:0] == tracked_flit_reg));
      h_tracked_agent : assert (!tracking_reg || (tracked_agent_reg < NA));
      h_tracked_on_way :
      assert (!tracking_reg ||
          (tracked_distance < outstanding_reg[tracked_index][tracked_slice_reg]));
      h_tracked_register :
      assert (!(tracking_reg && tracked_in_register) || (tracked_register[CHECK_W-1:0] == tracked_flit_reg));
      h_tracked_queued : assert (!tracking_reg || ((tracked_queued & ~tracked_intact) == '0));
      c_tracked_delivered :
      cover (tracked_out && (tracked_distance == '0) &&
          (outstanding_reg[tracked_index][tracked_slice_reg] > 1));
    end
  end

  // ---------------------------------------------------------------------------
  // No class waits on another: a slice input that is free takes a waiting
  // head of its class in the next cycle, whatever the other classes do

  generate
    for (s = 0; s < NS; s = s + 1) begin : g_advance
      logic   waiting;
      logic   waiting_reg;
      logic   free_reg;
      integer source;

      always_comb begin
        waiting = 1'b0;
        for (source = 0; source < NA; source = source + 1) begin
          if (head_valid[source] && (head_slice[source*3+:3] == s)) begin
            waiting = 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          waiting_reg <= 1'b0;
          free_reg    <= 1'b0;
        end else begin
          waiting_reg <= waiting;
          free_reg    <= !out_valid[s] || out_ready[s];
        end
      end

      always_comb begin
        if (!rst) begin
          a_advance : assert (!(waiting_reg && free_reg) || out_valid[s]);
        end
      end
    end
  endgenerate

  wire unused_ok = &{1'b0, m_snp_valid, m_snp_flit, m_drsp_valid, m_drsp_flit, m_ddat_valid,
      m_ddat_flit, s_snp_ready, s_drsp_ready, s_ddat_go, s_ddat_go_agent};

endmodule
