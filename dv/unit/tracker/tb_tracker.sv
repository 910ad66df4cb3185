`include "hyl_defs.vh"

// One slice under random traffic from eight L2 models that hold real MESIF
// state and data, checked against a golden memory. A small set range keeps the
// sets full, so replacement, back-invalidation, parking on locked ways, class
// masks changing under traffic, writeback buffer pressure and memory and ECC
// errors all meet on the same lines.
module tb_tracker;

  parameter int SET_W = 4;
  parameter int NLINES = 40;
  parameter int OPS = 3000;
  parameter int SET_SPAN = 2;
  parameter int MASKS = 2;
  parameter int RDERR = 2;
  parameter int ECCERR = 1;
  parameter int MEM_STALL = 8;
  parameter int WATCHDOG = 800000;
  parameter int MAINT = 1;
  parameter int MAINT_LIMIT = 100000;
  parameter int INCLUSIVE = 1;

  localparam logic [`HYL_COS_MASKS_W-1:0] COS_MASKS_START = (MASKS != 0) ?
      {16'hffff, 16'h00f0, 16'h0006, 16'h0001} : {4{16'hffff}};

  `include "tracker_harness.svh"

  // Class masks of one, two and four ways, rewritten now and then
  always @(posedge clk) begin
    mask_update <= 1'b0;
    if ((MASKS > 1) && ($urandom_range(0, 499) == 0)) begin
      cos_masks[16*$urandom_range(
          0, 2
      )+:16] <= 16'(1 << $urandom_range(
          0, 15
      )) | 16'(1 << $urandom_range(
          0, 15
      ));
      mask_update <= 1'b1;
    end
  end

  // Memory model
  typedef struct {
    int due;
    logic [4:0] id;
    logic [`HYL_LINE_W-1:0] line;
  } mem_op_t;

  mem_op_t read_queue[$];
  mem_op_t write_queue[$];
  bit write_hold = 0;

  always @(posedge clk) begin
    m_mem_rd_ready <= (MEM_STALL == 0) || ($urandom_range(0, 3) != 0);
    m_mem_wr_ready <= ((MEM_STALL == 0) || ($urandom_range(0, 8 * MEM_STALL - 1) == 0)) && !write_hold;
  end

  always @(posedge clk) begin
    if (m_mem_rd_valid && m_mem_rd_ready) begin
      read_queue.push_back('{cycle + 20 + $urandom_range(0, 30), m_mem_rd_id, m_mem_rd_line});
    end
    if (m_mem_wr_valid && m_mem_wr_ready) begin
      mem[m_mem_wr_line] = m_mem_wr_data;
      write_queue.push_back('{cycle + 10 + $urandom_range(0, 20), m_mem_wr_id, m_mem_wr_line});
    end
  end

  always @(posedge clk) begin
    s_mem_wresp_valid <= 1'b0;
    if ((write_queue.size() > 0) && (write_queue[0].due <= cycle)) begin
      s_mem_wresp_valid <= 1'b1;
      s_mem_wresp_id <= write_queue[0].id;
      s_mem_wresp_err <= 1'b0;
      void'(write_queue.pop_front());
    end
  end

  always @(posedge clk) begin
    if (!s_mem_rdata_valid || s_mem_rdata_ready) begin
      s_mem_rdata_valid <= 1'b0;
      foreach (read_queue[i]) begin
        if (read_queue[i].due <= cycle) begin
          s_mem_rdata_valid <= 1'b1;
          s_mem_rdata_id <= read_queue[i].id;
          s_mem_rdata <= mem_get(read_queue[i].line);
          s_mem_rdata_err <= (RDERR > 0) && ($urandom_range(0, 99) < RDERR);
          read_queue.delete(i);
          break;
        end
      end
    end
  end

  // Fabric stand-in: one queue per upstream class
  logic [ `HYL_AGENT_W+`HYL_REQ_W-1:0] req_queue [$];
  logic [`HYL_AGENT_W+`HYL_URSP_W-1:0] ursp_queue[$];
  logic [`HYL_AGENT_W+`HYL_SRSP_W-1:0] srsp_queue[$];
  logic [`HYL_AGENT_W+`HYL_UDAT_W-1:0] udat_queue[$];
  bit response_open = 1;
  int response_wait = 0;

  always @(posedge clk) begin
    if (s_req_valid && s_req_ready) void'(req_queue.pop_front());
    if (s_ursp_valid && s_ursp_ready) void'(ursp_queue.pop_front());
    if (s_srsp_valid && s_srsp_ready) begin
      void'(srsp_queue.pop_front());
      response_wait = 0;
    end
    if (s_udat_valid && s_udat_ready) void'(udat_queue.pop_front());
  end

  logic req_head_valid;
  logic [`HYL_AGENT_W+`HYL_REQ_W-1:0] req_head;
  logic ursp_head_valid;
  logic [`HYL_AGENT_W+`HYL_URSP_W-1:0] ursp_head;
  logic srsp_head_valid;
  logic [`HYL_AGENT_W+`HYL_SRSP_W-1:0] srsp_head;
  logic udat_head_valid;
  logic [`HYL_AGENT_W+`HYL_UDAT_W-1:0] udat_head;

  always_comb begin
    req_head_valid  = req_queue.size() > 0;
    req_head        = req_head_valid ? req_queue[0] : '0;
    ursp_head_valid = ursp_queue.size() > 0;
    ursp_head       = ursp_head_valid ? ursp_queue[0] : '0;
    srsp_head_valid = (srsp_queue.size() > 0) && response_open;
    srsp_head       = srsp_head_valid ? srsp_queue[0] : '0;
    udat_head_valid = udat_queue.size() > 0;
    udat_head       = udat_head_valid ? udat_queue[0] : '0;
  end

  // The cores, the snoop answers and the pops change the queues at the rising
  // edge, so the heads reach the ports one time unit later. Otherwise the
  // slice's flops could take a flit in the same edge that queued it.
  assign #1 s_req_valid = req_head_valid;
  assign #1 s_req_flit = req_head;
  assign #1 s_ursp_valid = ursp_head_valid;
  assign #1 s_ursp_flit = ursp_head;
  assign #1 s_srsp_valid = srsp_head_valid;
  assign #1 s_srsp_flit = srsp_head;
  assign #1 s_udat_valid = udat_head_valid;
  assign #1 s_udat_flit = udat_head;

  always @(posedge clk) begin
    m_snp_ready  <= $urandom_range(0, 3) != 0;
    m_drsp_ready <= $urandom_range(0, 3) != 0;
  end

  // The read-data match of the harness starts here, behind the memory and
  // fabric models, because the simulator seeds each process by its place in
  // the module and those models keep their random streams this way
  initial match_requests();
  initial match_go();

  // L2 models
  bit poisoned[logic [`HYL_LINE_W-1:0]];
  logic [`HYL_LINE_W-1:0] lines[NLINES];

  bit busy[8];
  logic [`HYL_LINE_W-1:0] busy_line[8];
  logic [2:0] busy_op[8];
  bit evict_busy[8];
  logic [`HYL_LINE_W-1:0] evict_line[8];
  bit evict_dirty[8];
  logic [`HYL_MEM_DATA_W-1:0] evict_data[8];
  logic [`HYL_BEAT_W-1:0] beat0[8];
  bit have_beat0[8];

  int errors = 0;
  int wb_drops = 0;
  int wb_meetings = 0;
  int done_ops = 0;
  int grants = 0;
  int threads_done = 0;

  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic comp_ack(int core, logic [`HYL_ENTRY_W-1:0] entry);
    srsp_queue.push_back({4'(core), 1'b0, 1'b0, 2'b00, entry, MY_SLICE, SRSP_ACK});
    busy[core] = 0;
    done_ops++;
  endtask

  // Read data
  always @(posedge clk) begin
    if (m_ddat_valid) begin
      automatic int core = m_ddat_flit[`HYL_DDAT_TXID];
      automatic logic [`HYL_ENTRY_W-1:0] entry = m_ddat_flit[`HYL_DDAT_ENTRY];
      automatic logic [1:0] grant = m_ddat_flit[`HYL_DDAT_GRANT];
      automatic logic err = m_ddat_flit[`HYL_DDAT_ERR];
      automatic logic [`HYL_LINE_W-1:0] line = busy_line[core];
      if (!busy[core]) fail($sformatf("read data for idle core %0d", core));
      if (!m_ddat_flit[`HYL_DDAT_BEAT]) begin
        beat0[core] = m_ddat_flit[`HYL_DDAT_DATA];
        have_beat0[core] = 1;
      end else begin
        automatic logic [`HYL_MEM_DATA_W-1:0] value = {m_ddat_flit[`HYL_DDAT_DATA], beat0[core]};
        if (!have_beat0[core]) fail("beat 1 without beat 0");
        have_beat0[core] = 0;
        if (err) begin
          if (grant != GRANT_NONE) fail("data with err carries a grant");
          if ((RDERR == 0) && (ECCERR == 0)) fail("unexpected err data");
          // The LLC copy of a line with an uncorrectable error stays unknown
          if (ECCERR != 0) poisoned[line] = 1;
          state[core][line] = I;
          comp_ack(core, entry);
        end else begin
          if ((value !== golden[line]) && !poisoned.exists(line)) begin
            fail($sformatf("core %0d line %h: data %h, expected %h", core, line, value, golden[line]
                 ));
          end
          case (grant)
            GRANT_F: state[core][line] = F;
            GRANT_E: state[core][line] = E;
            GRANT_M: state[core][line] = M;
            default: fail("data without a grant");
          endcase
          if ((busy_op[core] == OP_READ_SHARED) && (grant == GRANT_M)) fail("M for ReadShared");
          if ((busy_op[core] != OP_READ_SHARED) && (grant == GRANT_F))
            fail("F for a unique request");
          data[core][line] = value;
          if (busy_op[core] != OP_READ_SHARED) store(core, line);
          grants++;
          comp_ack(core, entry);
        end
      end
    end
  end

  // Responses
  always @(posedge clk) begin
    if (m_drsp_valid && m_drsp_ready) begin
      automatic int core = m_drsp_flit[`HYL_DRSP_W+:`HYL_AGENT_W];
      automatic logic [1:0] opcode = m_drsp_flit[`HYL_DRSP_OP];
      automatic logic [`HYL_ENTRY_W-1:0] entry = m_drsp_flit[`HYL_DRSP_ENTRY];
      automatic logic [`HYL_LINE_W-1:0] line = busy_line[core];
      if (opcode == DRSP_WB_ACK) begin
        if (!evict_busy[core]) fail("WbAck without an eviction");
        evict_busy[core] = 0;
      end else if (opcode == DRSP_COMP) begin
        if (!busy[core] || (busy_op[core] != OP_UPGRADE)) fail("unexpected Comp");
        if ((state_of(core, line) != S) && (state_of(core, line) != F)) begin
          fail($sformatf("Comp to core %0d in state %0d", core, state_of(core, line)));
        end
        store(core, line);
        grants++;
        comp_ack(core, entry);
      end
    end
  end

  // Snoops, answered as the specification's snoop response table says
  always @(posedge clk) begin
    if (m_snp_valid && m_snp_ready) begin
      automatic int core = m_snp_flit[`HYL_SNP_W+:`HYL_CORE_W];
      automatic logic [1:0] opcode = m_snp_flit[`HYL_SNP_OP];
      automatic logic [`HYL_LINE_W-1:0] line = m_snp_flit[`HYL_SNP_LINE];
      automatic logic [`HYL_ENTRY_W-1:0] entry = m_snp_flit[`HYL_SNP_ENTRY];
      automatic state_t current = state_of(core, line);
      automatic bit with_data = 0;
      automatic bit dirty = 0;
      automatic logic [1:0] final_state = FINAL_I;
      automatic logic [`HYL_MEM_DATA_W-1:0] value = data[core].exists(line) ? data[core][line] : '0;
      if (evict_busy[core] && (evict_line[core] == line)) begin
        with_data = evict_dirty[core];
        dirty = evict_dirty[core];
        value = evict_data[core];
      end else begin
        with_data = (current == M) || ((opcode != SNP_INV) && ((current == E) || (current == F)));
        dirty = current == M;
        if ((opcode == SNP_SHARED) && (current != I)) begin
          final_state = FINAL_S;
          state[core][line] = S;
        end else if ((opcode == SNP_UNIQUE) || (opcode == SNP_INV)) begin
          state[core][line] = I;
        end else if (opcode != SNP_SHARED) begin
          with_data   = current == M;
          final_state = FINAL_KEEP;
        end
      end
      srsp_queue.push_back({4'(core), dirty, with_data, final_state, entry, MY_SLICE, SRSP_RESP});
      if (with_data) begin
        udat_queue.push_back({4'(core), value[255:0], 1'b0, entry, MY_SLICE, UDAT_SNOOP});
        udat_queue.push_back({4'(core), value[511:256], 1'b1, entry, MY_SLICE, UDAT_SNOOP});
      end
    end
  end

  // One core: loads, stores, upgrades, and silent and noisy evictions
  // The cancel meeting below is rare and its cycle depends on the
  // simulator's random streams, so the cores go on past OPS until it has
  // been seen, for at most six times as long
  task automatic core_thread(int core);
    for (int op = 0; (op < OPS) || ((wb_meetings == 0) && (op < 6 * OPS)); op++) begin
      automatic logic [`HYL_LINE_W-1:0] line = lines[$urandom_range(0, NLINES-1)];
      automatic int pick = $urandom_range(0, 99);
      automatic state_t current;
      while (busy[core]) @(posedge clk);
      repeat ($urandom_range(0, 6)) @(posedge clk);
      if (evict_busy[core] && (evict_line[core] == line)) continue;
      current = state_of(core, line);
      if (current == I) begin
        busy[core] = 1;
        busy_line[core] = line;
        busy_op[core] = (pick < 60) ? OP_READ_SHARED : OP_READ_UNIQUE;
        req_queue.push_back({4'(core), 2'($urandom_range(0, 3)), 6'(core), line, busy_op[core]});
      end else if (((current == S) || (current == F)) && (pick < 40)) begin
        busy[core] = 1;
        busy_line[core] = line;
        busy_op[core] = OP_UPGRADE;
        req_queue.push_back({4'(core), 2'b00, 6'(core), line, OP_UPGRADE});
      end else if ((current == E) && (pick < 30)) begin
        store(core, line);
      end else if ((pick < 70) && (current != M)) begin
        state[core][line] = I;
      end else if (!evict_busy[core]) begin
        evict_busy[core]  = 1;
        evict_line[core]  = line;
        evict_dirty[core] = current == M;
        evict_data[core]  = data[core][line];
        state[core][line] = I;
        if (current == M) begin
          ursp_queue.push_back({4'(core), 5'd0, 3'd0, line, URSP_WRITE_BACK});
          udat_queue.push_back(
              {4'(core), evict_data[core][255:0], 1'b0, 5'd0, MY_SLICE, UDAT_WRITE_BACK});
          udat_queue.push_back(
              {4'(core), evict_data[core][511:256], 1'b1, 5'd0, MY_SLICE, UDAT_WRITE_BACK});
        end else begin
          ursp_queue.push_back({4'(core), 5'd0, 3'd0, line, URSP_EVICT_CLEAN});
        end
      end
    end
  endtask

  // Requests for one line commit in the order they reached the slice, read
  // from the ports and the commit and allocation hooks
  int arrival[32];
  int last_arrival[logic [`HYL_LINE_W-1:0]];

  always @(posedge clk) begin
    if (rst) begin
      last_arrival.delete();
    end else begin
      if (dut.commit_valid && !dut.commit_entry[5]) begin
        if (last_arrival.exists(dut.commit_line) &&
            (arrival[dut.commit_entry[4:0]] < last_arrival[dut.commit_line])) begin
          fail($sformatf("line %h: request of cycle %0d served after one of cycle %0d",
                         dut.commit_line, arrival[dut.commit_entry[4:0]],
                         last_arrival[dut.commit_line]));
        end
        last_arrival[dut.commit_line] = arrival[dut.commit_entry[4:0]];
      end
      if (s_req_valid && s_req_ready) begin
        if (!dut.alloc_valid || dut.alloc_entry[5]) fail("request taken without its allocation");
        else arrival[dut.alloc_entry[4:0]] = cycle;
      end
      if (dut.u_tracker.maint_alloc) arrival[dut.alloc_entry[4:0]] = cycle;
    end
  end

  // One writer or many readers, and at most one F
  always @(posedge clk) begin
    if (!rst) begin
      foreach (lines[k]) begin
        automatic int owners = 0;
        automatic int forwarders = 0;
        automatic int sharers = 0;
        for (int core = 0; core < 8; core++) begin
          automatic state_t current = state_of(core, lines[k]);
          if ((current == M) || (current == E)) owners++;
          if (current == F) forwarders++;
          if (current == S) sharers++;
        end
        if ((owners > 1) || ((owners == 1) && (forwarders + sharers > 0)) || (forwarders > 1)) begin
          fail($sformatf(
               "line %h: %0d owners, %0d forwarders, %0d sharers",
               lines[k],
               owners,
               forwarders,
               sharers
               ));
        end
      end
    end
  end

  // Double-bit errors in data array rows of the sets in use
  always @(posedge clk) begin
    if (!rst && init_done && (ECCERR != 0) && ($urandom_range(0, 2999) == 0)) begin
      automatic int banks = ((SET_SPAN > 0) && (SET_SPAN < 4)) ? SET_SPAN : 4;
      automatic logic [1:0] bank = 2'($urandom_range(0, banks - 1));
      automatic logic [12:0] row = 13'($urandom_range(0, 31));
      automatic int first = $urandom_range(0, 255);
      automatic int second = (first / 64) * 64 + (first + 1) % 64;
      dut.u_data_array.tb_flip(bank, row, 9'(first));
      dut.u_data_array.tb_flip(bank, row, 9'(second));
    end
  end

  // A dirty victim with an uncorrectable error goes to memory as it is. A
  // maintenance entry's victim is its own line and has no victim re-read, so
  // we find it by the buffer entry that the entry holds.
  logic [`HYL_LINE_W-1:0] victim_line[`HYL_WB_ENTRIES];
  always @(posedge clk) begin
    if (dut.u_tracker.v_valid && dut.u_tracker.e_wb_reserved[dut.u_tracker.v_id]) begin
      victim_line[dut.u_tracker.e_wb_index[dut.u_tracker.v_id]] = dut.u_tracker.v_line;
    end
    if (dut.da_done_valid && dut.da_done_err && (dut.da_done_slot >= `HYL_SLOT_WB_OUT)) begin
      automatic int index = dut.da_done_slot - `HYL_SLOT_WB_OUT;
      automatic logic [`HYL_LINE_W-1:0] line = victim_line[index];
      for (int id = 0; id < `HYL_ENTRIES; id++) begin
        if (dut.u_tracker.e_wb_reserved[id] && (dut.u_tracker.e_wb_index[id] == index) &&
            (dut.u_tracker.e_agent[id] == `HYL_MAINT_AGENT))
          line = dut.u_tracker.e_line[id];
      end
      poisoned[line] = 1;
    end
  end

  // Event counts and the shortest request-to-beat time at the slice ports
  int parks[4];
  int retries = 0;
  int victim_reads = 0;
  int udat_refusals = 0;
  int fixups = 0;
  int back_invalidations = 0;
  int request_cycle[8];
  int min_latency = 1000;

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.w_parked) parks[dut.u_tracker.w_final_reason]++;
      if (dut.w_valid && dut.w_retry && !dut.w_hold) retries++;
      if (dut.w_valid && (dut.w_kind == 3'd4)) victim_reads++;
      if (dut.w_valid && (dut.w_kind == 3'd5)) fixups++;
      if (dut.u_pipe.job1_valid) back_invalidations++;
      if (s_req_valid && s_req_ready) request_cycle[s_req_flit[`HYL_REQ_W+:3]] = cycle;
      if (m_ddat_valid && !m_ddat_flit[`HYL_DDAT_BEAT]) begin
        automatic int latency = cycle - request_cycle[m_ddat_flit[2:0]];
        if (latency < min_latency) min_latency = latency;
      end
    end
  end

  // Scan share: a scan that has waited 16 cycles lets no request pass by, and
  // a waiting maintenance transaction holds the next free entry. Eight cores
  // with one request each do not fill the tracker here, so the full case is
  // only counted.
  int urgent_cycles = 0;
  int scan_grants = 0;
  int reservation_cycles = 0;
  int reservation_takes = 0;
  int scan_wait = 0;
  int scan_wait_max = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.u_pipe.u_tag_pipe.u_arb.scan_urgent) begin
        urgent_cycles++;
        if (dut.u_pipe.u_tag_pipe.u_arb.class_take[2])
          fail("a request pass went ahead of a scan that had waited 16 cycles");
      end
      if (dut.u_pipe.u_tag_pipe.u_arb.scan_grant) scan_grants++;
      // After 16 cycles of waiting the scan is urgent, and an urgent scan
      // that is eligible takes any cycle that no completion or writeback takes
      if (dut.u_pipe.u_tag_pipe.u_arb.scan_grant || !dut.u_pipe.u_tag_pipe.u_arb.scan_want) begin
        scan_wait = 0;
      end else begin
        scan_wait++;
        if (scan_wait > scan_wait_max) scan_wait_max = scan_wait;
        if ((scan_wait > 16) && !dut.u_pipe.u_tag_pipe.u_arb.scan_urgent)
          fail($sformatf("scan waited %0d cycles and is not urgent", scan_wait));
      end
      if (dut.u_pipe.u_tag_pipe.u_arb.scan_urgent && dut.u_pipe.u_tag_pipe.u_arb.scan_eligible &&
          !dut.u_pipe.u_tag_pipe.u_arb.class_any[0] && !dut.u_pipe.u_tag_pipe.u_arb.class_any[1] &&
          !dut.u_pipe.u_tag_pipe.u_arb.scan_grant)
        fail("an urgent scan was passed over in a free cycle");
      if (dut.u_tracker.s_maint_valid) begin
        if (s_req_ready) fail("request taken while a maintenance transaction waits");
        if (!dut.u_tracker.free_any) reservation_cycles++;
      end
      if (dut.u_tracker.maint_alloc && $past(
              dut.u_tracker.s_maint_valid && !dut.u_tracker.free_any
          ))
        reservation_takes++;
    end
  end

  // Maintenance operations during the traffic: set and way, ranges by address
  // around the lines in use, a range by sets, and a range at the top of the
  // address space
  int maint_ops = 0;
  int maint_kinds[4];
  bit traffic_done = 0;

  task automatic maint_run(int kind, bit flush);
    automatic int waited = 0;
    automatic logic [`HYL_LINE_W-1:0] centre = lines[$urandom_range(0, NLINES-1)];
    maint_flush <= flush;
    maint_range <= kind != 0;
    maint_first_set <= '0;
    maint_last_set <= '1;
    maint_llc_ways <= '1;
    case (kind)
      1: begin
        maint_first_line <= centre - 42'($urandom_range(0, 40));
        maint_last_line  <= centre + 42'($urandom_range(0, 40));
      end
      2: begin
        maint_first_line <= centre - 42'(1 << SET_W) * 42'(`HYL_WAYS);
        maint_last_line  <= centre + 42'($urandom_range(0, 100));
      end
      3: begin
        maint_first_line <= '1 - 42'($urandom_range(0, 60));
        maint_last_line  <= '1;
      end
      default: begin
        maint_first_line <= '0;
        maint_last_line  <= '0;
      end
    endcase
    @(posedge clk);
    maint_start <= 1'b1;
    @(posedge clk);
    maint_start <= 1'b0;
    while (!maint_done) begin
      @(posedge clk);
      waited++;
      if (waited > MAINT_LIMIT) $fatal(1, "maintenance kind %0d did not finish", kind);
    end
    maint_ops++;
    maint_kinds[kind]++;
  endtask

  bit maint_thread_done = 0;

  task automatic maint_thread();
    while (!traffic_done) begin
      repeat ($urandom_range(50, 400)) @(posedge clk);
      if (!traffic_done) maint_run($urandom_range(0, 3), $urandom_range(0, 1));
    end
    maint_thread_done = 1;
  endtask

  initial begin
    automatic int count = 0;
    while (count < NLINES) begin
      automatic logic [`HYL_LINE_W-1:0] line = {$urandom, $urandom} & 42'h0000fffffff;
      automatic bit seen = 0;
      if (SET_SPAN > 0) line[SET_W-1:0] = SET_W'($urandom_range(0, SET_SPAN - 1));
      for (int k = 0; k < count; k++) begin
        if (lines[k] == line) seen = 1;
      end
      if ((`HYL_SLICE_OF(line) == MY_SLICE) && !seen) begin
        lines[count] = line;
        golden[line] = mem_get(line);
        count++;
      end
    end

    repeat (5) @(posedge clk);
    rst = 0;
    wait (init_done);

    for (int core = 0; core < 8; core++) begin
      fork
        automatic int index = core;
        begin
          core_thread(index);
          threads_done++;
        end
      join_none
    end

    if (MAINT != 0) begin
      fork
        maint_thread();
      join_none
    end

    fork
      wait (threads_done == 8);
      begin
        repeat (WATCHDOG) @(posedge clk);
        for (int core = 0; core < 8; core++) begin
          $display("core %0d: busy %0d line %h op %0d eviction %0d", core, busy[core],
                   busy_line[core], busy_op[core], evict_busy[core]);
        end
        $fatal(1, "watchdog: %0d operations done", done_ops);
      end
    join_any

    // A last request may wait behind a maintenance walk, so we give the cores
    // the retirement bound, with 50 cycles for memory and 20 for a core
    traffic_done = 1;
    for (int waited = 0; waited < 40 * (2 * 50 + 2 * 20 + 64); waited++) begin
      automatic bit idle = 1;
      for (int core = 0; core < 8; core++) begin
        if (busy[core] || evict_busy[core]) idle = 0;
      end
      if (idle) break;
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    for (int core = 0; core < 8; core++) begin
      if (busy[core] || evict_busy[core]) fail($sformatf("core %0d never finished", core));
    end

    // A last flush of everything leaves memory with the newest data and every
    // L2 empty
    if (MAINT != 0) begin
      wait (maint_thread_done);
      maint_run(0, 1'b1);
      repeat (20) @(posedge clk);
      foreach (lines[k]) begin
        if (!poisoned.exists(lines[k]) && (mem_get(lines[k]) !== golden[lines[k]]))
          fail($sformatf("line %h: memory after the flush differs from the newest data", lines[k]));
        for (int core = 0; core < 8; core++) begin
          if (state_of(core, lines[k]) != I)
            fail($sformatf("line %h: core %0d holds it after the flush", lines[k], core));
        end
      end
      $display("%0d maintenance operations (set-way %0d, by address %0d, by sets %0d, top %0d)",
               maint_ops, maint_kinds[0], maint_kinds[1], maint_kinds[2], maint_kinds[3]);
      $display("scan grants %0d, urgent cycles %0d, longest scan wait %0d", scan_grants,
               urgent_cycles, scan_wait_max);
      $display("reservation cycles %0d, entries taken on a reservation %0d", reservation_cycles,
               reservation_takes);
      if (maint_kinds[1] == 0 || maint_kinds[3] == 0) fail("no range walked by address");
      if (urgent_cycles == 0) fail("no scan ever waited 16 cycles");
    end
    $display("%0d grants, shortest request-to-beat %0d cycles", grants, min_latency);
    $display("%0d core data beats refused", udat_refusals);
    if (udat_refusals == 0) fail("no core data beat was refused");
    $display("parks: set %0d, writeback buffer %0d, snoop queue %0d; %0d retries", parks[0],
             parks[1], parks[2], retries);
    $display("%0d back-invalidations, %0d victim reads, %0d fixups", back_invalidations,
             victim_reads, fixups);

    // Every writeback buffer entry is back once the slice is idle
    for (int index = 0; index < `HYL_WB_ENTRIES; index++) begin
      automatic bit pooled = 0;
      for (int k = 0; k < dut.u_tracker.pool_count_reg; k++) begin
        if (dut.u_tracker.pool_index_reg[k] == index) pooled = 1;
      end
      if ((dut.u_mem_handler.wb_state_reg[index] != dut.u_mem_handler.WB_FREE) && !pooled)
        fail($sformatf("writeback buffer entry %0d is still held at the end", index));
    end
    $display("%0d writeback buffer entries given back at the write stage, %0d of them beside a cancel",
             wb_drops, wb_meetings);
    if (wb_meetings == 0) fail("no cancel met a give-back at the write stage");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Core data beats. An entry may note a beat only at an edge where the slice
  // takes one with that beat number. A refused beat is taken in the next
  // cycle, so noting it early changes no data and only the beat flags show it.
  // These processes stay at the end of the module so that those above keep
  // their random streams.
  always @(negedge clk) begin
    if (!rst && s_udat_valid && !s_udat_ready) udat_refusals++;
  end

  for (genvar k = 0; k < `HYL_ENTRIES + `HYL_NUM_CORES; k++) begin : g_beat_check
    logic [1:0] beats_before;
    bit taken;
    bit taken_beat;
    bit armed = 0;

    always @(negedge clk) begin
      if (armed) begin
        for (int b = 0; b < 2; b++) begin
          if (dut.u_tracker.g_entry[k].u_entry.beats_reg[b] && !beats_before[b] &&
              !(taken && (taken_beat == b)))
            fail($sformatf("entry %0d noted beat %0d that the slice did not take", k, b));
        end
      end
      beats_before = dut.u_tracker.g_entry[k].u_entry.beats_reg;
      taken = s_udat_valid && s_udat_ready;
      taken_beat = s_udat_flit[`HYL_UDAT_BEAT];
      armed = 1;
    end
  end

  // Writeback buffer cancels. A pass that gives back the entry it took while
  // parked and an entry that cancels its reservation share one cancel port.
  // To make them meet, we stop memory writes now and then, so that passes
  // park on the buffer. After each stop a snoop response waits up to 16
  // cycles, unless the pass in decide holds an entry that it will not use or
  // the pass in S2 holds one.
  bit response_gate = 0;

  wire give_back_next = dut.u_pipe.u_tag_pipe.u_write.d_valid &&
      !dut.u_pipe.u_tag_pipe.u_write.d_scan && !dut.u_pipe.u_tag_pipe.u_write.a_need_wb &&
      dut.u_tracker.e_wb_reserved[dut.u_tracker.d_id] && !dut.u_tracker.e_victim_phase[dut.u_tracker.d_id];

  // A pass in S2 whose entry holds a buffer entry may give it back two cycles
  // later, so its cycle opens the gate too. Released in decide alone, the
  // responses came a cycle too late for a cancel to meet the give-back after
  // arbitration took a second cycle.
  wire [`HYL_ID_W-1:0] s2_id = dut.u_pipe.u_tag_pipe.u_lookup.s2_id_reg;
  wire give_back_soon = dut.u_pipe.u_tag_pipe.u_lookup.s2_valid_reg &&
      dut.u_tracker.e_wb_reserved[s2_id] && !dut.u_tracker.e_victim_phase[s2_id];

  // Decided at the falling edge, so that the slice and the queue see one value
  always @(negedge clk) begin
    if (srsp_queue.size() == 0) response_wait = 0;
    else response_wait++;
    response_open = !response_gate || (srsp_queue.size() == 0) || (srsp_queue[0][0] == SRSP_ACK) ||
        (response_wait > 16) || give_back_next || give_back_soon;
  end

  // Stalls end with the traffic, so that the last requests finish in time
  task automatic stall_cycles(int count);
    repeat (count) if (!traffic_done) @(posedge clk);
  endtask

  initial begin
    wait (!rst);
    while (!traffic_done) begin
      stall_cycles($urandom_range(500, 1500));
      write_hold <= !traffic_done;
      stall_cycles($urandom_range(100, 300));
      write_hold <= 1'b0;
      response_gate <= !traffic_done;
      stall_cycles($urandom_range(300, 600));
      response_gate <= 1'b0;
    end
  end

  // A reservation ends once, by its send or by one cancel
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.u_tracker.w_wb_drop) begin
        wb_drops++;
        if (|dut.u_tracker.e_cancel_req[`HYL_ENTRIES-1:0]) wb_meetings++;
      end
      if (dut.u_mem_handler.wb_cancel_valid &&
          (dut.u_mem_handler.wb_state_reg[dut.u_mem_handler.wb_cancel_index] != dut.u_mem_handler.WB_RESERVED))
        fail($sformatf("cancel of writeback buffer entry %0d, which is not reserved",
                       dut.u_mem_handler.wb_cancel_index));
      if (dut.u_mem_handler.wb_send_valid &&
          (dut.u_mem_handler.wb_state_reg[dut.u_mem_handler.wb_send_index] != dut.u_mem_handler.WB_RESERVED))
        fail($sformatf("send of writeback buffer entry %0d, which is not reserved",
                       dut.u_mem_handler.wb_send_index));
    end
  end

endmodule
