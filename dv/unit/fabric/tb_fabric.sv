// Unit test of hyl_fabric against credited agent models and slice models
`include "hyl_defs.vh"

module tb_fabric;

  localparam int NA = `HYL_NUM_AGENTS;
  localparam int NS = `HYL_NUM_SLICES;
  localparam int NC = `HYL_NUM_CORES;
  localparam int CLASSES = 4;
  localparam int DDAT_LATENCY = 2;
  localparam int WATCHDOG_CYCLES = 200000;

  localparam int REQ_IN_W = `HYL_AGENT_W + `HYL_REQ_W;
  localparam int URSP_IN_W = `HYL_AGENT_W + `HYL_URSP_W;
  localparam int SRSP_IN_W = `HYL_AGENT_W + `HYL_SRSP_W;
  localparam int UDAT_IN_W = `HYL_AGENT_W + `HYL_UDAT_W;
  localparam int SNP_IN_W = `HYL_CORE_W + `HYL_SNP_W;
  localparam int DRSP_IN_W = `HYL_AGENT_W + `HYL_DRSP_W;

  // Class numbers, upstream and downstream
  localparam int REQ = 0;
  localparam int URSP = 1;
  localparam int SRSP = 2;
  localparam int UDAT = 3;
  localparam int SNP = 0;
  localparam int DRSP = 1;
  localparam int DDAT = 2;

  typedef logic [299:0] flit_t;

  // Depths the fabric hands out, and the destinations' own buffers. The I/O
  // bridge (agent 8) takes no snoops and offers four response and four data
  // credits.
  localparam int IO_AGENT = NA - 1;
  int up_depth[CLASSES] = '{2, 2, 2, 2};
  int down_depth[3] = '{4, 63, 8};
  int io_down_depth[3] = '{0, 4, 4};

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  // DUT ports
  logic [NS-1:0] slice_init_done;
  logic [NA-1:0] s_req_valid;
  logic [NA*`HYL_REQ_W-1:0] s_req_flit;
  wire [NA-1:0] s_req_credit;
  logic [NA-1:0] s_ursp_valid;
  logic [NA*`HYL_URSP_W-1:0] s_ursp_flit;
  wire [NA-1:0] s_ursp_credit;
  logic [NA-1:0] s_srsp_valid;
  logic [NA*`HYL_SRSP_W-1:0] s_srsp_flit;
  wire [NA-1:0] s_srsp_credit;
  logic [NA-1:0] s_udat_valid;
  logic [NA*`HYL_UDAT_W-1:0] s_udat_flit;
  wire [NA-1:0] s_udat_credit;
  wire [NC-1:0] m_snp_valid;
  wire [NC*`HYL_SNP_W-1:0] m_snp_flit;
  logic [NC-1:0] m_snp_credit;
  wire [NA-1:0] m_drsp_valid;
  wire [NA*`HYL_DRSP_W-1:0] m_drsp_flit;
  logic [NA-1:0] m_drsp_credit;
  wire [NA-1:0] m_ddat_valid;
  wire [NA*`HYL_DDAT_W-1:0] m_ddat_flit;
  logic [NA-1:0] m_ddat_credit;
  wire [NS-1:0] m_req_valid;
  logic [NS-1:0] m_req_ready;
  wire [NS*REQ_IN_W-1:0] m_req_flit;
  wire [NS-1:0] m_ursp_valid;
  logic [NS-1:0] m_ursp_ready;
  wire [NS*URSP_IN_W-1:0] m_ursp_flit;
  wire [NS-1:0] m_srsp_valid;
  logic [NS-1:0] m_srsp_ready;
  wire [NS*SRSP_IN_W-1:0] m_srsp_flit;
  wire [NS-1:0] m_udat_valid;
  logic [NS-1:0] m_udat_ready;
  wire [NS*UDAT_IN_W-1:0] m_udat_flit;
  logic [NS-1:0] s_snp_valid;
  wire [NS-1:0] s_snp_ready;
  logic [NS*SNP_IN_W-1:0] s_snp_flit;
  logic [NS-1:0] s_drsp_valid;
  wire [NS-1:0] s_drsp_ready;
  logic [NS*DRSP_IN_W-1:0] s_drsp_flit;
  logic [NS*NA-1:0] s_ddat_req;
  wire [NS-1:0] s_ddat_go;
  wire [NS*`HYL_AGENT_W-1:0] s_ddat_go_agent;
  logic [NS-1:0] s_ddat_valid;
  logic [NS*`HYL_DDAT_W-1:0] s_ddat_flit;

  hyl_fabric u_fabric (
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

  // Test controls, set by the sequence below
  int up_rate[CLASSES];  // percent chance per cycle that an agent with a credit sends
  int up_target[CLASSES];  // -1 any slice, else every flit of the class goes to this slice
  int ready_rate[CLASSES];  // percent chance per cycle that a slice takes a flit
  int snp_rate;
  int drsp_rate;
  int line_rate;  // percent chance per cycle that a slice gets a new read line
  int line_queue;  // read lines a slice may hold
  int line_dests;  // destinations of read lines are 0 .. line_dests - 1
  int drain_rate[3];  // percent chance per cycle that a destination frees a slot
  bit [NA-1:0] up_agents;  // agents that send upstream
  int line_dest_only;  // -1 any, else every read line goes to this agent
  int drsp_dest_only;  // -1 any, else every response goes to this agent
  bit probe_req;
  bit probe_ddat;
  bit [NS-1:0] line_slices;  // slices that get new read lines
  int stuck_dest;  // -1 none, else this agent stops draining read data
  bit burst_request;  // give burst_slice one line for every core at once
  bit burst_done;
  int burst_slice;
  int renew_slice;  // -1 none, else a new line for renew_dest in the cycle of each go
  int renew_dest;
  int renew_left;

  // Scoreboards, flattened: up [class][agent][slice], down [class][slice][dest]
  flit_t up_expected[CLASSES*NA*NS][$];
  flit_t down_expected[3*NS*NA][$];

  // Agent state
  int agent_credits[CLASSES][NA];

  // Slice state
  int init_wait[NS];
  bit snp_busy[NS];
  bit drsp_busy[NS];
  int lines_pending[NS][NA];
  int lines_total[NS];
  flit_t beat_schedule[NS][4];
  bit beat_scheduled[NS][4];
  int line_serial;

  // Destination state
  int occupancy[3][NA];
  int credits_owed[3][NA];
  bit mid_line[NA];
  logic [`HYL_SLICE_W-1:0] mid_line_slice[NA];

  // Statistics
  longint now;
  int delivered_up[CLASSES][NA];
  int delivered_class[CLASSES];
  int io_up_seen[CLASSES][NS];
  int io_down_seen[3][NS];
  int delivered_down[3];
  int core_beats;
  int dest_beats[NA];
  int ddat_lines[NS][NA];
  longint go_cycle[NS][$];
  int go_dest[NS][$];
  int errors;
  longint probe_sent;
  longint probe_seen;
  longint probe_req_cycle;
  longint probe_go_cycle;
  longint probe_beat_cycle;
  int probe_slice;
  int probe_dest;

  function automatic logic [`HYL_SLICE_W-1:0] slice_of(input logic [`HYL_LINE_W-1:0] line);
    logic [`HYL_SLICE_W-1:0] slice;
    slice = '0;
    for (int k = 0; k < 14; k++) begin
      for (int i = 0; i < 3; i++) begin
        slice[i] = slice[i] ^ line[3*k+i];
      end
    end
    return slice;
  endfunction

  function automatic logic [`HYL_LINE_W-1:0] random_line(input int target);
    logic [`HYL_LINE_W-1:0] line;
    line = `HYL_LINE_W'({$urandom(), $urandom()});
    if (target >= 0) begin
      // line bits 2:0 each feed one slice bit
      line[2:0] = line[2:0] ^ slice_of(line) ^ target[2:0];
    end
    return line;
  endfunction

  function automatic logic [255:0] random_beat();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  function automatic bit pick(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // An upstream flit of one class and the slice it must reach
  task automatic make_up_flit(input int cls, input int target, output flit_t flit,
                              output int slice);
    logic [`HYL_LINE_W-1:0] line;
    logic [1:0] op;
    logic [`HYL_SLICE_W-1:0] field;
    field = (target >= 0) ? target[2:0] : 3'($urandom_range(NS - 1));
    flit  = '0;
    case (cls)
      REQ: begin
        line = random_line(target);
        flit[`HYL_REQ_W-1:0] = {2'($urandom()), 6'($urandom()), line, 3'($urandom_range(6))};
        slice = int'(slice_of(line));
      end
      URSP: begin
        op = 2'($urandom());
        if (op[1]) begin
          flit[`HYL_URSP_W-1:0] = {5'($urandom()), field, 42'd0, op};
          slice = int'(field);
        end else begin
          line = random_line(target);
          flit[`HYL_URSP_W-1:0] = {5'd0, 3'd0, line, op};
          slice = int'(slice_of(line));
        end
      end
      SRSP: begin
        flit[`HYL_SRSP_W-1:0] = {4'($urandom()), 5'($urandom()), field, 1'($urandom())};
        slice = int'(field);
      end
      default: begin
        flit[`HYL_UDAT_W-1:0] = {
          random_beat(), 1'($urandom()), 5'($urandom()), field, 2'($urandom_range(2))
        };
        slice = int'(field);
      end
    endcase
  endtask

  function automatic int up_index(input int cls, input int agent, input int slice);
    return (cls * NA + agent) * NS + slice;
  endfunction

  function automatic int down_index(input int cls, input int slice, input int dest);
    return (cls * NS + slice) * NA + dest;
  endfunction

  function automatic int depth_of(input int cls, input int dest);
    if (dest == IO_AGENT) return io_down_depth[cls];
    return (cls == SNP && dest >= NC) ? 0 : down_depth[cls];
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", now, message);
  endtask

  // Check a flit that reached a slice
  task automatic slice_receives(input int cls, input int slice, input flit_t flit, input int width);
    int agent;
    int index;
    flit_t expected;
    flit_t payload_mask;
    payload_mask = (flit_t'(1) << (width - `HYL_AGENT_W)) - 1;
    agent = int'((flit >> (width - `HYL_AGENT_W)) & flit_t'(4'hf));
    if (agent >= NA) begin
      fail($sformatf("slice %0d class %0d: bad source agent %0d", slice, cls, agent));
      return;
    end
    index = up_index(cls, agent, slice);
    if (up_expected[index].size() == 0) begin
      fail($sformatf("slice %0d class %0d: unexpected flit from agent %0d", slice, cls, agent));
      return;
    end
    expected = up_expected[index].pop_front();
    if (((flit ^ expected) & payload_mask) != '0) begin
      fail($sformatf("slice %0d class %0d: flit from agent %0d differs", slice, cls, agent));
    end
    delivered_up[cls][agent]++;
    delivered_class[cls]++;
    if (agent == IO_AGENT) io_up_seen[cls][slice]++;
    if (probe_sent >= 0 && cls == REQ && probe_seen < 0) begin
      probe_seen = now - 1;
    end
  endtask

  // Check a flit that reached a destination
  task automatic dest_receives(input int cls, input int dest, input flit_t flit, input int slice);
    int index;
    flit_t expected;
    index = down_index(cls, slice, dest);
    if (down_expected[index].size() == 0) begin
      fail($sformatf("agent %0d class %0d: unexpected flit from slice %0d", dest, cls, slice));
      return;
    end
    expected = down_expected[index].pop_front();
    if (flit != expected) begin
      fail($sformatf("agent %0d class %0d: flit from slice %0d differs", dest, cls, slice));
    end
    occupancy[cls][dest]++;
    if (occupancy[cls][dest] > depth_of(cls, dest)) begin
      fail($sformatf("agent %0d class %0d: buffer overrun", dest, cls));
    end
    delivered_down[cls]++;
    if (dest == IO_AGENT) io_down_seen[cls][slice]++;
  endtask

  task automatic reset_models();
    for (int i = 0; i < CLASSES * NA * NS; i++) up_expected[i].delete();
    for (int i = 0; i < 3 * NS * NA; i++) down_expected[i].delete();
    for (int c = 0; c < CLASSES; c++) begin
      for (int a = 0; a < NA; a++) agent_credits[c][a] = 0;
    end
    for (int s = 0; s < NS; s++) begin
      init_wait[s] = 20 + $urandom_range(200);
      snp_busy[s] = 1'b0;
      drsp_busy[s] = 1'b0;
      lines_total[s] = 0;
      for (int d = 0; d < NA; d++) lines_pending[s][d] = 0;
      for (int k = 0; k < 4; k++) beat_scheduled[s][k] = 1'b0;
    end
    for (int c = 0; c < 3; c++) begin
      for (int d = 0; d < NA; d++) begin
        occupancy[c][d] = 0;
        credits_owed[c][d] = depth_of(c, d);
      end
    end
    for (int d = 0; d < NA; d++) mid_line[d] = 1'b0;
    slice_init_done <= '0;
    s_req_valid <= '0;
    s_ursp_valid <= '0;
    s_srsp_valid <= '0;
    s_udat_valid <= '0;
    m_snp_credit <= '0;
    m_drsp_credit <= '0;
    m_ddat_credit <= '0;
    m_req_ready <= '0;
    m_ursp_ready <= '0;
    m_srsp_ready <= '0;
    m_udat_ready <= '0;
    s_snp_valid <= '0;
    s_drsp_valid <= '0;
    s_ddat_req <= '0;
    s_ddat_valid <= '0;
  endtask

  // All models run on one clock edge so they never race each other
  always @(posedge clk) begin
    now++;
    if (rst) begin
      reset_models();
    end else begin
      // Slice initialization
      for (int s = 0; s < NS; s++) begin
        if (init_wait[s] > 0) begin
          init_wait[s]--;
        end
        slice_init_done[s] <= (init_wait[s] == 0);
      end

      // Agents: credits back, then new flits
      for (int a = 0; a < NA; a++) begin
        logic [3:0] credit_in;
        credit_in = {s_udat_credit[a], s_srsp_credit[a], s_ursp_credit[a], s_req_credit[a]};
        for (int c = 0; c < CLASSES; c++) begin
          if (credit_in[c]) begin
            if (slice_init_done != '1) begin
              fail($sformatf("agent %0d class %0d: credit before every slice is up", a, c));
            end
            agent_credits[c][a]++;
            if (agent_credits[c][a] > up_depth[c]) begin
              fail($sformatf("agent %0d class %0d: more credits than depth", a, c));
            end
          end
        end
      end
      for (int a = 0; a < NA; a++) begin
        for (int c = 0; c < CLASSES; c++) begin
          bit send;
          flit_t flit;
          int slice;
          send = up_agents[a] && (agent_credits[c][a] > 0) && pick(up_rate[c]);
          if (c == REQ && a == 0 && probe_req && agent_credits[c][a] > 0 && probe_sent < 0) begin
            send = 1'b1;
          end
          if (send) begin
            make_up_flit(c, up_target[c], flit, slice);
            agent_credits[c][a]--;
            up_expected[up_index(c, a, slice)].push_back(flit);
            if (c == REQ && a == 0 && probe_req && probe_sent < 0) begin
              probe_sent = now;
            end
          end
          case (c)
            REQ: begin
              s_req_valid[a] <= send;
              s_req_flit[a*`HYL_REQ_W+:`HYL_REQ_W] <= flit[`HYL_REQ_W-1:0];
            end
            URSP: begin
              s_ursp_valid[a] <= send;
              s_ursp_flit[a*`HYL_URSP_W+:`HYL_URSP_W] <= flit[`HYL_URSP_W-1:0];
            end
            SRSP: begin
              s_srsp_valid[a] <= send;
              s_srsp_flit[a*`HYL_SRSP_W+:`HYL_SRSP_W] <= flit[`HYL_SRSP_W-1:0];
            end
            default: begin
              s_udat_valid[a] <= send;
              s_udat_flit[a*`HYL_UDAT_W+:`HYL_UDAT_W] <= flit[`HYL_UDAT_W-1:0];
            end
          endcase
        end
      end

      // Slices: upstream sinks
      for (int s = 0; s < NS; s++) begin
        if (m_req_valid[s] && m_req_ready[s]) begin
          slice_receives(REQ, s, flit_t'(m_req_flit[s*REQ_IN_W+:REQ_IN_W]), REQ_IN_W);
        end
        if (m_ursp_valid[s] && m_ursp_ready[s]) begin
          slice_receives(URSP, s, flit_t'(m_ursp_flit[s*URSP_IN_W+:URSP_IN_W]), URSP_IN_W);
        end
        if (m_srsp_valid[s] && m_srsp_ready[s]) begin
          slice_receives(SRSP, s, flit_t'(m_srsp_flit[s*SRSP_IN_W+:SRSP_IN_W]), SRSP_IN_W);
        end
        if (m_udat_valid[s] && m_udat_ready[s]) begin
          slice_receives(UDAT, s, flit_t'(m_udat_flit[s*UDAT_IN_W+:UDAT_IN_W]), UDAT_IN_W);
        end
        m_req_ready[s]  <= pick(ready_rate[REQ]);
        m_ursp_ready[s] <= pick(ready_rate[URSP]);
        m_srsp_ready[s] <= pick(ready_rate[SRSP]);
        m_udat_ready[s] <= pick(ready_rate[UDAT]);
      end

      // Slices: snoops and responses, held until taken
      for (int s = 0; s < NS; s++) begin
        logic [SNP_IN_W-1:0] snp;
        logic [DRSP_IN_W-1:0] drsp;
        int index;
        snp  = s_snp_flit[s*SNP_IN_W+:SNP_IN_W];
        drsp = s_drsp_flit[s*DRSP_IN_W+:DRSP_IN_W];
        if (snp_busy[s] && s_snp_ready[s]) begin
          index = down_index(SNP, s, int'(snp[SNP_IN_W-1-:`HYL_CORE_W]));
          down_expected[index].push_back(flit_t'(snp[`HYL_SNP_W-1:0]));
          snp_busy[s] = 1'b0;
        end
        if (drsp_busy[s] && s_drsp_ready[s]) begin
          index = down_index(DRSP, s, int'(drsp[DRSP_IN_W-1-:`HYL_AGENT_W]));
          down_expected[index].push_back(flit_t'(drsp[`HYL_DRSP_W-1:0]));
          drsp_busy[s] = 1'b0;
        end
        if (!snp_busy[s] && pick(snp_rate)) begin
          snp_busy[s] = 1'b1;
          snp = {
            3'($urandom_range(NC - 1)), 5'($urandom()), 3'(s), random_line(-1), 2'($urandom())
          };
          s_snp_flit[s*SNP_IN_W+:SNP_IN_W] <= snp;
        end
        if (!drsp_busy[s] && pick(drsp_rate)) begin
          drsp_busy[s] = 1'b1;
          drsp = {
            4'((drsp_dest_only >= 0) ? drsp_dest_only : $urandom_range(NA - 1)),
            1'($urandom()),
            5'($urandom()),
            3'(s),
            6'($urandom()),
            2'($urandom())
          };
          s_drsp_flit[s*DRSP_IN_W+:DRSP_IN_W] <= drsp;
        end
        s_snp_valid[s]  <= snp_busy[s];
        s_drsp_valid[s] <= drsp_busy[s];
      end

      // Slices: read data
      for (int s = 0; s < NS; s++) begin
        int dest;
        s_ddat_valid[s] <= beat_scheduled[s][0];
        s_ddat_flit[s*`HYL_DDAT_W+:`HYL_DDAT_W] <= beat_schedule[s][0][`HYL_DDAT_W-1:0];
        for (int k = 0; k < 3; k++) begin
          beat_schedule[s][k]  = beat_schedule[s][k+1];
          beat_scheduled[s][k] = beat_scheduled[s][k+1];
        end
        beat_scheduled[s][3] = 1'b0;
        if (s_ddat_go[s]) begin
          dest = int'(s_ddat_go_agent[s*`HYL_AGENT_W+:`HYL_AGENT_W]);
          if (dest >= NA || !s_ddat_req[s*NA+dest] || lines_pending[s][dest] == 0) begin
            fail($sformatf("slice %0d matched to agent %0d without a line for it", s, dest));
          end else begin
            logic [255:0] data;
            lines_pending[s][dest]--;
            lines_total[s]--;
            go_cycle[s].push_back(now - 1);
            go_dest[s].push_back(dest);
            if (s == renew_slice && dest == renew_dest && renew_left > 0) begin
              lines_pending[s][dest]++;
              lines_total[s]++;
              renew_left--;
            end
            line_serial++;
            data = random_beat();
            data[31:0] = line_serial;
            for (int beat = 0; beat < 2; beat++) begin
              flit_t flit;
              flit = '0;
              flit[`HYL_DDAT_W-1:0] = {
                data, 1'(beat), 1'b0, 2'($urandom()), 5'($urandom()), 3'(s), 6'($urandom())
              };
              beat_schedule[s][DDAT_LATENCY-2+beat] = flit;
              beat_scheduled[s][DDAT_LATENCY-2+beat] = 1'b1;
              down_expected[down_index(DDAT, s, dest)].push_back(flit);
            end
            if (probe_ddat && probe_go_cycle < 0) begin
              probe_go_cycle = now - 1;
            end
          end
        end
        if (burst_request && !burst_done && s == burst_slice) begin
          for (int d = 0; d < NC; d++) lines_pending[s][d]++;
          lines_total[s] += NC;
          burst_done = 1'b1;
        end
        if (line_slices[s] && lines_total[s] < line_queue && pick(line_rate)) begin
          dest = (line_dest_only >= 0) ? line_dest_only : $urandom_range(line_dests - 1);
          lines_pending[s][dest]++;
          lines_total[s]++;
        end
        if (probe_ddat && probe_req_cycle < 0 && s == probe_slice) begin
          lines_pending[s][probe_dest]++;
          lines_total[s]++;
          probe_req_cycle = now;
        end
        for (int d = 0; d < NA; d++) begin
          s_ddat_req[s*NA+d] <= (lines_pending[s][d] > 0);
        end
      end

      // Destinations: check, drain and return credits
      for (int d = 0; d < NA; d++) begin
        logic [2:0] credit_out;
        if (d < NC && m_snp_valid[d]) begin
          logic [`HYL_SNP_W-1:0] snp;
          snp = m_snp_flit[d*`HYL_SNP_W+:`HYL_SNP_W];
          dest_receives(SNP, d, flit_t'(snp), int'(snp[`HYL_SNP_SLICE]));
        end
        if (m_drsp_valid[d]) begin
          logic [`HYL_DRSP_W-1:0] drsp;
          drsp = m_drsp_flit[d*`HYL_DRSP_W+:`HYL_DRSP_W];
          dest_receives(DRSP, d, flit_t'(drsp), int'(drsp[`HYL_DRSP_SLICE]));
        end
        if (m_ddat_valid[d]) begin
          logic [`HYL_DDAT_W-1:0] beat;
          beat = m_ddat_flit[d*`HYL_DDAT_W+:`HYL_DDAT_W];
          dest_receives(DDAT, d, flit_t'(beat), int'(beat[`HYL_DDAT_SLICE]));
          if (beat[`HYL_DDAT_BEAT] != mid_line[d] ||
              (mid_line[d] && beat[`HYL_DDAT_SLICE] != mid_line_slice[d])) begin
            fail($sformatf("agent %0d: beats of a line not back to back", d));
          end
          mid_line[d] = !beat[`HYL_DDAT_BEAT];
          mid_line_slice[d] = beat[`HYL_DDAT_SLICE];
          if (d < NC) core_beats++;
          dest_beats[d]++;
          if (!beat[`HYL_DDAT_BEAT]) ddat_lines[beat[`HYL_DDAT_SLICE]][d]++;
          if (probe_ddat && probe_beat_cycle < 0 && d == probe_dest) begin
            probe_beat_cycle = now - 1;
          end
        end else if (mid_line[d]) begin
          fail($sformatf("agent %0d: beat 1 missing", d));
          mid_line[d] = 1'b0;
        end
        for (int c = 0; c < 3; c++) begin
          if (occupancy[c][d] > 0 && pick(drain_rate[c]) && !(c == DDAT && d == stuck_dest)) begin
            occupancy[c][d]--;
            credits_owed[c][d]++;
          end
          credit_out[c] = (credits_owed[c][d] > 0);
          if (credit_out[c]) credits_owed[c][d]--;
        end
        if (d < NC) m_snp_credit[d] <= credit_out[SNP];
        m_drsp_credit[d] <= credit_out[DRSP];
        m_ddat_credit[d] <= credit_out[DDAT];
      end
    end
  end

  // Helpers for the sequence
  task automatic set_traffic(input int up, input int ready, input int down, input int lines);
    for (int c = 0; c < CLASSES; c++) begin
      up_rate[c] = up;
      up_target[c] = -1;
      ready_rate[c] = ready;
    end
    snp_rate = down;
    drsp_rate = down;
    line_rate = lines;
    line_queue = 8;
    line_dests = NA;
    up_agents = '1;
    line_dest_only = -1;
    drsp_dest_only = -1;
    line_slices = '1;
    stuck_dest = -1;
    for (int c = 0; c < 3; c++) drain_rate[c] = 60;
  endtask

  task automatic clear_counts();
    for (int s = 0; s < NS; s++) begin
      go_cycle[s].delete();
      go_dest[s].delete();
      for (int d = 0; d < NA; d++) ddat_lines[s][d] = 0;
    end
    for (int d = 0; d < NA; d++) dest_beats[d] = 0;
    core_beats = 0;
  endtask

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int outstanding();
    int total;
    total = 0;
    for (int i = 0; i < CLASSES * NA * NS; i++) total += up_expected[i].size();
    for (int i = 0; i < 3 * NS * NA; i++) total += down_expected[i].size();
    for (int s = 0; s < NS; s++) begin
      total += lines_total[s];
      total += int'(snp_busy[s]) + int'(drsp_busy[s]);
    end
    return total;
  endfunction

  task automatic drain(input string phase);
    int waited;
    set_traffic(0, 100, 0, 0);
    for (int c = 0; c < 3; c++) drain_rate[c] = 100;
    waited = 0;
    while (outstanding() != 0 && waited < 5000) begin
      cycles(1);
      waited++;
    end
    cycles(20);
    if (outstanding() != 0) begin
      fail($sformatf("%s: %0d messages never arrived", phase, outstanding()));
    end
    for (int c = 0; c < CLASSES; c++) begin
      for (int a = 0; a < NA; a++) begin
        if (agent_credits[c][a] != up_depth[c]) begin
          fail($sformatf(
               "%s: agent %0d class %0d ends with %0d of %0d credits",
               phase,
               a,
               c,
               agent_credits[c][a],
               up_depth[c]
               ));
        end
      end
    end
  endtask

  task automatic apply_reset(input int length);
    @(posedge clk);
    rst <= 1'b1;
    cycles(length);
    rst <= 1'b0;
  endtask

  task automatic wait_init(input bit check_credits);
    int waited;
    waited = 0;
    while (slice_init_done != '1 && waited < 1000) begin
      cycles(1);
      waited++;
    end
    cycles(20);
    for (int c = 0; c < CLASSES; c++) begin
      for (int a = 0; a < NA; a++) begin
        if (check_credits && agent_credits[c][a] != up_depth[c]) begin
          fail($sformatf(
               "init: agent %0d class %0d got %0d of %0d credits",
               a,
               c,
               agent_credits[c][a],
               up_depth[c]
               ));
        end
      end
    end
  endtask

  // Watchdog
  initial begin
    cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // Sequence
  initial begin
    int  window;
    int  least;
    int  most;
    real utilisation;

    now = 0;
    errors = 0;
    line_serial = 0;
    probe_sent = -1;
    probe_seen = -1;
    probe_req_cycle = -1;
    probe_go_cycle = -1;
    probe_beat_cycle = -1;
    probe_req = 1'b0;
    probe_ddat = 1'b0;
    burst_request = 1'b0;
    burst_done = 1'b0;
    burst_slice = 0;
    renew_slice = -1;
    renew_dest = 0;
    renew_left = 0;
    set_traffic(0, 100, 0, 0);

    // Reset and initialization
    apply_reset(5);
    wait_init(1'b1);

    // Unloaded latency
    probe_req = 1'b1;
    up_target[REQ] = 3;
    cycles(10);
    probe_req   = 1'b0;
    probe_slice = 2;
    probe_dest  = 5;
    probe_ddat  = 1'b1;
    cycles(15);
    probe_ddat = 1'b0;
    if (probe_seen - probe_sent != 2) begin
      fail($sformatf(
           "request took %0d cycles from core port to slice input, expected 2",
           probe_seen - probe_sent
           ));
    end
    if (probe_go_cycle - probe_req_cycle != 2 || probe_beat_cycle - probe_req_cycle != 5) begin
      fail($sformatf(
           "read data: go after %0d cycles, first beat after %0d, expected 2 and 5",
           probe_go_cycle - probe_req_cycle,
           probe_beat_cycle - probe_req_cycle
           ));
    end
    $display("latency: request core port to slice input %0d cycles", probe_seen - probe_sent);
    $display("latency: read-data request to go %0d, to first beat on the core port %0d",
             probe_go_cycle - probe_req_cycle, probe_beat_cycle - probe_req_cycle);
    drain("latency");

    // Random traffic with backpressure on every class
    set_traffic(30, 60, 40, 30);
    cycles(3000);
    drain("random");

    // Fairness: every agent streams requests and data into slice 5
    set_traffic(0, 100, 0, 0);
    up_rate[REQ] = 100;
    up_target[REQ] = 5;
    up_rate[UDAT] = 100;
    up_target[UDAT] = 5;
    ready_rate[REQ] = 50;
    cycles(200);
    for (int c = 0; c < CLASSES; c++) begin
      for (int a = 0; a < NA; a++) delivered_up[c][a] = 0;
    end
    cycles(1800);
    foreach (up_target[c]) begin
      if (c == REQ || c == UDAT) begin
        least = delivered_up[c][0];
        most  = delivered_up[c][0];
        for (int a = 1; a < NA; a++) begin
          least = (delivered_up[c][a] < least) ? delivered_up[c][a] : least;
          most  = (delivered_up[c][a] > most) ? delivered_up[c][a] : most;
        end
        $display("fairness: class %0d into one slice, %0d to %0d flits per agent", c, least, most);
        if (most - least > 2 || least == 0) begin
          fail($sformatf("fairness: class %0d spread %0d to %0d", c, least, most));
        end
      end
    end
    drain("fairness");

    // Read-data throughput, uniform destinations over the eight cores
    set_traffic(0, 100, 0, 100);
    line_dests = NC;
    line_queue = 16;
    for (int c = 0; c < 3; c++) drain_rate[c] = 100;
    cycles(200);
    core_beats = 0;
    window = 4000;
    cycles(window);
    utilisation = real'(core_beats) / real'(NC * window);
    $display("throughput: read-data utilisation of the eight core ports %0.1f%%",
             100.0 * utilisation);
    if (utilisation < 0.8) begin
      fail($sformatf("throughput: utilisation %0.3f under 0.8", utilisation));
    end
    drain("throughput");

    // Read data: one core fed by every slice takes a line every two cycles,
    // and every slice gets at least its turns on top
    set_traffic(0, 100, 0, 100);
    line_dest_only = 3;
    line_queue = 4;
    for (int c = 0; c < 3; c++) drain_rate[c] = 100;
    cycles(100);
    clear_counts();
    window = 2000;
    cycles(window);
    least = ddat_lines[0][3];
    most  = ddat_lines[0][3];
    for (int s = 1; s < NS; s++) begin
      least = (ddat_lines[s][3] < least) ? ddat_lines[s][3] : least;
      most  = (ddat_lines[s][3] > most) ? ddat_lines[s][3] : most;
    end
    utilisation = real'(dest_beats[3]) / real'(window);
    $display("one core: port busy %0.1f%%, %0d to %0d lines per slice", 100.0 * utilisation, least,
             most);
    if (utilisation < 0.95 || least < window / (2 * NA) - 2) begin
      fail($sformatf(
           "one core: port busy %0.3f, lines per slice %0d to %0d", utilisation, least, most));
    end
    drain("one core");

    // Read data: one slice with a line for every core sends them back to back
    set_traffic(0, 100, 0, 0);
    for (int c = 0; c < 3; c++) drain_rate[c] = 100;
    clear_counts();
    burst_slice = 6;
    burst_done = 1'b0;
    burst_request = 1'b1;
    cycles(40);
    burst_request = 1'b0;
    if (go_cycle[6].size() != NC) begin
      fail($sformatf("one slice: %0d of %0d lines matched", go_cycle[6].size(), NC));
    end else begin
      for (int k = 1; k < NC; k++) begin
        if (go_cycle[6][k] - go_cycle[6][k-1] != 2) begin
          fail($sformatf(
               "one slice: go %0d came %0d cycles after the one before",
               k,
               go_cycle[6][k] - go_cycle[6][k-1]
               ));
        end
      end
    end
    $display("one slice: %0d lines to %0d cores in %0d cycles from first to last go",
             go_cycle[6].size(), NC, go_cycle[6][$] - go_cycle[6][0]);
    drain("one slice");

    // Read data: one slice saturated alone over every core
    set_traffic(0, 100, 0, 100);
    line_slices = NS'(1) << 4;
    line_dests  = NC;
    line_queue  = 16;
    for (int c = 0; c < 3; c++) drain_rate[c] = 100;
    cycles(100);
    clear_counts();
    window = 2000;
    cycles(window);
    utilisation = real'(2 * go_cycle[4].size()) / real'(window);
    $display("one slice: output busy %0.1f%% over random cores", 100.0 * utilisation);
    if (utilisation < 0.85) begin
      fail($sformatf("one slice: output busy %0.3f", utilisation));
    end
    drain("one slice stream");

    // Read data: a request raised again in the cycle of its go is served
    // again, and the request that the go took is never served twice
    set_traffic(0, 100, 0, 0);
    for (int c = 0; c < 3; c++) drain_rate[c] = 100;
    clear_counts();
    renew_slice = 1;
    renew_dest  = 2;
    renew_left  = 3;
    @(posedge clk);
    lines_pending[1][2]++;
    lines_total[1]++;
    cycles(40);
    renew_slice = -1;
    if (go_cycle[1].size() != 4) begin
      fail($sformatf("renewed request: %0d of 4 lines matched", go_cycle[1].size()));
    end else begin
      for (int k = 1; k < 4; k++) begin
        if (go_dest[1][k] != 2 || go_cycle[1][k] - go_cycle[1][k-1] != 3) begin
          fail($sformatf(
               "renewed request: go %0d to agent %0d after %0d cycles",
               k,
               go_dest[1][k],
               go_cycle[1][k] - go_cycle[1][k-1]
               ));
        end
      end
    end
    drain("renewed request");

    // Read data: a core that stops taking data gets no line past its credits,
    // and the others go on
    set_traffic(0, 100, 0, 40);
    line_dests = NC;
    line_queue = 64;
    for (int c = 0; c < 3; c++) drain_rate[c] = 100;
    stuck_dest = 5;
    cycles(100);
    clear_counts();
    window = 600;
    cycles(window);
    $display("no credits: core 5 took %0d beats, the other cores %0d", dest_beats[5],
             core_beats - dest_beats[5]);
    if (dest_beats[5] != 0 || occupancy[DDAT][5] != down_depth[DDAT]) begin
      fail($sformatf(
           "no credits: core 5 holds %0d beats and took %0d more", occupancy[DDAT][5], dest_beats[5]
           ));
    end
    if (core_beats - dest_beats[5] < 4 * window) begin
      fail("no credits: the other cores waited on core 5");
    end
    stuck_dest = -1;
    drain("no credits");

    // Reset for one cycle with every slice streaming read data
    set_traffic(0, 100, 0, 100);
    line_dests = NA;
    cycles(333);
    apply_reset(1);
    wait_init(1'b0);
    cycles(500);
    drain("read-data reset");

    // The I/O bridge as agent 8: every class reaches every slice from it, and
    // responses and read data reach it from every slice at its own depths
    set_traffic(60, 80, 40, 40);
    up_agents = NA'(1) << IO_AGENT;
    line_dest_only = IO_AGENT;
    drsp_dest_only = IO_AGENT;
    snp_rate = 0;
    for (int s = 0; s < NS; s++) begin
      for (int c = 0; c < CLASSES; c++) io_up_seen[c][s] = 0;
      for (int c = 0; c < 3; c++) io_down_seen[c][s] = 0;
    end
    for (int c = 0; c < CLASSES; c++) begin
      for (int a = 0; a < NA; a++) delivered_up[c][a] = 0;
    end
    for (int c = 0; c < 3; c++) delivered_down[c] = 0;
    cycles(2000);
    for (int s = 0; s < NS; s++) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (io_up_seen[c][s] == 0) begin
          fail($sformatf("I/O agent: no class %0d flit reached slice %0d", c, s));
        end
      end
      if (io_down_seen[DRSP][s] == 0 || io_down_seen[DDAT][s] == 0) begin
        fail($sformatf("I/O agent: no response or read data from slice %0d", s));
      end
    end
    for (int a = 0; a < IO_AGENT; a++) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (delivered_up[c][a] != 0) fail($sformatf("I/O agent: agent %0d sent as well", a));
      end
    end
    $display("I/O agent: %0d requests, %0d read beats through the fabric",
             delivered_up[REQ][IO_AGENT], delivered_down[DDAT]);
    drain("io agent");

    // Cross-class blocking: data stalled at every slice, snoop credits withheld
    set_traffic(40, 100, 50, 40);
    ready_rate[UDAT] = 0;
    drain_rate[SNP]  = 0;
    cycles(300);
    for (int c = 0; c < CLASSES; c++) delivered_class[c] = 0;
    for (int c = 0; c < 3; c++) delivered_down[c] = 0;
    cycles(1000);
    $display(
        "blocking: with data and snoops stalled, %0d requests, %0d responses, %0d snoop responses, %0d downstream responses and %0d read beats moved",
        delivered_class[REQ], delivered_class[URSP], delivered_class[SRSP], delivered_down[DRSP],
        delivered_down[DDAT]);
    if (delivered_class[UDAT] != 0 || delivered_down[SNP] != 0) begin
      fail("blocking: a stalled class still moved");
    end
    if (delivered_class[REQ] < 500 || delivered_class[URSP] < 300 || delivered_class[SRSP] < 500 ||
        delivered_down[DRSP] < 300 || delivered_down[DDAT] < 300) begin
      fail("blocking: a class waited on a stalled one");
    end
    drain("blocking");

    // Reset in mid-traffic, then traffic again from the first cycle
    set_traffic(50, 70, 50, 50);
    cycles(700);
    apply_reset(3);
    wait_init(1'b0);
    cycles(2000);
    drain("reset");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
