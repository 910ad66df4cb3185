`include "hyl_defs.vh"

// Retirements and mask writes landing in each cycle of a new request's pass
module tb_tracker_align;

  parameter int SET_W = 4;
  parameter int TM_LIMIT = 64;
  parameter int TC_LIMIT = 32;
  parameter int REUSE_ROUNDS = 6;
  parameter int STREAM_ROUNDS = 4;
  parameter int COMPLETION_ROUNDS = 24;
  parameter int WATCHDOG = 600000;
  parameter int INCLUSIVE = 1;
  localparam int LAST_OFFSET = 10;

  // One term of the specification's retirement bound, 2 x Tm + 2 x Tc + 64,
  // taken at the limits that the models below are checked against
  localparam int STEP = 2 * TM_LIMIT + 2 * TC_LIMIT + 64;

  localparam logic [`HYL_COS_MASKS_W-1:0] COS_MASKS_START = {
    16'hffff, 16'h0010, 16'h0006, 16'h0001
  };

  `include "tracker_harness.svh"

  int seed = 1;
  int errors = 0;

  task automatic fail(string message);
    $error("seed %0d cycle %0d: %s", seed, cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Longest memory and core response times seen, against TM_LIMIT and TC_LIMIT
  int tm_seen = 0;
  int tc_seen = 0;

  function automatic void note_tm(int value);
    if (value > tm_seen) tm_seen = value;
  endfunction

  function automatic void note_tc(int value);
    if (value > tc_seen) tc_seen = value;
  endfunction

  // Memory model
  typedef struct {
    int due;
    int since;
    logic [4:0] id;
    logic [`HYL_LINE_W-1:0] line;
  } mem_op_t;

  mem_op_t read_queue[$];
  mem_op_t write_queue[$];
  int read_since = -1;
  int write_since = -1;
  int rdata_since = 0;

  always @(posedge clk) begin
    m_mem_rd_ready <= $urandom_range(0, 3) != 0;
    m_mem_wr_ready <= $urandom_range(0, 3) != 0;
  end

  always @(posedge clk) begin
    if (m_mem_rd_valid && (read_since < 0)) read_since = cycle;
    if (m_mem_wr_valid && (write_since < 0)) write_since = cycle;
    if (m_mem_rd_valid && m_mem_rd_ready) begin
      read_queue.push_back('{cycle + 20 + $urandom_range(0, 20), read_since, m_mem_rd_id,
                           m_mem_rd_line});
      read_since = -1;
    end
    if (m_mem_wr_valid && m_mem_wr_ready) begin
      mem[m_mem_wr_line] = m_mem_wr_data;
      write_queue.push_back('{cycle + 10 + $urandom_range(0, 20), write_since, m_mem_wr_id,
                            m_mem_wr_line});
      write_since = -1;
    end
  end

  always @(posedge clk) begin
    s_mem_wresp_valid <= 1'b0;
    if ((write_queue.size() > 0) && (write_queue[0].due <= cycle)) begin
      s_mem_wresp_valid <= 1'b1;
      s_mem_wresp_id <= write_queue[0].id;
      s_mem_wresp_err <= 1'b0;
      note_tm(cycle + 1 - write_queue[0].since);
      void'(write_queue.pop_front());
    end
  end

  always @(posedge clk) begin
    if (s_mem_rdata_valid && s_mem_rdata_ready) note_tm(cycle - rdata_since);
    if (!s_mem_rdata_valid || s_mem_rdata_ready) begin
      s_mem_rdata_valid <= 1'b0;
      foreach (read_queue[i]) begin
        if (read_queue[i].due <= cycle) begin
          s_mem_rdata_valid <= 1'b1;
          s_mem_rdata_id <= read_queue[i].id;
          s_mem_rdata <= mem_get(read_queue[i].line);
          s_mem_rdata_err <= 1'b0;
          rdata_since = read_queue[i].since;
          read_queue.delete(i);
          break;
        end
      end
    end
  end

  // Fabric stand-in. Each flit keeps the cycle from which its sender owes it,
  // so that the wait until the slice takes it counts in Tc.
  localparam int CH_REQ = 0;
  localparam int CH_URSP = 1;
  localparam int CH_SRSP = 2;
  localparam int CH_UDAT = 3;
  localparam int FLIT_W = `HYL_AGENT_W + `HYL_UDAT_W;

  typedef struct {
    logic [FLIT_W-1:0] flit;
    int since;
  } flit_t;

  typedef struct {
    int at;
    int channel;
    logic [FLIT_W-1:0] flit;
    int since;
  } send_t;

  flit_t queue[4] [$];
  send_t sends[$];

  // A send is pushed one cycle ahead, so that the slice samples it at the
  // edge named by its at field
  always @(posedge clk) begin
    automatic int k = 0;
    while (k < sends.size()) begin
      if (sends[k].at <= cycle + 1) begin
        queue[sends[k].channel].push_back('{sends[k].flit, sends[k].since});
        sends.delete(k);
      end else begin
        k++;
      end
    end
  end

  function automatic void send(int channel, logic [FLIT_W-1:0] flit, int at, int since);
    sends.push_back('{at, channel, flit, since});
  endfunction

  always @(posedge clk) begin
    if (s_req_valid && s_req_ready) void'(queue[CH_REQ].pop_front());
    if (s_ursp_valid && s_ursp_ready) begin
      note_tc(cycle - queue[CH_URSP][0].since);
      void'(queue[CH_URSP].pop_front());
    end
    if (s_srsp_valid && s_srsp_ready) begin
      note_tc(cycle - queue[CH_SRSP][0].since);
      void'(queue[CH_SRSP].pop_front());
    end
    if (s_udat_valid && s_udat_ready) begin
      note_tc(cycle - queue[CH_UDAT][0].since);
      void'(queue[CH_UDAT].pop_front());
    end
  end

  logic [3:0] head_valid;
  logic [FLIT_W-1:0] head[4];

  always_comb begin
    for (int channel = 0; channel < 4; channel++) begin
      head_valid[channel] = queue[channel].size() > 0;
      head[channel] = head_valid[channel] ? queue[channel][0].flit : '0;
    end
  end

  // Heads reach the ports one time unit after the edge that changed the
  // queues, so that no flop of the slice takes a flit in the edge that queued it
  assign #1 s_req_valid  = head_valid[CH_REQ];
  assign #1 s_req_flit   = head[CH_REQ][`HYL_AGENT_W+`HYL_REQ_W-1:0];
  assign #1 s_ursp_valid = head_valid[CH_URSP];
  assign #1 s_ursp_flit  = head[CH_URSP][`HYL_AGENT_W+`HYL_URSP_W-1:0];
  assign #1 s_srsp_valid = head_valid[CH_SRSP];
  assign #1 s_srsp_flit  = head[CH_SRSP][`HYL_AGENT_W+`HYL_SRSP_W-1:0];
  assign #1 s_udat_valid = head_valid[CH_UDAT];
  assign #1 s_udat_flit  = head[CH_UDAT][`HYL_AGENT_W+`HYL_UDAT_W-1:0];

  // Downstream readiness, with the longest refusal counted in Tc
  int snp_refused = 0;
  int drsp_refused = 0;

  always @(posedge clk) begin
    snp_refused  = (m_snp_valid && !m_snp_ready) ? snp_refused + 1 : 0;
    drsp_refused = (m_drsp_valid && !m_drsp_ready) ? drsp_refused + 1 : 0;
    note_tc(snp_refused);
    note_tc(drsp_refused);
    m_snp_ready  <= $urandom_range(0, 3) != 0;
    m_drsp_ready <= $urandom_range(0, 3) != 0;
  end

  // The read-data match of the harness starts here, behind the memory and
  // fabric models, because the simulator seeds each process by its place in
  // the module and those models keep their random streams this way
  initial match_requests();
  initial match_go();

  // Transactions
  typedef enum int {
    READ,
    IO_WRITE,
    MAINT
  } kind_t;

  typedef struct {
    kind_t kind;
    int agent;
    logic [2:0] op;
    logic [1:0] cos;
    int txid;
    logic [`HYL_LINE_W-1:0] line;
    int round;
    int rank;
    bit hold;
    int release_at;
    int arrive;
    int entry;
    int committed;
    int first_beat;
    int granted;
    int acked;
    int done;
    int retired;
    int ahead;
    int bound_steps;
    int set_park;
    logic [`HYL_MEM_DATA_W-1:0] value;
  } txn_t;

  txn_t txns[$];
  int by_txid[64];
  int by_entry[`HYL_ENTRIES];
  int set_busy[1 << SET_W];
  int round_release[int];
  int round_reads[int][$];
  int line_txn[logic [`HYL_LINE_W-1:0]];
  int last_arrival[logic [`HYL_LINE_W-1:0]];
  int round = 0;
  int requests_waiting = 0;

  // Retirement bound of the next requests, in units of STEP. The specification
  // allows 40 because up to 40 entries and slots can be ahead of an entry on
  // its line or set. In the set rounds we know how many are ahead (n) when a
  // request arrives, so we ask for (n + 1) x STEP, counted from its arrival or
  // from the release of the held entries, whichever is later (-1 below).
  int bound_steps = 40;
  int ack_latency = -1;

  function automatic string op_name(int index);
    if (txns[index].kind == MAINT) return "maintenance";
    case (txns[index].op)
      OP_READ_SHARED: return "ReadShared";
      OP_READ_UNIQUE: return "ReadUnique";
      OP_UPGRADE: return "Upgrade";
      OP_IO_WRITE_PART: return "IoWritePartial";
      OP_IO_WRITE_FULL: return "IoWriteFull";
      default: return "request";
    endcase
  endfunction

  function automatic string describe(int index);
    return $sformatf(
        "txn %0d (%s, agent %0d, line %h, set %0d, entry %0d, arrived %0d)",
        index,
        op_name(
            index
        ),
        txns[index].agent,
        txns[index].line,
        txns[index].line[SET_W-1:0],
        txns[index].entry,
        txns[index].arrive
    );
  endfunction

  // First data beats, by txid
  logic [`HYL_BEAT_W-1:0] beat0[64];

  // Evictions, one open per core from its send to its WbAck
  bit evict_open[8];
  bit evict_dirty[8];
  logic [`HYL_LINE_W-1:0] evict_line[8];
  logic [`HYL_MEM_DATA_W-1:0] evict_data[8];
  int evict_alloc[8];
  int evict_commit[8];

  // Completion counts
  int upgrade_commits = 0;
  int upgrade_comps = 0;
  int upgrade_data = 0;
  int evict_commits = 0;
  int wb_acks = 0;
  int buffer_snoops = 0;

  // Fresh lines of slice 0 in a chosen set, never requested before
  int tag_cursor[1 << SET_W];

  function automatic logic [`HYL_LINE_W-1:0] fresh_line(int set);
    logic [`HYL_LINE_W-1:0] line;
    do begin
      tag_cursor[set]++;
      line = (`HYL_LINE_W'(tag_cursor[set]) << SET_W) | `HYL_LINE_W'(set);
    end while (
    `HYL_SLICE_OF(line)
    != MY_SLICE);
    golden[line] = mem_get(line);
    return line;
  endfunction

  // CompAck or IoCommit, unless the transaction is held and not yet released
  function automatic void answer(int index);
    automatic int at;
    automatic int since = cycle;
    if (txns[index].hold && (txns[index].release_at < 0)) return;
    at = cycle + 1 + $urandom_range(0, 3);
    if (txns[index].hold && (txns[index].release_at > at)) begin
      at = txns[index].release_at;
      since = at - 1;
    end
    if (txns[index].kind == READ) begin
      send(CH_SRSP, FLIT_W'({
           4'(txns[index].agent), 1'b0, 1'b0, 2'b00, 5'(txns[index].entry), MY_SLICE, SRSP_ACK}),
           at, since);
    end else begin
      send(CH_URSP, FLIT_W'({IO_AGENT, 5'(txns[index].entry), MY_SLICE, 42'd0, URSP_IO_COMMIT}), at,
           since);
    end
  endfunction

  // I/O write data goes out with the grant. A held write sends its IoCommit
  // later, which the slice must take in either order.
  function automatic void io_data(int index);
    automatic int at = cycle + 1 + $urandom_range(0, 3);
    for (int word = 0; word < 16; word++) txns[index].value[32*word+:32] = $urandom;
    for (int beat = 0; beat < 2; beat++) begin
      send(CH_UDAT, FLIT_W'({
           IO_AGENT,
           txns[index].value[256*beat+:256],
           1'(beat),
           5'(txns[index].entry),
           MY_SLICE,
           UDAT_IO_WRITE
           }), at, cycle);
    end
  endfunction

  task automatic release_held(int index, int at);
    txns[index].release_at = at;
    if (txns[index].granted >= 0) answer(index);
  endtask

  // Txids are unique among open transactions: 16 to 31 for I/O writes, as the
  // bridge numbers them, and the rest for the cores
  task automatic take_txid(bit io, output int txid);
    txid = -1;
    while (txid < 0) begin
      for (int k = 0; k < 64; k++) begin
        if ((by_txid[k] < 0) && ((k >= 16 && k < 32) == io)) begin
          txid = k;
          break;
        end
      end
      if (txid < 0) @(posedge clk);
    end
  endtask

  task automatic issue(kind_t kind, int agent, logic [2:0] op, logic [1:0] cos,
                       logic [`HYL_LINE_W-1:0] line, bit hold, int rank, int at, output int index);
    txn_t txn;
    int   txid;
    take_txid(kind == IO_WRITE, txid);
    txn.kind = kind;
    txn.agent = agent;
    txn.op = op;
    txn.cos = cos;
    txn.txid = txid;
    txn.line = line;
    txn.round = round;
    txn.rank = rank;
    txn.hold = hold;
    txn.release_at = -1;
    txn.arrive = -1;
    txn.entry = -1;
    txn.committed = -1;
    txn.first_beat = -1;
    txn.granted = -1;
    txn.acked = -1;
    txn.done = -1;
    txn.retired = -1;
    txn.ahead = 0;
    txn.bound_steps = bound_steps;
    txn.set_park = -1;
    txn.value = '0;
    index = txns.size();
    txns.push_back(txn);
    by_txid[txid]  = index;
    line_txn[line] = index;
    requests_waiting++;
    if (at <= cycle) at = cycle + 1;
    send(CH_REQ, FLIT_W'({4'(agent), cos, 6'(txid), line, op}), at, at - 1);
  endtask

  function automatic logic [2:0] read_op();
    return ($urandom_range(0, 1) != 0) ? OP_READ_UNIQUE : OP_READ_SHARED;
  endfunction

  // Maintenance walk by address, with the lines it must commit
  bit maint_expected[logic [`HYL_LINE_W-1:0]];
  bit maint_seen[logic [`HYL_LINE_W-1:0]];
  bit walk_by_address = 0;

  // Coverage of the alignments and of the reuse cases
  int mask_edge = -1;
  int park_count = 0;
  int last_retire_edge = -10;
  kind_t last_retire_kind = READ;
  int retire_edge[`HYL_ENTRIES];
  kind_t retire_kind[`HYL_ENTRIES];
  int path_pairs = 0;
  int path_ack_pairs = 0;
  int reuse_next[3];
  int reuse_same[3];
  int full_cycles = 0;
  int busy_entries = 0;
  int maint_allocs = 0;

  always @(posedge clk) begin
    if (!rst && evt[`HYL_EVT_PARK]) park_count++;
    if (!rst && mask_update) mask_edge = cycle;
  end

  function automatic int bound_start(int index);
    automatic int start = txns[index].arrive;
    if (txns[index].hold) begin
      if (txns[index].release_at > start) start = txns[index].release_at;
    end else if (round_release.exists(
            txns[index].round
        ) && (round_release[txns[index].round] > start)) begin
      start = round_release[txns[index].round];
    end
    return start;
  endfunction

  // Hooks and ports, in one block so that each edge is read in a fixed order:
  // what the slice took, commits, what the slice sent, retirements, allocations
  always @(posedge clk) begin
    if (!rst) begin
      // Upstream flits taken
      if (s_srsp_valid && s_srsp_ready && (s_srsp_flit[`HYL_SRSP_KIND] == SRSP_ACK)) begin
        automatic int entry = s_srsp_flit[`HYL_SRSP_ENTRY];
        automatic int index = by_entry[entry];
        if ((index < 0) || (txns[index].kind != READ) || (txns[index].granted < 0))
          fail($sformatf("CompAck for entry %0d, which has no granted read", entry));
        else txns[index].acked = cycle;
      end
      if (s_ursp_valid && s_ursp_ready && (s_ursp_flit[`HYL_URSP_OP] == URSP_IO_COMMIT)) begin
        automatic int entry = s_ursp_flit[`HYL_URSP_ENTRY];
        automatic int index = by_entry[entry];
        if ((index < 0) || (txns[index].kind != IO_WRITE))
          fail($sformatf("IoCommit for entry %0d, which holds no I/O write", entry));
        else txns[index].acked = cycle;
      end

      // Commits of evictions, in their cores' writeback slots
      if (dut.commit_valid && (dut.commit_entry >= `HYL_ENTRIES)) begin
        automatic int core = dut.commit_entry - `HYL_ENTRIES;
        automatic logic [`HYL_TXN_W-1:0] txn = evict_dirty[core] ? `HYL_TXN_WRITE_BACK :
            `HYL_TXN_EVICT_CLEAN;
        if (!evict_open[core] || (evict_alloc[core] < 0)) begin
          fail($sformatf("commit of writeback slot %0d, which holds no eviction", dut.commit_entry));
        end else begin
          if ((dut.commit_line != evict_line[core]) || (dut.commit_txn != txn) ||
              (dut.commit_agent != 4'(core)))
            fail($sformatf(
                 "core %0d's eviction of line %h commits as transaction %0d of line %h, agent %0d",
                 core,
                 evict_line[core],
                 dut.commit_txn,
                 dut.commit_line,
                 dut.commit_agent
                 ));
          if (evict_commit[core] >= 0)
            fail($sformatf("core %0d's eviction of line %h commits twice", core, evict_line[core]));
          evict_commit[core] = cycle;
          evict_commits++;
        end
      end

      // Commits, in arrival order on each line
      if (dut.commit_valid && (dut.commit_entry < `HYL_ENTRIES)) begin
        automatic int entry = dut.commit_entry;
        automatic logic [`HYL_LINE_W-1:0] line = dut.commit_line;
        automatic int index = by_entry[entry];
        if (index < 0) begin
          fail($sformatf("commit of entry %0d, which holds no transaction", entry));
        end else begin
          if (txns[index].kind == MAINT) begin
            txns[index].line = line;
            if (dut.commit_agent != `HYL_MAINT_AGENT)
              fail($sformatf("%s commits as agent %0d", describe(index), dut.commit_agent));
            if (walk_by_address && !maint_expected.exists(line))
              fail($sformatf("maintenance commit of line %h outside the walk", line));
            else if (walk_by_address && maint_seen.exists(line))
              fail($sformatf("maintenance commit of line %h twice", line));
            maint_seen[line] = 1;
          end else if (line != txns[index].line) begin
            fail($sformatf("%s commits line %h", describe(index), line));
          end
          if (txns[index].committed >= 0) fail($sformatf("%s commits twice", describe(index)));
          if ((txns[index].kind == READ) && (txns[index].first_beat >= 0))
            fail($sformatf(
                 "%s commits in cycle %0d, after its first data beat left in cycle %0d",
                 describe(
                     index
                 ),
                 cycle,
                 txns[index].first_beat
                 ));
          txns[index].committed = cycle;
          if ((txns[index].kind == READ) && (txns[index].op == OP_UPGRADE)) begin
            if (dut.commit_txn != `HYL_TXN_UPGRADE)
              fail($sformatf("%s commits as transaction %0d", describe(index), dut.commit_txn));
            upgrade_commits++;
          end
          if (txns[index].kind == IO_WRITE) begin
            if (dut.commit_grant != GRANT_M)
              fail($sformatf("%s commits with grant %0d", describe(index), dut.commit_grant));
            if (txns[index].acked < 0)
              fail($sformatf("%s commits before its IoCommit", describe(index)));
            golden[line] = txns[index].value;
          end
          if (last_arrival.exists(line) && (txns[index].arrive < last_arrival[line]))
            fail($sformatf(
                 "line %h: %s served after a request of cycle %0d",
                 line,
                 describe(
                     index
                 ),
                 last_arrival[line]
                 ));
          last_arrival[line] = txns[index].arrive;
        end
      end

      // Read data
      if (m_ddat_valid) begin
        automatic int txid = m_ddat_flit[`HYL_DDAT_TXID];
        automatic int index = by_txid[txid];
        automatic logic [1:0] grant = m_ddat_flit[`HYL_DDAT_GRANT];
        if (index < 0) begin
          fail($sformatf("read data with txid %0d, which is not open", txid));
        end else if (m_ddat_flit[`HYL_DDAT_ENTRY] != 5'(txns[index].entry)) begin
          fail($sformatf(
               "read data for %s names entry %0d", describe(index), m_ddat_flit[`HYL_DDAT_ENTRY]));
        end else if (m_ddat_flit[`HYL_DDAT_ERR]) begin
          fail($sformatf("read data for %s carries err", describe(index)));
        end else if (!m_ddat_flit[`HYL_DDAT_BEAT]) begin
          if ((txns[index].kind == READ) && (txns[index].granted >= 0))
            fail($sformatf("%s: read data after its grant of cycle %0d", describe(index),
                           txns[index].granted));
          if ((txns[index].kind == READ) && (txns[index].op == OP_UPGRADE)) upgrade_data++;
          beat0[txid] = m_ddat_flit[`HYL_DDAT_DATA];
          txns[index].first_beat = cycle;
        end else begin
          automatic logic [`HYL_MEM_DATA_W-1:0] value = {m_ddat_flit[`HYL_DDAT_DATA], beat0[txid]};
          automatic logic [`HYL_LINE_W-1:0] line = txns[index].line;
          automatic int core = txns[index].agent;
          if (txns[index].first_beat < 0)
            fail($sformatf("%s: beat 1 without beat 0", describe(index)));
          if (value !== golden[line])
            fail($sformatf("%s: data %h, expected %h", describe(index), value, golden[line]));
          if (txns[index].kind == READ) begin
            case (grant)
              GRANT_F: state[core][line] = F;
              GRANT_E: state[core][line] = E;
              GRANT_M: state[core][line] = M;
              default: fail($sformatf("%s: data without a grant", describe(index)));
            endcase
            if ((txns[index].op == OP_READ_SHARED) && (grant == GRANT_M))
              fail($sformatf("%s granted M", describe(index)));
            if ((txns[index].op != OP_READ_SHARED) && (grant == GRANT_F))
              fail($sformatf("%s granted F", describe(index)));
            data[core][line] = value;
            if ((grant == GRANT_M) || ((grant == GRANT_E) && ($urandom_range(0, 1) != 0)))
              store(core, line);
            txns[index].granted = cycle;
            answer(index);
          end else if (txns[index].op == OP_IO_WRITE_PART) begin
            if (grant != GRANT_NONE)
              fail($sformatf("%s: current line with grant %0d", describe(index), grant));
            txns[index].granted = cycle;
            io_data(index);
            answer(index);
          end else begin
            fail($sformatf("read data for %s", describe(index)));
          end
        end
      end

      // Responses
      if (m_drsp_valid && m_drsp_ready) begin
        automatic logic [1:0] opcode = m_drsp_flit[`HYL_DRSP_OP];
        automatic int txid = m_drsp_flit[`HYL_DRSP_TXID];
        automatic int index = by_txid[txid];
        automatic int agent = m_drsp_flit[`HYL_DRSP_W+:`HYL_AGENT_W];
        if (opcode == DRSP_WB_ACK) begin
          if ((agent >= 8) || !evict_open[agent]) begin
            fail($sformatf("WbAck to agent %0d, which has no open eviction", agent));
          end else if (evict_commit[agent] < 0) begin
            fail($sformatf("WbAck to core %0d leaves before the commit of its eviction of line %h",
                           agent, evict_line[agent]));
          end else begin
            evict_open[agent] = 0;
            wb_acks++;
          end
        end else if (opcode == DRSP_COMP) begin
          if ((index < 0) || (txns[index].kind != READ) || (txns[index].op != OP_UPGRADE)) begin
            fail($sformatf("Comp with txid %0d, which is no open Upgrade", txid));
          end else if (txns[index].committed < 0) begin
            fail($sformatf("%s: Comp leaves before its commit", describe(index)));
          end else if ((txns[index].granted >= 0) || (txns[index].first_beat >= 0)) begin
            fail($sformatf("%s: Comp after its grant", describe(index)));
          end else if ((agent != txns[index].agent) ||
                       (m_drsp_flit[`HYL_DRSP_ENTRY] != 5'(txns[index].entry))) begin
            fail($sformatf("%s: Comp to agent %0d names entry %0d", describe(index), agent,
                           m_drsp_flit[`HYL_DRSP_ENTRY]));
          end else if ((state_of(agent, txns[index].line) != S) &&
                       (state_of(agent, txns[index].line) != F)) begin
            fail($sformatf("%s: Comp, but the core's copy is gone", describe(index)));
          end else begin
            store(agent, txns[index].line);
            txns[index].granted = cycle;
            upgrade_comps++;
            answer(index);
          end
        end else if ((index < 0) || (txns[index].kind != IO_WRITE)) begin
          fail($sformatf("response %0d with txid %0d, which is no open I/O write", opcode, txid));
        end else if (m_drsp_flit[`HYL_DRSP_ERR]) begin
          fail($sformatf("%s: response %0d with err", describe(index), opcode));
        end else if ((opcode == DRSP_IO_READY) && (txns[index].op == OP_IO_WRITE_FULL) &&
                     (txns[index].granted < 0)) begin
          if (m_drsp_flit[`HYL_DRSP_ENTRY] != 5'(txns[index].entry))
            fail($sformatf(
                 "IoReady for %s names entry %0d", describe(index), m_drsp_flit[`HYL_DRSP_ENTRY]));
          txns[index].granted = cycle;
          io_data(index);
          answer(index);
        end else if ((opcode == DRSP_IO_DONE) && (txns[index].committed >= 0) &&
                     (txns[index].done < 0)) begin
          txns[index].done = cycle;
        end else begin
          fail($sformatf("%s: unexpected response %0d", describe(index), opcode));
        end
      end

      // Snoops, answered as the specification's snoop response table says
      if (m_snp_valid && m_snp_ready) begin
        automatic int core = m_snp_flit[`HYL_SNP_W+:`HYL_CORE_W];
        automatic logic [1:0] opcode = m_snp_flit[`HYL_SNP_OP];
        automatic logic [`HYL_LINE_W-1:0] line = m_snp_flit[`HYL_SNP_LINE];
        automatic logic [`HYL_ENTRY_W-1:0] entry = m_snp_flit[`HYL_SNP_ENTRY];
        automatic state_t current = state_of(core, line);
        automatic bit clean_copy = (current == E) || (current == F);
        automatic bit with_data = (current == M) || ((opcode != SNP_INV) && clean_copy);
        automatic bit dirty = current == M;
        automatic logic [1:0] final_state = FINAL_I;
        automatic logic [`HYL_MEM_DATA_W-1:0] value = '0;
        automatic int at = cycle + 1 + $urandom_range(0, 3);
        if (data[core].exists(line)) value = data[core][line];
        if (evict_open[core] && (evict_line[core] == line)) begin
          // The core's writeback buffer answers, as the L2 rules say
          with_data = evict_dirty[core];
          dirty = evict_dirty[core];
          value = evict_data[core];
          buffer_snoops++;
        end else if ((opcode == SNP_SHARED) && (current != I)) begin
          final_state = FINAL_S;
          state[core][line] = S;
        end else if ((opcode == SNP_UNIQUE) || (opcode == SNP_INV)) begin
          state[core][line] = I;
        end else if (opcode != SNP_SHARED) begin
          with_data   = current == M;
          final_state = FINAL_KEEP;
        end
        send(CH_SRSP, FLIT_W'({4'(core), dirty, with_data, final_state, entry, MY_SLICE, SRSP_RESP
             }), at, cycle);
        if (with_data) begin
          send(CH_UDAT, FLIT_W'({4'(core), value[255:0], 1'b0, entry, MY_SLICE, UDAT_SNOOP}), at,
               cycle);
          send(CH_UDAT, FLIT_W'({4'(core), value[511:256], 1'b1, entry, MY_SLICE, UDAT_SNOOP}), at,
               cycle);
        end
      end

      // Retirements: an entry is freed once, and only after its CompAck, its
      // IoDone or its commit
      if (dut.retire_valid && (dut.retire_entry >= `HYL_ENTRIES)) begin
        automatic int core = dut.retire_entry - `HYL_ENTRIES;
        if (evict_alloc[core] < 0)
          fail($sformatf("writeback slot %0d retires, but it holds no eviction", dut.retire_entry));
        else if (evict_commit[core] < 0)
          fail($sformatf("writeback slot %0d retires before its commit", dut.retire_entry));
        else if (cycle - evict_commit[core] > 2)
          fail($sformatf("writeback slot %0d retires %0d cycles after its commit",
                         dut.retire_entry, cycle - evict_commit[core]));
        evict_alloc[core] = -1;
      end
      if (dut.retire_valid && (dut.retire_entry < `HYL_ENTRIES)) begin
        automatic int entry = dut.retire_entry;
        automatic int index = by_entry[entry];
        if (index < 0) begin
          fail($sformatf("entry %0d retires, but it holds no transaction", entry));
        end else begin
          automatic kind_t kind = txns[index].kind;
          automatic int steps = txns[index].bound_steps;
          automatic int limit = ((steps < 0) ? txns[index].ahead + 1 : steps) * STEP;
          if ((kind == READ) && (txns[index].acked < 0))
            fail($sformatf("%s retires before its CompAck", describe(index)));
          if ((kind != MAINT) && (txns[index].committed < 0))
            fail($sformatf("%s retires without a commit", describe(index)));
          if ((kind == IO_WRITE) && (txns[index].done < 0))
            fail($sformatf("%s retires before its IoDone has left", describe(index)));
          if ((kind == MAINT) && (txns[index].committed < 0))
            fail($sformatf("%s retires before its commit", describe(index)));
          if ((kind == READ) && (txns[index].acked >= 0) &&
              ((ack_latency < 0) || (cycle - txns[index].acked < ack_latency)))
            ack_latency = cycle - txns[index].acked;
          if ((limit > 0) && (cycle - bound_start(index) > limit))
            fail($sformatf(
                 "%s retires %0d cycles after cycle %0d, bound %0d",
                 describe(
                     index
                 ),
                 cycle - bound_start(
                     index
                 ),
                 bound_start(
                     index
                 ),
                 limit
                 ));
          txns[index].retired = cycle;
          by_entry[entry] = -1;
          if (kind != MAINT) by_txid[txns[index].txid] = -1;
          if (kind != MAINT) set_busy[txns[index].line[SET_W-1:0]]--;
          busy_entries--;
          if (last_retire_edge == cycle - 1) begin
            if ((kind != READ) && (last_retire_kind != READ)) path_pairs++;
            if ((kind == READ) != (last_retire_kind == READ)) path_ack_pairs++;
          end
          last_retire_edge   = cycle;
          last_retire_kind   = kind;
          retire_edge[entry] = cycle;
          retire_kind[entry] = kind;
        end
      end

      // Passes that park on their set
      if (dut.w_parked && (dut.u_tracker.w_final_reason == `HYL_WAIT_SET) &&
          (dut.u_tracker.w_id < `HYL_ENTRIES) && (by_entry[dut.u_tracker.w_id] >= 0))
        txns[by_entry[dut.u_tracker.w_id]].set_park = cycle;

      // Allocations
      if (s_req_valid && s_req_ready &&
          (!dut.alloc_valid || (dut.alloc_entry >= `HYL_ENTRIES))) begin
        fail("request taken without its allocation");
      end else if (dut.alloc_valid) begin
        automatic int entry = dut.alloc_entry;
        automatic int index;
        if (entry >= `HYL_ENTRIES) begin
          automatic int core = entry - `HYL_ENTRIES;
          if (!evict_open[core] || (evict_alloc[core] >= 0) || (evict_commit[core] >= 0))
            fail($sformatf("allocation of writeback slot %0d, but no eviction was sent", entry));
          else evict_alloc[core] = cycle;
        end else begin
          if (by_entry[entry] >= 0)
            fail($sformatf("entry %0d allocated while it holds %s", entry, describe(by_entry[entry])
                 ));
          if (s_req_valid && s_req_ready) begin
            index = by_txid[int'(s_req_flit[`HYL_REQ_TXID])];
            requests_waiting--;
          end else begin
            automatic txn_t txn;
            txn.kind = MAINT;
            txn.agent = `HYL_MAINT_AGENT;
            txn.op = '0;
            txn.cos = '0;
            txn.txid = -1;
            txn.line = '0;
            txn.round = round;
            txn.rank = 0;
            txn.hold = 0;
            txn.ahead = 0;
            txn.value = '0;
            txn.release_at = -1;
            txn.committed = -1;
            txn.first_beat = -1;
            txn.granted = -1;
            txn.acked = -1;
            txn.done = -1;
            txn.retired = -1;
            txn.bound_steps = 40;
            txn.set_park = -1;
            index = txns.size();
            txns.push_back(txn);
            maint_allocs++;
          end
          txns[index].arrive = cycle;
          txns[index].entry  = entry;
          if (txns[index].kind != MAINT) begin
            txns[index].ahead = set_busy[txns[index].line[SET_W-1:0]];
            set_busy[txns[index].line[SET_W-1:0]]++;
          end
          by_entry[entry] = index;
          busy_entries++;
          if (retire_edge[entry] == cycle) reuse_same[retire_kind[entry]]++;
          else if (retire_edge[entry] == cycle - 1) reuse_next[retire_kind[entry]]++;
        end
      end
      if (busy_entries == `HYL_ENTRIES) full_cycles++;

      // Memory reads of the round's waiters, in the order their misses were decided
      if (m_mem_rd_valid && m_mem_rd_ready && line_txn.exists(m_mem_rd_line)) begin
        automatic int index = line_txn[m_mem_rd_line];
        if (txns[index].rank > 0) round_reads[txns[index].round].push_back(index);
      end
    end
  end

  // Waiting helpers
  task automatic wait_granted(int index, int limit, string what);
    int waited = 0;
    while (txns[index].granted < 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: %s not granted within %0d cycles", what, describe(index), limit));
        return;
      end
    end
  endtask

  task automatic wait_parks(int count, int limit, string what);
    int waited = 0;
    while (park_count < count) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: %0d parks expected by now, %0d seen", what, count, park_count));
        return;
      end
    end
  endtask

  function automatic bit all_retired(int first);
    for (int k = first; k < txns.size(); k++) begin
      if (txns[k].retired < 0) return 0;
    end
    return 1;
  endfunction

  task automatic wait_retired(int first, int limit, string what);
    int waited = 0;
    while (!all_retired(
        first
    )) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        for (int k = first; k < txns.size(); k++) begin
          if (txns[k].retired < 0)
            $display(
                "  open: %s granted %0d acked %0d done %0d",
                describe(
                    k
                ),
                txns[k].granted,
                txns[k].acked,
                txns[k].done
            );
        end
        $fatal(1, "seed %0d cycle %0d: %s: transactions still open after %0d cycles", seed, cycle,
               what, limit);
      end
    end
  endtask

  // The round's waiters must take their ways in the order of their first park
  task automatic check_age_order(int which, string what);
    if (!round_reads.exists(which)) return;
    for (int k = 1; k < round_reads[which].size(); k++) begin
      automatic int earlier = round_reads[which][k-1];
      automatic int later = round_reads[which][k];
      if (txns[later].rank <= txns[earlier].rank)
        fail($sformatf(
             "%s: %s read memory after younger %s", what, describe(later), describe(earlier)));
    end
  endtask

  task automatic write_mask(bit io, logic [15:0] value, int at);
    while (cycle + 1 < at) @(posedge clk);
    if (io) io_mask <= value;
    else cos_masks[32+:16] <= value;
    mask_update <= 1'b1;
    @(posedge clk);
    mask_update <= 1'b0;
  endtask

  // CompAcks that free a set's ways, landing in each cycle of a new pass
  bit ack_cover[2][2][LAST_OFFSET+1];
  int ack_rounds = 0;

  task automatic compack_round(int width, bit same_line, int offset, int correction,
                               output int achieved);
    int set = (width == 1) ? 1 : 2;
    logic [1:0] cos = (width == 1) ? 2'd0 : 2'd1;
    string what = $sformatf(
        "CompAck round, %0d-way mask, %s line, offset %0d",
        width,
        same_line ? "holder's" : "new",
        offset
    );
    int first = txns.size();
    int holder[2];
    int waiter[2];
    int fresh;
    int parks;
    int start;
    round++;

    // Holders keep their CompAcks
    for (int h = 0; h < width; h++) begin
      issue(READ, h, read_op(), cos, fresh_line(set), 1, 0, cycle + 1, holder[h]);
      wait_granted(holder[h], 4 * STEP, what);
    end

    // Waiters park behind them
    parks = park_count;
    for (int w = 0; w < 2; w++) begin
      issue(READ, 2 + w, read_op(), cos, fresh_line(set), 0, w + 1, cycle + 1, waiter[w]);
      repeat (20) @(posedge clk);
    end
    wait_parks(parks + 2, 100, what);

    // New request, and the CompAcks around its pass
    start = cycle + 8;
    issue(READ, 4 + offset % 4, read_op(), cos, same_line ? txns[holder[0]].line : fresh_line(set),
          0, 3, start, fresh);
    for (int h = 0; h < width; h++)
      release_held(holder[h], start + offset + correction - ack_latency + h);
    round_release[round] = start + offset + correction - ack_latency;
    wait_retired(first, 16 * STEP, what);

    if (txns[fresh].arrive != start)
      fail($sformatf(
           "%s: new request arrived in cycle %0d, not %0d", what, txns[fresh].arrive, start));
    achieved = txns[holder[0]].retired - txns[fresh].arrive;
    check_age_order(round, what);
    ack_rounds++;
  endtask

  task automatic case_compack();
    int achieved;
    bound_steps = -1;
    for (int width = 1; width <= 2; width++) begin
      for (int same_line = 0; same_line < 2; same_line++) begin
        for (int offset = 0; offset <= LAST_OFFSET; offset++) begin
          int correction = 0;
          for (int attempt = 0; attempt < 3; attempt++) begin
            compack_round(width, same_line, offset, correction, achieved);
            if ((achieved >= 0) && (achieved <= LAST_OFFSET))
              ack_cover[width-1][same_line][achieved] = 1;
            if (achieved == offset) break;
            correction += offset - achieved;
          end
        end
      end
    end
    for (int width = 1; width <= 2; width++) begin
      for (int same_line = 0; same_line < 2; same_line++) begin
        for (int offset = 0; offset <= LAST_OFFSET; offset++) begin
          if (!ack_cover[width-1][same_line][offset])
            fail($sformatf(
                 "no retirement landed %0d cycles after a new request (%0d-way mask, %s line)",
                 offset,
                 width,
                 same_line ? "holder's" : "new"
                 ));
        end
      end
    end
  endtask

  // Mask writes that open, close or swap a way of a locked set, in each
  // cycle of a new pass
  localparam int OPEN = 0;
  localparam int CLOSE = 1;
  localparam int SWAP = 2;

  bit mask_cover[2][3][LAST_OFFSET+1];
  int mask_rounds = 0;

  task automatic mask_round(bit io, int variant, int offset);
    int set = io ? 4 : 3;
    int shift = io ? 0 : 4;
    logic [15:0] way_a = 16'h0001 << shift;
    logic [15:0] way_b = 16'h0002 << shift;
    logic [15:0] way_c = 16'h0004 << shift;
    string what = $sformatf(
        "%s mask round, %s, offset %0d",
        io ? "I/O" : "class",
        (variant == OPEN) ? "open" : ((variant == CLOSE) ? "close" : "swap"),
        offset
    );
    kind_t kind = io ? IO_WRITE : READ;
    logic [2:0] op;
    int first = txns.size();
    int holders = (variant == OPEN) ? 1 : 2;
    int holder[2];
    int waiter[2];
    int fresh;
    int parks;
    int start;
    int waited;
    round++;

    // One holder per way, so that we know which way each one keeps
    write_mask(io, way_a, cycle + 1);
    for (int h = 0; h < holders; h++) begin
      if (h == 1) write_mask(io, way_a | way_b, cycle + 1);
      op = io ? OP_IO_WRITE_PART : read_op();
      issue(kind, io ? 8 : h, op, 2'd2, fresh_line(set), 1, 0, cycle + 1, holder[h]);
      wait_granted(holder[h], 4 * STEP, what);
    end

    parks = park_count;
    for (int w = 0; w < 2; w++) begin
      op = io ? OP_IO_WRITE_PART : read_op();
      issue(kind, io ? 8 : 2 + w, op, 2'd2, fresh_line(set), 0, w + 1, cycle + 1, waiter[w]);
      repeat (20) @(posedge clk);
    end
    wait_parks(parks + 2, 100, what);

    start = cycle + 8;
    op = io ? OP_IO_WRITE_PART : read_op();
    issue(kind, io ? 8 : 4 + offset % 4, op, 2'd2, fresh_line(set), 0, 3, start, fresh);
    case (variant)
      OPEN: write_mask(io, way_a | way_b, start + offset);
      CLOSE: write_mask(io, way_a, start + offset);
      default: write_mask(io, way_a | way_c, start + offset);
    endcase

    if (variant != CLOSE) begin
      // The opened way serves the waiters one after another while the holders wait
      round_release[round] = start + offset;
      waited = 0;
      while (((txns[waiter[0]].retired < 0) || (txns[waiter[1]].retired < 0) ||
              (txns[fresh].retired < 0)) && (waited < 8 * STEP)) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 8 * STEP)
        fail($sformatf(
             "%s: waiters did not finish on the opened way within %0d cycles", what, 8 * STEP));
      for (int h = 0; h < holders; h++) release_held(holder[h], cycle + 1 + h);
    end else begin
      // Freeing the closed way must not let a waiter in
      release_held(holder[1], start + LAST_OFFSET + 20);
      while (txns[holder[1]].retired < 0) @(posedge clk);
      repeat (2 * TM_LIMIT) @(posedge clk);
      if (round_reads.exists(round) || (txns[waiter[0]].granted >= 0))
        fail($sformatf("%s: a waiter took a way after the write that closed it", what));
      round_release[round] = cycle + 1;
      release_held(holder[0], cycle + 1);
    end
    wait_retired(first, 16 * STEP, what);
    if (mask_edge - txns[fresh].arrive == offset) mask_cover[io][variant][offset] = 1;
    check_age_order(round, what);
    mask_rounds++;
  endtask

  task automatic case_masks();
    bound_steps = -1;
    for (int io = 0; io < 2; io++) begin
      for (int variant = 0; variant < 3; variant++) begin
        for (int offset = 0; offset <= LAST_OFFSET; offset++) mask_round(io, variant, offset);
      end
    end
    for (int io = 0; io < 2; io++) begin
      for (int variant = 0; variant < 3; variant++) begin
        for (int offset = 0; offset <= LAST_OFFSET; offset++) begin
          if (!mask_cover[io][variant][offset])
            fail($sformatf(
                 "no %s mask write landed %0d cycles after a new request (variant %0d)",
                 io ? "I/O" : "class",
                 offset,
                 variant
                 ));
        end
      end
    end
    write_mask(1, 16'h0003, cycle + 1);
    write_mask(0, 16'h0010, cycle + 1);
  endtask

  // I/O and maintenance retirements back to back in a full tracker, with
  // CompAcks every cycle and each freed entry taken again at once
  localparam int HELD_WRITES = 10;
  localparam int HELD_READS = 22;
  localparam int QUEUED = 24;
  int reuse_rounds = 0;
  int reuse_deferred = 0;
  bit walk_running = 0;

  task automatic walk(bit flush, logic [`HYL_LINE_W-1:0] first_line,
                      logic [`HYL_LINE_W-1:0] last_line);
    int waited = 0;
    maint_expected.delete();
    maint_seen.delete();
    for (logic [`HYL_LINE_W-1:0] line = first_line; line <= last_line; line++) begin
      if (`HYL_SLICE_OF(line) == MY_SLICE) maint_expected[line] = 1;
    end
    walk_by_address = 1;
    maint_flush <= flush;
    maint_range <= 1'b1;
    maint_first_line <= first_line;
    maint_last_line <= last_line;
    @(posedge clk);
    maint_start <= 1'b1;
    @(posedge clk);
    maint_start <= 1'b0;
    while (!maint_done) begin
      @(posedge clk);
      waited++;
      if (waited > 40 * STEP) $fatal(1, "seed %0d cycle %0d: walk did not finish", seed, cycle);
    end
    foreach (maint_expected[line]) begin
      if (!maint_seen.exists(line))
        fail($sformatf("walk finished without a commit of line %h", line));
    end
    walk_by_address = 0;
  endtask

  task automatic queue_request(int number);
    int index;
    if (number % 4 == 3)
      issue(IO_WRITE, 8, OP_IO_WRITE_FULL, 2'd0, fresh_line(5 + $urandom_range(0, 10)), 0, 0,
            cycle + 1, index);
    else
      issue(READ, number % 8, read_op(), 2'd3, fresh_line(5 + $urandom_range(0, 10)), 0, 0,
            cycle + 1, index);
  endtask

  // Held I/O writes, partial and full in turn, one in each set from set 5
  task automatic hold_writes(int count, ref int held[$]);
    int index;
    for (int k = 0; k < count; k++) begin
      issue(IO_WRITE, 8, (k % 2) ? OP_IO_WRITE_FULL : OP_IO_WRITE_PART, 2'd0, fresh_line(5 + k), 1,
            0, cycle + 1, index);
      held.push_back(index);
    end
  endtask

  // A held transaction that parks on its set while another held one of the set
  // keeps a way can go on only after the release. In the non-inclusive build
  // this happens when its filter victim's line still sits in the way that a
  // held read is filling, because only that read's retirement wakes the set.
  function automatic bit blocked_by_held(int index, ref int held[$]);
    if ((txns[index].granted >= 0) || (txns[index].set_park < 0)) return 0;
    foreach (held[k]) begin
      automatic int other = held[k];
      if ((other != index) && (txns[other].granted >= 0) && (txns[other].retired < 0) &&
          (txns[other].line[SET_W-1:0] == txns[index].line[SET_W-1:0]))
        return 1;
    end
    return 0;
  endfunction

  // Held transactions granted before the release, apart from those that wait
  // on another held one, which get the same limit from the release
  task automatic wait_held_granted(ref int held[$], string what, ref int deferred[$]);
    foreach (held[k]) begin
      automatic int waited = 0;
      while ((txns[held[k]].granted < 0) && !blocked_by_held(
          held[k], held
      )) begin
        @(posedge clk);
        waited++;
        if (waited > 8 * STEP) begin
          fail($sformatf("%s: %s not granted within %0d cycles", what, describe(held[k]), 8 * STEP
               ));
          break;
        end
      end
      if ((txns[held[k]].granted < 0) && blocked_by_held(held[k], held))
        deferred.push_back(held[k]);
    end
  endtask

  task automatic reuse_round(int shift);
    string what = $sformatf("reuse round %0d", shift);
    int first = txns.size();
    int held[$];
    int deferred[$];
    int index;
    int base;
    int release_edge;
    logic [`HYL_LINE_W-1:0] low;
    round++;

    // Every set of the round starts at one tag, so the walk covers some of its lines
    base = 0;
    for (int set = 5; set < (1 << SET_W); set++) if (tag_cursor[set] > base) base = tag_cursor[set];
    for (int set = 5; set < (1 << SET_W); set++) tag_cursor[set] = base;
    low = `HYL_LINE_W'(base + 1) << SET_W;

    // Fill the tracker with held writes and reads
    hold_writes(HELD_WRITES, held);
    for (int k = 0; k < HELD_READS; k++) begin
      issue(READ, k % 8, read_op(), 2'd3, fresh_line(5 + $urandom_range(0, 10)), 1, 0, cycle + 1,
            index);
      held.push_back(index);
    end
    wait_held_granted(held, what, deferred);

    // More requests wait in front of the full tracker, and the walk reserves
    for (int k = 0; k < QUEUED; k++) queue_request(k);
    walk_running = 1;
    fork
      begin
        walk(shift % 2, low, low + 200);
        walk_running = 0;
      end
    join_none
    repeat (20) @(posedge clk);

    // IoCommits every cycle, and CompAcks every cycle from a shifted start
    release_edge = cycle + 4;
    round_release[round] = release_edge;
    for (int k = 0; k < HELD_WRITES; k++) release_held(held[k], release_edge + k);
    for (int k = 0; k < HELD_READS; k++)
      release_held(held[HELD_WRITES+k], release_edge + shift + k);
    foreach (deferred[k]) begin
      automatic int waiter = deferred[k];
      fork
        wait_granted(waiter, 8 * STEP, what);
      join_none
    end
    reuse_deferred += deferred.size();

    // Requests keep waiting until the walk ends, so every freed entry is contested
    for (int k = QUEUED; walk_running; k++) begin
      while (walk_running && (requests_waiting >= 4)) @(posedge clk);
      if (walk_running) queue_request(k);
    end
    wait_retired(first, 40 * STEP, what);
    reuse_rounds++;
  endtask

  task automatic case_reuse();
    bound_steps = 40;
    for (int shift = 0; shift < REUSE_ROUNDS; shift++) reuse_round(shift);
    $display("reuse: %0d full cycles, %0d maintenance entries", full_cycles, maint_allocs);
    $display("held transactions granted only after the release %0d", reuse_deferred);
    $display("retirement pairs on the I/O and maintenance path %0d, beside a CompAck %0d",
             path_pairs, path_ack_pairs);
    $display("entries taken again next cycle after a read %0d, I/O write %0d, maintenance %0d",
             reuse_next[READ], reuse_next[IO_WRITE], reuse_next[MAINT]);
    $display("entries taken again in the retiring cycle after a read %0d, I/O write %0d,",
             reuse_same[READ], reuse_same[IO_WRITE], " maintenance %0d", reuse_same[MAINT]);
    if (full_cycles == 0) fail("the tracker was never full");
    if (path_pairs == 0) fail("no two I/O or maintenance retirements in consecutive cycles");
    if (path_ack_pairs == 0) fail("no I/O or maintenance retirement next to a CompAck retirement");
    if (reuse_next[IO_WRITE] + reuse_same[IO_WRITE] == 0)
      fail("no I/O write entry was taken again at once");
    if (reuse_next[MAINT] + reuse_same[MAINT] == 0)
      fail("no maintenance entry was taken again at once");
  endtask

  // I/O writes and maintenance entries that want to retire while a CompAck
  // reaches the slice in every cycle. Each round starts from empty caches, so
  // no snoop response comes between the CompAcks.
  localparam int STREAM_WRITES = 8;
  localparam int STREAM_READS = 24;
  localparam int PICK_BOUND = 2 * `HYL_ENTRIES + 1;
  localparam int STREAM_MIN = 30;
  int stream_rounds = 0;
  int stream_picks = 0;
  int pick_wait_max = 0;
  int stream_first[$];
  int stream_last[$];
  bit stream_enable = 0;
  int stream_run = 0;
  int stream_long = 0;
  int stream_longest = 0;
  int stream_presented = 0;
  int stream_taken = 0;
  int stream_refused = 0;
  int stream_pick_cycles = 0;

  task automatic stream_round(int number);
    string what = $sformatf("CompAck stream round %0d", number);
    int first;
    int held[$];
    int index;
    int release_edge;
    int base;
    logic [`HYL_LINE_W-1:0] low;
    final_flush();
    round++;
    first = txns.size();

    // Fill the tracker with held writes and reads
    hold_writes(STREAM_WRITES, held);
    for (int k = 0; k < STREAM_READS; k++) begin
      issue(READ, k % 8, read_op(), 2'd3, fresh_line(5 + k % 11), 1, 0, cycle + 1, index);
      held.push_back(index);
    end
    foreach (held[k]) wait_granted(held[k], 8 * STEP, what);

    // A clean walk over lines above every tag in use, which no cache holds,
    // waits for the next free entry. The range stays under 2 ** (SET_W + 4)
    // lines, above which this reduced build walks by sets and finds nothing.
    base = 0;
    foreach (tag_cursor[set]) if (tag_cursor[set] > base) base = tag_cursor[set];
    foreach (tag_cursor[set]) tag_cursor[set] = base + 16;
    low = `HYL_LINE_W'(base + 1) << SET_W;
    walk_running = 1;
    fork
      begin
        walk(1'b0, low, low + 200);
        walk_running = 0;
      end
    join_none
    repeat (20) @(posedge clk);

    // IoCommits every other cycle, and all CompAcks queued back to back
    release_edge = cycle + 4;
    round_release[round] = release_edge;
    for (int k = 0; k < STREAM_WRITES; k++) release_held(held[k], release_edge + 2 * k);
    for (int k = 0; k < STREAM_READS; k++)
      release_held(held[STREAM_WRITES+k], release_edge + k);
    wait (!walk_running);
    wait_retired(first, 40 * STEP, what);

    // Every write and maintenance entry retires within the pick's bound of its
    // IoDone or its commit, and the stream had some of them retire in it
    for (int k = first; k < txns.size(); k++) begin
      automatic int from = (txns[k].kind == IO_WRITE) ? txns[k].done : txns[k].committed;
      if (txns[k].kind == READ) continue;
      if (txns[k].retired - from > pick_wait_max) pick_wait_max = txns[k].retired - from;
      if (txns[k].retired - from > PICK_BOUND)
        fail($sformatf(
             "%s: %s retired %0d cycles after cycle %0d, bound %0d",
             what,
             describe(
                 k
             ),
             txns[k].retired - from,
             from,
             PICK_BOUND
             ));
      for (int run = 0; run < stream_first.size(); run++) begin
        if ((txns[k].retired >= stream_first[run]) && (txns[k].retired <= stream_last[run]))
          stream_picks++;
      end
    end
    stream_rounds++;
  endtask

  task automatic case_stream();
    bound_steps = 40;
    stream_enable = 1;
    for (int number = 0; number < STREAM_ROUNDS; number++) stream_round(number);
    stream_enable = 0;
    $display("CompAck streams: %0d of %0d cycles or more, longest %0d cycles", stream_long,
             STREAM_MIN, stream_longest);
    $display("in the streams: %0d CompAcks presented, %0d taken, %0d held back, %0d pick retirements",
             stream_presented, stream_taken, stream_refused, stream_pick_cycles);
    $display("I/O and maintenance retirements in a stream %0d, longest wait %0d cycles (bound %0d)",
             stream_picks, pick_wait_max, PICK_BOUND);
    if (stream_long < STREAM_ROUNDS)
      fail($sformatf("only %0d CompAck streams of %0d cycles", stream_long, STREAM_MIN));
    if (stream_picks == 0) fail("no I/O or maintenance entry retired inside a CompAck stream");
    if (stream_presented != stream_taken + stream_refused) fail("CompAck count does not add up");
  endtask

  // A last flush of every set and way, filter ways included, leaves memory
  // with the newest data and every L2 empty
  task automatic final_flush();
    int waited = 0;
    maint_flush <= 1'b1;
    maint_range <= 1'b0;
    maint_first_set <= '0;
    maint_last_set <= '1;
    maint_llc_ways <= '1;
    maint_filter_ways <= (INCLUSIVE != 0) ? '0 : '1;
    @(posedge clk);
    maint_start <= 1'b1;
    @(posedge clk);
    maint_start <= 1'b0;
    while (!maint_done) begin
      @(posedge clk);
      waited++;
      if (waited > 40 * STEP)
        $fatal(1, "seed %0d cycle %0d: final flush did not finish", seed, cycle);
    end
    repeat (20) @(posedge clk);
    foreach (golden[line]) begin
      if (mem_get(line) !== golden[line])
        fail($sformatf("line %h: memory after the flush differs from the newest data", line));
      for (int core = 0; core < 8; core++) begin
        if (state_of(core, line) != I)
          fail($sformatf("line %h: core %0d holds it after the flush", line, core));
      end
    end
  endtask

  // Upgrades and evictions on lines that two cores share. A third core's
  // ReadUnique races some Upgrades, which then get data instead of Comp, and
  // a ReadShared races some evictions, so that its snoop meets the writeback
  // buffer.
  int completion_rounds = 0;

  task automatic evict(int core, logic [`HYL_LINE_W-1:0] line);
    automatic state_t current = state_of(core, line);
    automatic logic [1:0] op = (current == M) ? URSP_WRITE_BACK : URSP_EVICT_CLEAN;
    if (current == I) return;
    evict_open[core] = 1;
    evict_line[core] = line;
    evict_dirty[core] = current == M;
    evict_data[core] = data[core][line];
    evict_alloc[core] = -1;
    evict_commit[core] = -1;
    state[core][line] = I;
    send(CH_URSP, FLIT_W'({4'(core), 5'd0, MY_SLICE, line, op}), cycle + 1, cycle);
    if (current == M) begin
      for (int beat = 0; beat < 2; beat++) begin
        send(CH_UDAT, FLIT_W'({
             4'(core), evict_data[core][256*beat+:256], 1'(beat), 5'd0, MY_SLICE, UDAT_WRITE_BACK
             }), cycle + 1, cycle);
      end
    end
  endtask

  task automatic wait_acked(int core, string what);
    int waited = 0;
    while (evict_open[core]) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * STEP) begin
        fail($sformatf("%s: no WbAck to core %0d for line %h within %0d cycles", what, core,
                       evict_line[core], 4 * STEP));
        return;
      end
    end
  endtask

  task automatic wait_one(int index, string what);
    int waited = 0;
    while (txns[index].retired < 0) begin
      @(posedge clk);
      waited++;
      if (waited > 8 * STEP)
        $fatal(1, "seed %0d cycle %0d: %s: %s still open after %0d cycles", seed, cycle, what,
               describe(index), 8 * STEP);
    end
  endtask

  task automatic read_line(int core, logic [2:0] op, logic [`HYL_LINE_W-1:0] line, string what);
    int index;
    issue(READ, core, op, 2'd3, line, 0, 0, cycle + 1, index);
    wait_one(index, what);
  endtask

  task automatic completion_lane(int lane, int number);
    string what = $sformatf("completion round %0d, lane %0d", number, lane);
    int swap = $urandom_range(0, 1);
    int first = 4 * lane + swap;
    int second = 4 * lane + 1 - swap;
    int other = 4 * lane + 2;
    int reader = 4 * lane + 3;
    int upgrader;
    int sharer;
    int variant = $urandom_range(0, 2);
    int index;
    int racer;
    logic [`HYL_LINE_W-1:0] line = fresh_line(5 + $urandom_range(0, 10));

    // Two sharers, then an Upgrade by one of them
    read_line(first, OP_READ_SHARED, line, what);
    read_line(second, OP_READ_SHARED, line, what);
    upgrader = ($urandom_range(0, 1) != 0) ? first : second;
    sharer = first + second - upgrader;
    if ((state_of(upgrader, line) == S) || (state_of(upgrader, line) == F)) begin
      if (variant == 1) begin
        automatic int lead = $urandom_range(0, 3);
        issue(READ, other, OP_READ_UNIQUE, 2'd3, line, 0, 0, cycle + 2 + lead, racer);
        issue(READ, upgrader, OP_UPGRADE, 2'd3, line, 0, 0, cycle + 4, index);
      end else begin
        issue(READ, upgrader, OP_UPGRADE, 2'd3, line, 0, 0, cycle + 1, index);
      end
      if (variant == 2) begin
        repeat ($urandom_range(0, 3)) @(posedge clk);
        evict(sharer, line);
      end
      wait_one(index, what);
      if (variant == 1) wait_one(racer, what);
    end
    wait_acked(sharer, what);

    // Every copy leaves by WriteBack or EvictClean, some beside a new reader
    for (int k = 0; k < 3; k++) begin
      automatic int core = (k == 0) ? first : ((k == 1) ? second : other);
      if (state_of(core, line) == I) continue;
      if (variant == 0) begin
        evict(core, line);
        issue(READ, reader, OP_READ_SHARED, 2'd3, line, 0, 0, cycle + 1 + $urandom_range(0, 2),
              racer);
        wait_one(racer, what);
      end else begin
        evict(core, line);
      end
      wait_acked(core, what);
    end
  endtask

  task automatic case_completions();
    bound_steps = 40;
    for (int number = 0; number < COMPLETION_ROUNDS; number++) begin
      fork
        completion_lane(0, number);
        completion_lane(1, number);
      join
      completion_rounds++;
    end
    for (int core = 0; core < 8; core++) wait_acked(core, "completion rounds");
    $display("Upgrades: %0d committed, %0d answered by Comp and %0d by data", upgrade_commits,
             upgrade_comps, upgrade_data);
    $display("evictions: %0d committed, %0d WbAcks, %0d snoops answered from a writeback buffer",
             evict_commits, wb_acks, buffer_snoops);
    if (upgrade_commits != upgrade_comps + upgrade_data)
      fail("an Upgrade commit was not followed by exactly one Comp or data");
    if (evict_commits != wb_acks) fail("an eviction commit was not followed by exactly one WbAck");
    if (upgrade_comps == 0) fail("no Upgrade was answered by Comp");
    if (upgrade_data == 0) fail("no Upgrade was answered by data");
    if (wb_acks == 0) fail("no eviction was acknowledged");
    if (buffer_snoops == 0) fail("no snoop met a writeback buffer");
  endtask

  initial begin
    int groups;
    int started;
    int warm;
    // +groups=N runs only the groups of bit mask N, for triage
    groups = 31;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("groups=%d", groups));
    foreach (by_txid[k]) by_txid[k] = -1;
    foreach (by_entry[k]) by_entry[k] = -1;
    foreach (evict_alloc[k]) evict_alloc[k] = -1;
    foreach (evict_commit[k]) evict_commit[k] = -1;
    foreach (retire_edge[k]) retire_edge[k] = -10;
    foreach (tag_cursor[set]) tag_cursor[set] = 32'h100 * (set + 1);

    repeat (5) @(posedge clk);
    rst = 0;
    wait (init_done);

    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "seed %0d cycle %0d: watchdog", seed, cycle);
      end
    join_none

    // A few reads give the CompAck to retirement latency
    for (int k = 0; k < 4; k++) begin
      started = txns.size();
      issue(READ, k, read_op(), 2'd3, fresh_line(0), 0, 0, cycle + 1, warm);
      wait_retired(started, 4 * STEP, "warm-up");
    end
    $display("CompAck to retirement: %0d cycles", ack_latency);

    if (groups & 1) begin
      started = cycle;
      case_compack();
      $display("CompAck alignment: %0d rounds in %0d cycles", ack_rounds, cycle - started);
    end
    if (groups & 2) begin
      started = cycle;
      case_masks();
      $display("mask write alignment: %0d rounds in %0d cycles", mask_rounds, cycle - started);
    end
    if (groups & 4) begin
      started = cycle;
      case_reuse();
      $display("retirement and reuse: %0d rounds in %0d cycles", reuse_rounds, cycle - started);
    end
    if (groups & 8) begin
      started = cycle;
      case_stream();
      $display("CompAck streams: %0d rounds in %0d cycles", stream_rounds, cycle - started);
    end
    if (groups & 16) begin
      started = cycle;
      case_completions();
      $display("Upgrades and evictions: %0d rounds in %0d cycles", completion_rounds,
               cycle - started);
    end

    final_flush();
    wait_retired(0, 40 * STEP, "final flush");
    foreach (by_entry[k]) begin
      if (by_entry[k] >= 0) fail($sformatf("entry %0d still holds %s", k, describe(by_entry[k])));
    end
    $display("longest memory response %0d cycles (limit %0d), longest core answer %0d (limit %0d)",
             tm_seen, TM_LIMIT, tc_seen, TC_LIMIT);
    if (tm_seen > TM_LIMIT) fail("memory answered slower than the bound assumes");
    if (tc_seen > TC_LIMIT) fail("a core answered slower than the bound assumes");
    $display("%0d transactions, %0d maintenance", txns.size(), maint_allocs);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // CompAck streams at the slice's response input. A run is a stretch of
  // cycles with a CompAck at the port in each, whether the slice takes it or
  // holds it back, and the pick retirements in it are counted by the tracker.
  // This block stays last so that the processes above keep their streams.
  always @(posedge clk) begin
    if (!rst && stream_enable) begin
      if (s_srsp_valid && (s_srsp_flit[`HYL_SRSP_KIND] == SRSP_ACK)) begin
        if (stream_run == 0) stream_first.push_back(cycle);
        stream_run++;
        stream_presented++;
        if (s_srsp_ready) stream_taken++;
        else stream_refused++;
        if (dut.u_tracker.io_retire) stream_pick_cycles++;
      end else if (stream_run > 0) begin
        stream_last.push_back(cycle - 1);
        if (stream_run >= STREAM_MIN) stream_long++;
        if (stream_run > stream_longest) stream_longest = stream_run;
        stream_run = 0;
      end
    end
  end

endmodule
