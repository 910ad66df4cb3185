// Owner snoops of requests that miss the LLC, and read events, included inside tb_top

  // Beat 0 of a forwarded line at the requester, in cycles from its request
  // at the port. One snoop round trip is two slice passes, each within the
  // 18-cycle hit latency, the snoop answer and its two beats (two cycles
  // each into the slice), and the 18-cycle grant and five-cycle delivery of
  // "Channels and credits", about 70 in all. The bound leaves room above
  // that and stays far below the 400-cycle memory.
  localparam longint OWNER_BEAT_BOUND = 100;
  localparam int OWNER_MEMORY_LATENCY = 400;

  typedef enum int {
    OWNER_SHARED_E,
    OWNER_SHARED_M,
    OWNER_SHARED_DROPPED,
    OWNER_UNIQUE_E,
    OWNER_UNIQUE_M,
    OWNER_UNIQUE_SHARERS,
    OWNER_UPGRADE_RACE
  } owner_round_e;

  // Port events of one line: each core's request, its first snoop, the
  // answer to that snoop, the first data beat of the request, and every
  // memory read of the line
  longint probe_line = -1;
  longint probe_request_at [CORES];
  int     probe_txid       [CORES];
  longint probe_snoop_at   [CORES];
  int     probe_snoop_op   [CORES];
  int     probe_snoop_entry[CORES];
  longint probe_answer_at  [CORES];
  bit     probe_answer_data[CORES];
  longint probe_beat_at    [CORES];
  int     probe_grant      [CORES];
  longint probe_reads_at   [$];

  // Core requests of every opcode and snoops, counted at the ports
  bit     events_counting = 1'b0;
  longint events_requests;
  longint events_snoops;
  longint events_io_reads;
  longint events_io_writes;

  function automatic void probe_begin(longint line);
    for (int c = 0; c < CORES; c++) begin
      probe_request_at[c]  = -1;
      probe_txid[c]        = -1;
      probe_snoop_at[c]    = -1;
      probe_snoop_op[c]    = -1;
      probe_snoop_entry[c] = -1;
      probe_answer_at[c]   = -1;
      probe_answer_data[c] = 1'b0;
      probe_beat_at[c]     = -1;
      probe_grant[c]       = -1;
    end
    probe_reads_at.delete();
    probe_line = line;
  endfunction

  always @(posedge clk) begin
    if (!rst && probe_line >= 0) begin
      for (int c = 0; c < CORES; c++) begin
        bit [ `HYL_REQ_W-1:0] request;
        bit [ `HYL_SNP_W-1:0] snoop;
        bit [`HYL_SRSP_W-1:0] answer;
        bit [`HYL_DDAT_W-1:0] beat;
        request = core_req_flit[c*`HYL_REQ_W+:`HYL_REQ_W];
        snoop   = core_snp_flit[c*`HYL_SNP_W+:`HYL_SNP_W];
        answer  = core_srsp_flit[c*`HYL_SRSP_W+:`HYL_SRSP_W];
        beat    = core_ddat_flit[c*`HYL_DDAT_W+:`HYL_DDAT_W];
        if (core_req_valid[c] && longint'(request[`HYL_REQ_LINE]) == probe_line) begin
          probe_request_at[c] = cycle;
          probe_txid[c]       = int'(request[`HYL_REQ_TXID]);
          probe_beat_at[c]    = -1;
        end
        if (core_snp_valid[c] && longint'(snoop[`HYL_SNP_LINE]) == probe_line &&
            probe_snoop_at[c] < 0) begin
          probe_snoop_at[c]    = cycle;
          probe_snoop_op[c]    = int'(snoop[`HYL_SNP_OP]);
          probe_snoop_entry[c] = int'({snoop[`HYL_SNP_SLICE], snoop[`HYL_SNP_ENTRY]});
        end
        if (core_srsp_valid[c] && answer[`HYL_SRSP_KIND] == `HYL_SRSP_SNP_RESP &&
            probe_snoop_at[c] >= 0 && probe_answer_at[c] < 0 &&
            int'({answer[`HYL_SRSP_SLICE], answer[`HYL_SRSP_ENTRY]}) == probe_snoop_entry[c]) begin
          probe_answer_at[c]   = cycle;
          probe_answer_data[c] = answer[`HYL_SRSP_DATA];
        end
        if (core_ddat_valid[c] && !beat[`HYL_DDAT_BEAT] && probe_request_at[c] >= 0 &&
            probe_beat_at[c] < 0 && int'(beat[`HYL_DDAT_TXID]) == probe_txid[c]) begin
          probe_beat_at[c] = cycle;
          probe_grant[c]   = int'(beat[`HYL_DDAT_GRANT]);
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (mem_arvalid[p] && mem_arready[p] &&
            longint'(mem_araddr[p*`HYL_PA_W+6+:`HYL_LINE_W]) == probe_line)
          probe_reads_at.push_back(cycle);
      end
    end
    if (!rst && events_counting) begin
      events_requests += $countones(core_req_valid);
      events_snoops += $countones(core_snp_valid);
    end
  end

  function automatic string owner_round_name(owner_round_e kind);
    case (kind)
      OWNER_SHARED_E:       return "ReadShared, owner in E";
      OWNER_SHARED_M:       return "ReadShared, owner in M";
      OWNER_SHARED_DROPPED: return "ReadShared, owner dropped the line";
      OWNER_UNIQUE_E:       return "ReadUnique, owner in E";
      OWNER_UNIQUE_M:       return "ReadUnique, owner in M";
      OWNER_UNIQUE_SHARERS: return "ReadUnique, sharer and forwarder";
      default:              return "two Upgrades, the second with its bit clear";
    endcase
  endfunction

  function automatic string snoop_name(int opcode);
    case (opcode)
      -1:                   return "none";
      `HYL_SNP_SHARED:      return "SnpShared";
      `HYL_SNP_UNIQUE:      return "SnpUnique";
      `HYL_SNP_INV:         return "SnpInv";
      default:              return "SnpOnce";
    endcase
  endfunction

  function automatic string grant_name(int grant);
    case (grant)
      -1:                   return "no data";
      `HYL_GRANT_F:         return "F";
      `HYL_GRANT_E:         return "E";
      `HYL_GRANT_M:         return "M";
      default:              return "none";
    endcase
  endfunction

  // A snoop of the line to a core, ahead of every memory read of the line
  function automatic void expect_snoop_first(string what, int requester, int core, int opcode);
    if (probe_snoop_at[core] < 0) begin
      tb_error($sformatf("%s: no snoop of X reached core %0d, expected %s", what, core,
                         snoop_name(opcode)));
      return;
    end
    if (probe_snoop_op[core] != opcode)
      tb_error($sformatf("%s: core %0d was sent %s of X, expected %s", what, core,
                         snoop_name(probe_snoop_op[core]), snoop_name(opcode)));
    if (probe_reads_at.size() > 0 && probe_reads_at[0] < probe_snoop_at[core])
      tb_error($sformatf("%s: memory read of X at cycle %0d, %0d cycles after core %0d's request and before %s to core %0d at cycle %0d",
                         what, probe_reads_at[0], probe_reads_at[0] - probe_request_at[requester],
                         requester, snoop_name(opcode), core, probe_snoop_at[core]));
  endfunction

  // Core 0 reads X under a one-way class mask and core 3's read of Y takes
  // that way, so in the non-inclusive build only the filter keeps X. Core 2
  // then asks for X with another class. In the inclusive build Y fills a way
  // of its own class instead, so X stays in the LLC and every fallback is a
  // hit there.
  task automatic owner_round(owner_round_e kind, int slice, int set);
    longint lines[$];
    longint x;
    longint y;
    longint events_before;
    longint events_after;
    longint reads_before;
    int     way;
    int     requester;
    int     owner;
    int     expected_reads;
    int     expected_grant;
    int     expected_state;
    int     owner_state;
    bit     data_expected;
    string  what;

    way  = $urandom_range(WAYS - 1);
    what = $sformatf("%s (slice %0d set %0d way %0d)", owner_round_name(kind), slice, set, way);
    apb_write(REG_COS_MASK + 4, 32'(1) << way);
    apb_write(REG_COS_MASK + 12, 32'(1) << ((way + 1) % WAYS));
    set_lines(slice, set, 2, lines);
    x = lines[0];
    y = lines[1];
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 1;

    // Owner, then sharers, then Y
    push(0, make_op(OP_LOAD, x));
    wait_idle();
    if (kind == OWNER_SHARED_M || kind == OWNER_UNIQUE_M) begin
      push(0, make_op(OP_STORE, x));
      wait_idle();
    end
    if (kind == OWNER_UNIQUE_SHARERS || kind == OWNER_UPGRADE_RACE) begin
      push(1, make_op(OP_LOAD, x));
      wait_idle();
    end
    if (INCLUSIVE) l2_cfg[3].cos = 3;
    push(3, make_op(OP_LOAD, y, AFTER_DROP));
    wait_idle();
    if (kind == OWNER_SHARED_DROPPED) begin
      push(0, make_op(OP_EVICT, x));
      wait_idle();
    end

    // The request under test
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 2;
    read_event(EVT_MEM_READ, events_before);
    reads_before = memory_reads();
    probe_begin(x);
    case (kind)
      OWNER_SHARED_E, OWNER_SHARED_M, OWNER_SHARED_DROPPED: push(2, make_op(OP_LOAD, x));
      OWNER_UNIQUE_E, OWNER_UNIQUE_M, OWNER_UNIQUE_SHARERS: push(2, make_op(OP_STORE, x));
      default: begin
        push(0, make_op(OP_STORE, x));
        push(1, make_op(OP_STORE, x));
      end
    endcase
    wait_idle();
    probe_line = -1;
    read_event(EVT_MEM_READ, events_after);

    // Who asked, who was snooped, and what they should end with
    requester      = 2;
    owner          = 0;
    data_expected  = 1'b1;
    expected_reads = 0;
    owner_state    = ST_I;
    case (kind)
      OWNER_SHARED_E: begin
        expected_grant = `HYL_GRANT_F;
        expected_state = ST_F;
        owner_state    = ST_S;
      end
      OWNER_SHARED_M: begin
        expected_grant = `HYL_GRANT_F;
        expected_state = ST_F;
        owner_state    = ST_S;
      end
      OWNER_SHARED_DROPPED: begin
        data_expected  = 1'b0;
        expected_reads = INCLUSIVE ? 0 : 1;
        expected_grant = `HYL_GRANT_E;
        expected_state = ST_E;
      end
      OWNER_UNIQUE_E: begin
        expected_grant = `HYL_GRANT_E;
        expected_state = ST_M;
      end
      OWNER_UNIQUE_M: begin
        expected_grant = `HYL_GRANT_M;
        expected_state = ST_M;
      end
      OWNER_UNIQUE_SHARERS: begin
        owner          = 1;
        expected_grant = `HYL_GRANT_E;
        expected_state = ST_M;
      end
      default: begin
        // The Upgrade that got data lost the race, and its snoop goes to the winner
        requester = (probe_beat_at[1] >= 0) ? 1 : 0;
        owner     = 1 - requester;
        if (probe_beat_at[0] >= 0 && probe_beat_at[1] >= 0)
          tb_error($sformatf("%s: both Upgrades were answered with data", what));
        if (probe_beat_at[0] < 0 && probe_beat_at[1] < 0)
          tb_error($sformatf("%s: neither Upgrade was answered with data", what));
        expected_grant = `HYL_GRANT_M;
        expected_state = ST_M;
      end
    endcase

    // Snoops before memory
    case (kind)
      OWNER_SHARED_E, OWNER_SHARED_M, OWNER_SHARED_DROPPED:
      expect_snoop_first(what, requester, owner, `HYL_SNP_SHARED);
      OWNER_UNIQUE_SHARERS: begin
        expect_snoop_first(what, requester, 1, `HYL_SNP_UNIQUE);
        expect_snoop_first(what, requester, 0, `HYL_SNP_INV);
      end
      default: expect_snoop_first(what, requester, owner, `HYL_SNP_UNIQUE);
    endcase
    if (probe_answer_at[owner] >= 0 && probe_answer_data[owner] != data_expected)
      tb_error($sformatf("%s: core %0d answered with data %0d, expected %0d", what, owner,
                         probe_answer_data[owner], data_expected));

    // Memory reads of X, at the port and in MEM_READ
    if (probe_reads_at.size() != expected_reads)
      tb_error($sformatf("%s: %0d memory reads of X, expected %0d (%s)", what,
                         probe_reads_at.size(), expected_reads,
                         data_expected ? "the owner sent data" :
                         INCLUSIVE ? "the fallback is the LLC copy" :
                         "the fallback is memory"));
    if (!data_expected && probe_reads_at.size() > 0 && probe_answer_at[owner] >= 0 &&
        probe_reads_at[0] <= probe_answer_at[owner])
      tb_error($sformatf("%s: memory read of X at cycle %0d, before core %0d's snoop answer at cycle %0d",
                         what, probe_reads_at[0], owner, probe_answer_at[owner]));
    if (events_after - events_before != expected_reads)
      tb_error($sformatf("%s: MEM_READ counted %0d, expected %0d (%0d reads at the ports)", what,
                         events_after - events_before, expected_reads,
                         memory_reads() - reads_before));

    // Grant, states and the first beat
    if (probe_grant[requester] != expected_grant)
      tb_error($sformatf("%s: core %0d granted %s, expected %s", what, requester,
                         grant_name(probe_grant[requester]), grant_name(expected_grant)));
    if (l2_state(requester, x) != expected_state)
      tb_error($sformatf("%s: core %0d holds X in state %0d, expected %0d", what, requester,
                         l2_state(requester, x), expected_state));
    if (l2_state(owner, x) != owner_state)
      tb_error($sformatf("%s: core %0d holds X in state %0d after its snoop, expected %0d", what,
                         owner, l2_state(owner, x), owner_state));
    if (kind == OWNER_UNIQUE_SHARERS && l2_state(0, x) != ST_I)
      tb_error($sformatf("%s: core 0 holds X in state %0d after its SnpInv", what,
                         l2_state(0, x)));
    if (data_expected && kind != OWNER_UPGRADE_RACE && probe_beat_at[requester] >= 0) begin
      $display("%s: beat 0 at core %0d %0d cycles after the request", what, requester,
               probe_beat_at[requester] - probe_request_at[requester]);
      if (probe_beat_at[requester] - probe_request_at[requester] > OWNER_BEAT_BOUND)
        tb_error($sformatf("%s: beat 0 reached core %0d %0d cycles after its request, expected within %0d",
                           what, requester, probe_beat_at[requester] - probe_request_at[requester],
                           OWNER_BEAT_BOUND));
    end
  endtask

  task automatic t_noninc_owner_snoop_first();
    int slice;
    int set;
    int round;
    set_memory(OWNER_MEMORY_LATENCY, OWNER_MEMORY_LATENCY, OWNER_MEMORY_LATENCY, 100, 0, 0);
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 16);
    round = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int kind = OWNER_SHARED_E; kind <= OWNER_UPGRADE_RACE; kind++) begin
        owner_round(owner_round_e'(kind), (slice + round) % 8, set + round);
        round++;
      end
    end
    apb_write(REG_COS_MASK + 4, 32'hFFFF);
    apb_write(REG_COS_MASK + 12, 32'hFFFF);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    print_stats();
    final_sweep();
  endtask

  // Read events of one phase
  task automatic events_begin();
    apb_write(REG_EVT_COUNT + 12'(4 * EVT_READ_HIT), 0);
    apb_write(REG_EVT_COUNT + 12'(4 * EVT_READ_MISS), 0);
    apb_write(REG_EVT_COUNT + 12'(4 * EVT_PARK), 0);
    events_requests  = 0;
    events_snoops    = 0;
    events_io_reads  = u_io.line_reads;
    events_io_writes = u_io.line_writes;
    events_counting  = 1'b1;
  endtask

  // Every request of the request channel counts once: the cores' requests
  // seen at the ports and the I/O bridge's IoRead and IoWrite, one per line
  // operation of the I/O port
  task automatic events_check(string what);
    longint hits;
    longint misses;
    longint parks;
    longint io_requests;
    events_counting = 1'b0;
    io_requests = u_io.line_reads - events_io_reads + u_io.line_writes - events_io_writes;
    read_event(EVT_READ_HIT, hits);
    read_event(EVT_READ_MISS, misses);
    read_event(EVT_PARK, parks);
    $display("%s: READ_HIT %0d, READ_MISS %0d, PARK %0d, %0d core requests, %0d I/O line operations",
             what, hits, misses, parks, events_requests, io_requests);
    if (hits + misses != events_requests + io_requests)
      tb_error($sformatf("%s: READ_HIT + READ_MISS = %0d + %0d = %0d for %0d requests (%0d from the cores, %0d from the I/O port), expected one event per request",
                         what, hits, misses, hits + misses, events_requests + io_requests,
                         events_requests, io_requests));
  endtask

  task automatic events_wait_cores(int cores[$], string what);
    foreach (cores[k]) wait_core_idle(cores[k], what);
  endtask

  // Core 2 leaves D dirty in way r of the LLC, core 7's read of Q keeps way
  // q behind its held CompAck, and eleven lines held in E outside the LLC
  // fill the rest of the filter set. Core 2's miss on R must replace D and
  // back-invalidate one of the eleven. In the moved rounds COS_MASK[2] goes
  // from way r to way q while that snoop waits, so a request that chooses
  // its way again finds none and parks until Q retires.
  task automatic events_filter_victim_round(int slice, int set, bit moved);
    longint lines[$];
    longint d;
    longint q;
    longint r;
    int     holders[$];
    int     way_q;
    int     way_l;
    int     way_r;
    int     waited;
    longint snoops;
    string  what;

    holders = '{0, 1, 3, 4, 5, 6};
    way_q = $urandom_range(WAYS - 1);
    way_l = (way_q + 1 + $urandom_range(WAYS - 3)) % WAYS;
    do way_r = $urandom_range(WAYS - 1); while (way_r == way_q || way_r == way_l);
    what = $sformatf("filter victim round (slice %0d set %0d, ways q %0d l %0d r %0d%s)", slice,
                     set, way_q, way_l, way_r, moved ? ", mask moved" : "");
    set_lines(slice, set, 14, lines);
    q = lines[0];
    r = lines[12];
    d = lines[13];
    apb_write(REG_COS_MASK + 12, 32'(1) << way_q);
    apb_write(REG_COS_MASK + 4, 32'(1) << way_l);
    apb_write(REG_COS_MASK + 8, 32'(1) << way_r);
    events_begin();

    l2_cfg[2].cos = 2;
    push(2, make_op(OP_STORE, d));
    push(2, make_op(OP_EVICT, d));
    wait_idle();

    l2_cfg[7].cos = 3;
    l2_cfg[7].hold_compacks = 1'b1;
    push(7, make_op(OP_LOAD, q));
    for (waited = 0; waited < 5000 && l2_state(7, q) == ST_I; waited++) @(posedge clk);
    if (waited == 5000) tb_error($sformatf("%s: core 7 was not granted Q", what));

    foreach (holders[k]) l2_cfg[holders[k]].cos = 1;
    for (int k = 1; k < 12; k++) push(holders[(k - 1) % holders.size()], make_op(OP_LOAD, lines[k]));
    events_wait_cores(holders, what);

    // R's back-invalidation waits in the holder's snoop buffer
    foreach (holders[k]) l2_cfg[holders[k]].hold_snoops = 1'b1;
    snoops = events_snoops;
    push(2, make_op(OP_LOAD, r));
    if (!INCLUSIVE) begin
      for (waited = 0; waited < 5000 && events_snoops == snoops; waited++) @(posedge clk);
      if (waited == 5000) tb_error($sformatf("%s: R's miss sent no back-invalidation", what));
    end else begin
      wait_cycles(40);
    end
    if (moved) apb_write(REG_COS_MASK + 8, 32'(1) << way_q);
    wait_cycles(8);
    foreach (holders[k]) l2_cfg[holders[k]].hold_snoops = 1'b0;
    wait_cycles(300);
    l2_cfg[7].hold_compacks = 1'b0;
    wait_idle();
    events_check(what);
    if (l2_state(2, r) != ST_E)
      tb_error($sformatf("%s: core 2 holds R in state %0d, expected E", what, l2_state(2, r)));
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
  endtask

  // Eight cores and the I/O port on two sets under narrow masks, with
  // IO_MASK rewritten under the traffic
  task automatic events_random_phase();
    longint lines[$];
    longint hot[$];
    bit [15:0] io_masks[3];
    bit [15:0] io_mask;
    bit     writer_on;
    bit     writer_done;
    int     mask_writes;

    io_masks = '{16'h0202, 16'h0200, 16'h0002};
    apb_write(REG_COS_MASK, 32'h0200);
    apb_write(REG_COS_MASK + 4, 32'h0002);
    apb_write(REG_COS_MASK + 8, 32'h0200);
    apb_write(REG_COS_MASK + 12, 32'h0002);
    io_mask = 16'h0202;
    apb_write(REG_IO_MASK, {16'h0, io_mask});
    set_lines(4, 2, 14, lines);
    hot = lines;
    set_lines(7, 392, 14, lines);
    foreach (lines[k]) hot.push_back(lines[k]);
    for (int c = 0; c < CORES; c++) begin
      l2_backpressure(c);
      l2_cfg[c].issue_pct    = 60;
      l2_cfg[c].load_weight  = 45;
      l2_cfg[c].store_weight = 40;
      l2_cfg[c].evict_weight = 15;
      l2_hot[c] = hot;
    end
    u_io.hot           = hot;
    u_io.issue_pct     = 15;
    u_io.write_pct     = 50;
    u_io.full_line_pct = 30;
    u_io.id_count      = 4;
    events_begin();

    random_traffic(1'b1);
    u_io.random_on = 1'b1;
    writer_on   = 1'b1;
    writer_done = 1'b0;
    mask_writes = 0;
    fork
      begin
        while (writer_on) begin
          wait_cycles($urandom_range(300, 20));
          if (!writer_on) break;
          io_mask = io_masks[$urandom_range(2)];
          apb_write(REG_IO_MASK, {16'h0, io_mask});
          mask_writes++;
        end
        writer_done = 1'b1;
      end
    join_none
    wait_cycles(traffic_cycles / 4);
    writer_on = 1'b0;
    while (!writer_done) @(posedge clk);

    // Traffic stops after IO_MASK goes from 0x0200 to 0x0002
    apb_write(REG_IO_MASK, 32'h0200);
    wait_cycles($urandom_range(100, 10));
    apb_write(REG_IO_MASK, 32'h0002);
    random_traffic(1'b0);
    u_io.random_on = 1'b0;
    wait_idle(4 * longint'(watchdog_bound()));
    $display("IO_MASK written %0d times under traffic", mask_writes + 2);
    u_io.print_stats();
    print_stats();
    events_check("random phase");
    if (u_io.line_reads == 0 || u_io.line_writes == 0)
      tb_error("the random phase made no I/O line read or write");
    apb_write(REG_IO_MASK, 32'h0003);
    for (int c = 0; c < 4; c++) apb_write(REG_COS_MASK + 12'(4 * c), 32'hFFFF);
  endtask

  task automatic t_read_events_once();
    int slice;
    int set;
    start_test();
    slice = $urandom_range(7);
    set   = 400 + $urandom_range(400);
    for (int round = 0; round < 4; round++)
      events_filter_victim_round((slice + round) % 8, set + round, round % 2 == 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    apb_write(REG_COS_MASK + 4, 32'hFFFF);
    apb_write(REG_COS_MASK + 8, 32'hFFFF);
    apb_write(REG_COS_MASK + 12, 32'hFFFF);
    events_random_phase();
    final_sweep();
  endtask
