// Waiting queues and same-set meetings, included inside tb_top

  localparam int QUEUE_SET_LINES = 24;
  localparam int QUEUE_MAX_OFFSET = 5;
  localparam int QUEUE_STREAM_SETS = 16;
  localparam int QUEUE_STREAM_LINES = 8;
  localparam int QUEUE_SHARED_LINES = 12;
  localparam bit [11:0] QUEUE_COS_LAST = REG_COS_MASK + 12'hC;

  // Port watchdog and counts of the slice under test

  bit     queue_watch_on = 1'b0;
  longint queue_bound;
  int     queue_late;
  int     queue_slice = -1;
  longint queue_writes_open [`HYL_NUM_SLICES];
  longint queue_writes_most;
  longint queue_snoops_open [`HYL_NUM_SLICES];
  longint queue_snoops_most;
  longint queue_mask_with_ack;
  longint queue_mask_with_request;
  longint queue_dropped = 0;

  bit        queue_writer_on = 1'b0;
  bit        queue_writer_busy = 1'b0;
  int        queue_mask_writes;
  bit [15:0] queue_masks [4];
  bit [15:0] queue_mask_choices [$];
  bit        queue_mask_class0_only;

  function automatic void queue_counts_clear();
    queue_writes_open       = '{default: 0};
    queue_snoops_open       = '{default: 0};
    queue_writes_most       = 0;
    queue_snoops_most       = 0;
    queue_mask_with_ack     = 0;
    queue_mask_with_request = 0;
    queue_late              = 0;
  endfunction

  // Open requests and evictions of every core against the retirement bound,
  // measured from the cycle they left the core
  for (genvar c = 0; c < CORES; c++) begin : g_queue_watch
    always @(posedge clk) begin
      if (!rst && queue_watch_on && cycle % 16 == 0) begin
        for (int t = 0; t < NUM_TXIDS; t++) begin
          if (g_core[c].u_l2.requests[t].valid &&
              cycle - g_core[c].u_l2.requests[t].sent > queue_bound) begin
            queue_late++;
            if (queue_late <= 4)
              tb_error($sformatf("core %0d txid %0d line %0h opcode %0d open for %0d cycles, bound %0d",
                                 c, t, g_core[c].u_l2.requests[t].line,
                                 g_core[c].u_l2.requests[t].opcode,
                                 cycle - g_core[c].u_l2.requests[t].sent, queue_bound));
          end
        end
        for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
          if (g_core[c].u_l2.wb_buffer[s].valid && !l2_cfg[c].hold_evictions &&
              cycle - g_core[c].u_l2.wb_buffer[s].sent > queue_bound) begin
            queue_late++;
            if (queue_late <= 4)
              tb_error($sformatf("core %0d eviction of line %0h to slice %0d open for %0d cycles, bound %0d",
                                 c, g_core[c].u_l2.wb_buffer[s].line, s,
                                 cycle - g_core[c].u_l2.wb_buffer[s].sent, queue_bound));
          end
        end
      end
    end
  end

  // Memory writes and snoops open per slice, and class mask writes that meet
  // a CompAck or a request of the slice under test in their access phase
  always @(posedge clk) begin
    if (rst) begin
      queue_writes_open = '{default: 0};
      queue_snoops_open = '{default: 0};
    end else begin
      bit mask_access;
      for (int p = 0; p < PORTS; p++) begin
        int slice;
        if (mem_awvalid[p] && mem_awready[p]) begin
          slice = p * `HYL_SLICES_PER_PORT +
              int'(mem_awid[p*`HYL_MEM_ID_W+`HYL_MEM_ID_W-2+:2]);
          queue_writes_open[slice]++;
        end
        if (mem_bvalid[p] && mem_bready[p]) begin
          slice = p * `HYL_SLICES_PER_PORT + int'(mem_bid[p*`HYL_MEM_ID_W+`HYL_MEM_ID_W-2+:2]);
          queue_writes_open[slice]--;
        end
      end
      mask_access = apb_psel && apb_penable && apb_pwrite && apb_paddr >= REG_COS_MASK &&
          apb_paddr <= QUEUE_COS_LAST;
      for (int c = 0; c < CORES; c++) begin
        bit [`HYL_SNP_W-1:0]  snoop;
        bit [`HYL_SRSP_W-1:0] answer;
        bit [`HYL_REQ_W-1:0]  request;
        snoop   = core_snp_flit[c*`HYL_SNP_W+:`HYL_SNP_W];
        answer  = core_srsp_flit[c*`HYL_SRSP_W+:`HYL_SRSP_W];
        request = core_req_flit[c*`HYL_REQ_W+:`HYL_REQ_W];
        if (core_snp_valid[c]) queue_snoops_open[int'(snoop[`HYL_SNP_SLICE])]++;
        if (core_srsp_valid[c] && answer[`HYL_SRSP_KIND] == `HYL_SRSP_SNP_RESP)
          queue_snoops_open[int'(answer[`HYL_SRSP_SLICE])]--;
        if (mask_access && core_srsp_valid[c] && answer[`HYL_SRSP_KIND] == `HYL_SRSP_COMP_ACK &&
            int'(answer[`HYL_SRSP_SLICE]) == queue_slice)
          queue_mask_with_ack++;
        if (mask_access && core_req_valid[c] &&
            slice_of(longint'(request[`HYL_REQ_LINE])) == queue_slice)
          queue_mask_with_request++;
      end
      if (queue_slice >= 0) begin
        if (queue_writes_open[queue_slice] > queue_writes_most)
          queue_writes_most = queue_writes_open[queue_slice];
        if (queue_snoops_open[queue_slice] > queue_snoops_most)
          queue_snoops_most = queue_snoops_open[queue_slice];
      end
    end
  end

  function automatic void queue_masks_reset();
    for (int cos = 0; cos < 4; cos++) queue_masks[cos] = 16'hFFFF;
  endfunction

  task automatic queue_watch_begin();
    queue_bound = longint'(watchdog_bound());
    queue_counts_clear();
    queue_watch_on = 1'b1;
  endtask

  // Class masks

  function automatic bit [15:0] queue_random_mask(int ways);
    int first;
    int second;
    first = $urandom_range(WAYS - 1);
    if (ways < 2) return 16'(1) << first;
    second = (first + 1 + $urandom_range(WAYS - 2)) % WAYS;
    return (16'(1) << first) | (16'(1) << second);
  endfunction

  task automatic queue_write_mask(int cos, bit [15:0] mask);
    apb_write(REG_COS_MASK + 12'(4 * cos), {16'h0, mask});
    queue_masks[cos] = mask;
    queue_mask_writes++;
  endtask

  // One or two ways a class, drawn from the choices when there are any.
  // A quarter of the writes repeat the value held, which must wake waiters too.
  task automatic queue_mask_writer(int gap_max);
    int cos;
    bit [15:0] mask;
    queue_writer_busy = 1'b1;
    while (queue_writer_on) begin
      wait_cycles($urandom_range(gap_max, 1));
      if (!queue_writer_on) break;
      cos = queue_mask_class0_only ? 0 : $urandom_range(3);
      if ($urandom_range(3) == 0) mask = queue_masks[cos];
      else if (queue_mask_choices.size() > 0)
        mask = queue_mask_choices[$urandom_range(queue_mask_choices.size() - 1)];
      else mask = queue_random_mask(1 + $urandom_range(1));
      queue_write_mask(cos, mask);
    end
    queue_writer_busy = 1'b0;
  endtask

  task automatic queue_writer_start(int gap_max);
    queue_writer_on = 1'b1;
    fork
      queue_mask_writer(gap_max);
    join_none
    #0;
  endtask

  task automatic queue_writer_stop();
    queue_writer_on = 1'b0;
    while (queue_writer_busy) @(posedge clk);
  endtask

  // Checks after the traffic has drained

  function automatic void queue_no_refusal(string what);
    longint requests;
    longint grants;
    requests = 0;
    grants   = 0;
    for (int c = 0; c < CORES; c++) begin
      requests += l2_stat[c].requests;
      grants   += l2_stat[c].grants;
    end
    if (requests - queue_dropped != grants)
      tb_error($sformatf("%s: %0d requests sent, %0d granted, %0d dropped by reset", what,
                         requests, grants, queue_dropped));
    if (sum_stat("err_grants") != 0)
      tb_error($sformatf("%s: %0d grants with err and no error injected", what,
                         sum_stat("err_grants")));
  endfunction

  // Misses of one class that all need the one allowed way commit in the
  // order their entries were taken
  function automatic void queue_set_age(longint lines[$], int first, string what);
    longint last_alloc;
    int seen;
    last_alloc = -1;
    seen = 0;
    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].entry >= SLICE_ENTRIES || commit_log[i].txn > `HYL_TXN_UPGRADE) continue;
      if (!line_in(commit_log[i].line, lines, 0)) continue;
      seen++;
      if (commit_log[i].alloc_cycle < last_alloc)
        tb_error($sformatf("%s: miss of line %0h taken at cycle %0d committed after a miss taken at %0d",
                           what, commit_log[i].line, commit_log[i].alloc_cycle, last_alloc));
      if (commit_log[i].alloc_cycle > last_alloc) last_alloc = commit_log[i].alloc_cycle;
    end
    if (seen != lines.size())
      tb_error($sformatf("%s: %0d commits for %0d misses", what, seen, lines.size()));
  endfunction

  function automatic void queue_report(string what, longint parks);
    $display("MEASURE %s_parks=%0d mask_writes=%0d writes_open_most=%0d snoops_open_most=%0d",
             what, parks, queue_mask_writes, queue_writes_most, queue_snoops_most);
    $display("MEASURE %s_mask_write_with_compack=%0d mask_write_with_request=%0d", what,
             queue_mask_with_ack, queue_mask_with_request);
  endfunction

  // Reset under traffic. Setup phase of a class mask read in the first cycle
  // after reset, then every core has a request waiting for its first credit.
  task automatic queue_reset(string what, ref longint lines[$]);
    bit [31:0] value;
    queue_writer_stop();
    queue_watch_on = 1'b0;
    @(posedge clk);
    rst <= 1'b1;
    random_traffic(1'b0);
    for (int c = 0; c < CORES; c++) l2_ops[c].delete();
    ref_running = 1'b0;
    repeat (2) @(posedge clk);
    queue_dropped = 0;
    for (int c = 0; c < CORES; c++) queue_dropped += l2_stat[c].requests - l2_stat[c].grants;
    hyl_ref_init(INCLUSIVE, tb_seed + 1, watchdog_bound());
    hyl_ref_io_watch();
    all_lines.delete();
    line_known.delete();
    foreach (lines[k]) remember(lines[k]);
    @(posedge clk);
    rst         <= 1'b0;
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= REG_COS_MASK;
    ref_running = 1'b1;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    if (!apb_pready || apb_pslverr)
      tb_error($sformatf("%s: class mask read in the first cycle after reset: PREADY %0d PSLVERR %0d",
                         what, apb_pready, apb_pslverr));
    value = apb_prdata;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    if (value != 32'h0000_FFFF)
      tb_error($sformatf("%s: COS_MASK[0] reads %0h in the first cycle after reset", what, value));
    if (init_done) tb_error($sformatf("%s: initialization ended before the first APB access", what));
    for (int cos = 1; cos < 4; cos++)
      apb_expect(REG_COS_MASK + 12'(4 * cos), 32'h0000_FFFF, "class mask after reset");
    queue_masks_reset();

    for (int c = 0; c < CORES; c++) push(c, make_op(OP_LOAD, lines[c % lines.size()]));
    wait_init();
    wait_idle();
    for (int c = 0; c < CORES; c++) begin
      if (l2_stat[c].first_request_cycle != l2_stat[c].first_credit_cycle + 1)
        tb_error($sformatf("%s: core %0d first credit in cycle %0d, first request in cycle %0d",
                           what, c, l2_stat[c].first_credit_cycle,
                           l2_stat[c].first_request_cycle));
    end
    queue_watch_begin();
  endtask

  // Set storm: all cores on more lines of one set than it has ways, one- and
  // two-way class masks rewritten under traffic

  task automatic t_set_storm();
    longint lines[$];
    longint parks_before;
    longint parks_after;
    int first;
    int set;
    bit mid_reset;
    mid_reset = $test$plusargs("mid_reset");
    set_memory(0, 10, 200, 70, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].delay_max       = 8;
      l2_cfg[c].credit_pct      = 80;
      l2_cfg[c].issue_pct       = 100;
      l2_cfg[c].load_weight     = 45;
      l2_cfg[c].store_weight    = 35;
      l2_cfg[c].evict_weight    = 20;
      l2_cfg[c].load_after      = (c % 2 == 0) ? AFTER_DROP : AFTER_KEEP;
      l2_cfg[c].cos             = -1;
      l2_cfg[c].ddat_depth      = 16;
      l2_cfg[c].max_outstanding = 8;
    end
    start_test();
    queue_masks_reset();
    queue_slice = $urandom_range(7);
    set = $urandom_range((1 << `HYL_SET_W) - 1);
    set_lines(queue_slice, set, QUEUE_SET_LINES, lines);
    for (int c = 0; c < CORES; c++) l2_hot[c] = lines;
    $display("slice %0d set %0d, %0d lines", queue_slice, set, lines.size());

    queue_mask_writes = 0;
    queue_mask_class0_only = 1'b0;
    queue_mask_choices.delete();
    for (int cos = 0; cos < 4; cos++) queue_write_mask(cos, queue_random_mask(1 + cos % 2));
    read_event(EVT_PARK, parks_before);
    first = commit_log.size();
    queue_watch_begin();
    random_traffic(1'b1);
    queue_writer_start(40);
    if (mid_reset) begin
      wait_cycles(traffic_cycles / 2 + $urandom_range(200));
      queue_reset("set storm", lines);
      first = commit_log.size();
      read_event(EVT_PARK, parks_before);
      for (int cos = 0; cos < 4; cos++) queue_write_mask(cos, queue_random_mask(1 + cos % 2));
      random_traffic(1'b1);
      queue_writer_start(40);
      wait_cycles(traffic_cycles / 2);
    end else begin
      wait_cycles(traffic_cycles);
    end
    queue_writer_stop();
    random_traffic(1'b0);
    wait_idle();
    read_event(EVT_PARK, parks_after);
    queue_watch_on = 1'b0;

    full_order_check("set storm", first);
    queue_no_refusal("set storm");
    queue_report("set_storm", parks_after - parks_before);
    if (parks_after == parks_before) tb_error("set storm: no request parked");
    if (queue_mask_with_request == 0)
      tb_error("set storm: no class mask write met a request of the slice");
    print_stats();
    final_sweep();
  endtask

  // Requests and evictions of one set arriving 0 to 5 cycles apart

  typedef enum int {
    MEET_MISS_LINES,
    MEET_HIT_LINES,
    MEET_MISS_LINE,
    MEET_HIT_LINE,
    MEET_WRITE_BACK,
    MEET_EVICT_CLEAN,
    MEET_KINDS
  } queue_meet_e;

  // Each core's next operation after the given number of cycles, all
  // started from the same clock edge
  function automatic void queue_at(int core, int offset, l2_op_t op);
    push(core, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset));
    push(core, op);
  endfunction

  // Distance between the entries taken by the requests of one round
  int queue_spacing_seen[QUEUE_MAX_OFFSET + 1];

  function automatic void queue_spacing(longint lines[$], int first);
    longint taken[$];
    longint distance;
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].entry < SLICE_ENTRIES && line_in(commit_log[i].line, lines, 0))
        taken.push_back(commit_log[i].alloc_cycle);
    foreach (taken[i]) begin
      for (int j = i + 1; j < taken.size(); j++) begin
        distance = (taken[i] > taken[j]) ? taken[i] - taken[j] : taken[j] - taken[i];
        if (distance <= QUEUE_MAX_OFFSET) queue_spacing_seen[distance]++;
      end
    end
  endfunction

  task automatic queue_meet_round(int slice, int set, queue_meet_e kind, int offset, int base,
                                  bit one_way, int reset_after, ref int checked);
    longint fresh[$];
    longint restart[$];
    longint held;
    int a;
    int b;
    int c;
    int first;
    a = base % 7;
    b = (base + 3) % 7;
    c = (base + 5) % 7;
    set_lines(slice, set, 3, fresh);

    // Lines of the hit rounds are filled in class 3, which keeps every way
    if (kind == MEET_HIT_LINES || kind == MEET_HIT_LINE)
      foreach (fresh[k]) push(7, make_op(OP_LOAD, fresh[k], AFTER_EVICT, 1'b1));
    held = fresh[2];
    if (kind == MEET_WRITE_BACK) push(c, make_op(OP_STORE, held));
    if (kind == MEET_EVICT_CLEAN) push(c, make_op(OP_LOAD, held));
    if (kind != MEET_MISS_LINES && kind != MEET_MISS_LINE) wait_idle();

    first = commit_log.size();
    case (kind)
      MEET_MISS_LINES: begin
        queue_at(a, 0, make_op(OP_LOAD, fresh[0], AFTER_DROP));
        queue_at(b, offset, make_op(OP_STORE, fresh[1], AFTER_DROP));
        queue_at(c, QUEUE_MAX_OFFSET - offset, make_op(OP_LOAD, fresh[2], AFTER_DROP));
      end
      MEET_HIT_LINES: begin
        queue_at(a, 0, make_op(OP_STORE, fresh[0], AFTER_DROP));
        queue_at(b, offset, make_op(OP_LOAD, fresh[1], AFTER_DROP));
        queue_at(c, QUEUE_MAX_OFFSET - offset, make_op(OP_LOAD, fresh[2], AFTER_DROP));
      end
      MEET_MISS_LINE, MEET_HIT_LINE: begin
        queue_at(a, 0, make_op(OP_LOAD, fresh[0]));
        queue_at(b, offset, make_op(OP_STORE, fresh[0], AFTER_DROP));
        queue_at(c, QUEUE_MAX_OFFSET - offset, make_op(OP_LOAD, fresh[0], AFTER_DROP));
      end
      default: begin
        queue_at(a, 0, make_op(OP_LOAD, fresh[0], AFTER_DROP));
        queue_at(c, offset, make_op(OP_EVICT, held, AFTER_KEEP, 1'b1));
        queue_at(b, QUEUE_MAX_OFFSET - offset, make_op(OP_LOAD, held, AFTER_DROP));
      end
    endcase

    // Reset while the round's requests and eviction are in the slice
    if (reset_after >= 0) begin
      wait_cycles(reset_after);
      set_lines(slice, set, CORES, restart);
      queue_reset("same-set arrivals", restart);
      return;
    end

    wait_idle();
    if (kind <= MEET_HIT_LINE) queue_spacing(fresh, first);

    // With one way allowed, three misses of distinct lines go through it one at a time
    if (one_way && kind == MEET_MISS_LINES) begin
      queue_set_age(fresh, first, $sformatf("one-way set, offset %0d", offset));
      checked++;
    end
  endtask

  // Each pass takes one class-0 mask: every way, one way or two ways.
  // +meet_mask=N runs pass N alone.
  task automatic t_same_set_arrivals();
    bit [15:0] masks[3];
    longint parks_before;
    longint parks_after;
    longint start;
    int first;
    int set;
    int base;
    int checked;
    int only;
    int reset_round;
    bit mid_reset;
    mid_reset = $test$plusargs("mid_reset");
    only = -1;
    void'($value$plusargs("meet_mask=%d", only));
    set_memory(0, 10, 60, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].delay_max = 3;
    start_test();
    queue_masks_reset();
    queue_slice = $urandom_range(7);
    set = $urandom_range((1 << `HYL_SET_W) - 1);
    $display("slice %0d set %0d", queue_slice, set);
    for (int c = 0; c < 7; c++) l2_cfg[c].cos = 0;
    l2_cfg[7].cos = 3;
    masks[0] = 16'hFFFF;
    masks[1] = queue_random_mask(1);
    masks[2] = queue_random_mask(2);

    queue_mask_writes = 0;
    read_event(EVT_PARK, parks_before);
    first = commit_log.size();
    queue_watch_begin();
    base = 0;
    checked = 0;
    reset_round = mid_reset ? 3 * MEET_KINDS + MEET_WRITE_BACK : -1;
    start = cycle;
    for (int m = 0; m < 3; m++) begin
      if (only >= 0 && m != only) continue;
      queue_spacing_seen = '{default: 0};
      queue_write_mask(0, masks[m]);
      for (int round = 0; round < (QUEUE_MAX_OFFSET + 1) * MEET_KINDS; round++) begin
        queue_meet_round(queue_slice, set, queue_meet_e'(round % MEET_KINDS), round / MEET_KINDS,
                         base, m == 1, (round == reset_round) ? 10 + $urandom_range(20) : -1,
                         checked);
        base++;
        if (round == reset_round) begin
          reset_round = -1;
          read_event(EVT_PARK, parks_before);
          queue_write_mask(0, masks[m]);
        end
      end
      $display("mask %04h: entries taken 0 to %0d cycles apart: %p", masks[m], QUEUE_MAX_OFFSET,
               queue_spacing_seen);
      for (int distance = 1; distance <= QUEUE_MAX_OFFSET; distance++)
        if (queue_spacing_seen[distance] == 0)
          tb_error($sformatf("mask %04h: no two requests of the set taken %0d cycles apart",
                             masks[m], distance));
      if (m == 1 && checked != QUEUE_MAX_OFFSET + 1)
        tb_error($sformatf("one-way set: %0d of %0d rounds of misses checked", checked,
                           QUEUE_MAX_OFFSET + 1));
    end
    read_event(EVT_PARK, parks_after);
    queue_watch_on = 1'b0;

    full_order_check("same-set arrivals", first);
    queue_no_refusal("same-set arrivals");
    queue_report("same_set", parks_after - parks_before);
    $display("MEASURE same_set_cycles=%0d", cycle - start);
    if ((only < 0 || only == 1) && parks_after == parks_before)
      tb_error("same-set arrivals: no request parked on the one-way set");
    print_stats();
    final_sweep();
  endtask

  // Writeback buffer and snoop queue exhausted, each with many requests behind it

  // Ways 0 and 1 of every set go dirty first, so later victims are all dirty
  task automatic queue_dirty_ways(int slice, int first_set);
    longint line;
    region++;
    for (int w = 0; w < 2; w++) begin
      queue_write_mask(0, 16'(1) << w);
      for (int k = 0; k < QUEUE_STREAM_SETS; k++) begin
        line = make_line(slice, first_set + k, (longint'(region) << 14) | (w << 8) | k);
        remember(line);
        push((k + w) % CORES, make_op(OP_STORE, line, AFTER_EVICT));
      end
      wait_idle();
    end
    queue_write_mask(0, 16'h0003);
  endtask

  function automatic void queue_stream(int slice, int first_set, ref longint lines[$]);
    longint line;
    region++;
    lines.delete();
    for (int j = 0; j < QUEUE_STREAM_LINES; j++) begin
      for (int c = 0; c < CORES; c++) begin
        line = make_line(slice, first_set + (j * CORES + c) % QUEUE_STREAM_SETS,
                         (longint'(region) << 14) | (longint'(c) << 8) | j);
        remember(line);
        lines.push_back(line);
        push(c, make_op(OP_STORE, line, AFTER_EVICT));
      end
    end
  endfunction

  // With +mid_reset the block is reset once the slice has as many memory
  // writes open as it has writeback buffer entries, and the stream starts
  // over on the cleared LLC
  task automatic queue_dirty_stream(int slice, int first_set, bit mid_reset);
    longint lines[$];
    longint parks_before;
    longint parks_after;
    longint writes_before;
    longint writes_most;
    longint waited;
    int first;
    queue_mask_choices = '{16'h0001, 16'h0002, 16'h0003};
    queue_mask_class0_only = 1'b1;
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    queue_dirty_ways(slice, first_set);

    read_event(EVT_PARK, parks_before);
    writes_before = memory_writes();
    first = commit_log.size();
    queue_writes_most = 0;
    queue_stream(slice, first_set, lines);
    queue_writer_start(60);
    if (mid_reset) begin
      wait_cycles(600);
      waited = 0;
      while (queue_writes_open[slice] < `HYL_WB_ENTRIES && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      writes_most = queue_writes_most;
      $display("reset with %0d memory writes of slice %0d open", queue_writes_open[slice], slice);
      full_order_check("dirty stream before reset", first);
      queue_reset("dirty stream", lines);
      queue_writes_most = writes_most;
      queue_write_mask(0, 16'h0003);
      read_event(EVT_PARK, parks_before);
      writes_before = memory_writes();
      first = commit_log.size();
      queue_stream(slice, first_set, lines);
      queue_writer_start(60);
    end
    wait_idle(400000);
    queue_writer_stop();
    read_event(EVT_PARK, parks_after);

    full_order_check("dirty stream", first);
    queue_report("dirty_stream", parks_after - parks_before);
    $display("dirty stream: %0d memory writes", memory_writes() - writes_before);
    if (queue_writes_most < `HYL_WB_ENTRIES)
      tb_error($sformatf("dirty stream: at most %0d memory writes of slice %0d open, fewer than the %0d writeback buffer entries",
                         queue_writes_most, slice, `HYL_WB_ENTRIES));
    if (parks_after == parks_before) tb_error("dirty stream: no request parked");
  endtask

  // Every core shares every line, then stores to them from every core with
  // slow snoop answers. Cores 0 to 3 drop their copies first and send
  // ReadUnique, the others send Upgrade.
  task automatic queue_snoop_storm(int slice, int first_set, bit mid_reset);
    longint lines[$];
    longint parks_before;
    longint parks_after;
    longint snoops_before;
    int first;
    int index;
    queue_mask_choices.delete();
    queue_mask_class0_only = 1'b0;
    region++;
    for (int k = 0; k < QUEUE_SHARED_LINES; k++) begin
      lines.push_back(make_line(slice, first_set + k % 4, (longint'(region) << 14) | k));
      remember(lines[k]);
    end
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].cos = c % 4;
      foreach (lines[k]) push(c, make_op(OP_LOAD, lines[k]));
    end
    wait_idle();

    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].delay_max  = 24;
      l2_cfg[c].credit_pct = 30;
    end
    read_event(EVT_PARK, parks_before);
    snoops_before = sum_stat("snoops");
    first = commit_log.size();
    queue_snoops_most = 0;
    queue_writer_start(30);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < CORES; c++) begin
        foreach (lines[k]) begin
          index = (k + c * 2) % lines.size();
          if (c < 4) push(c, make_op(OP_EVICT, lines[index]));
          push(c, make_op(OP_STORE, lines[index], (round == 0) ? AFTER_KEEP : AFTER_DROP));
          if (k % 4 == 3) push(c, make_op(OP_LOAD, lines[(index + 8) % lines.size()]));
        end
      end
      if (mid_reset && round == 1) begin
        wait_cycles(200 + $urandom_range(200));
        full_order_check("snoop storm before reset", first);
        queue_reset("snoop storm", lines);
        for (int c = 0; c < CORES; c++) foreach (lines[k]) push(c, make_op(OP_LOAD, lines[k]));
        wait_idle();
        first = commit_log.size();
        read_event(EVT_PARK, parks_before);
        snoops_before = sum_stat("snoops");
        for (int c = 0; c < CORES; c++)
          foreach (lines[k]) push(c, make_op(OP_STORE, lines[(k + c * 2) % lines.size()]));
        queue_writer_start(30);
      end
      wait_idle(400000);
    end
    queue_writer_stop();
    read_event(EVT_PARK, parks_after);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].delay_max  = 6;
      l2_cfg[c].credit_pct = 100;
    end

    full_order_check("snoop storm", first);
    queue_report("snoop_storm", parks_after - parks_before);
    $display("snoop storm: %0d snoops", sum_stat("snoops") - snoops_before);
    if (sum_stat("snoops") - snoops_before < lines.size() * (CORES - 1))
      tb_error($sformatf("snoop storm: only %0d snoops", sum_stat("snoops") - snoops_before));
    if (parks_after == parks_before) tb_error("snoop storm: no request parked");
  endtask

  task automatic t_queue_exhaust();
    longint start;
    int set;
    bit mid_reset;
    mid_reset = $test$plusargs("mid_reset");

    // The slowest settings of the test come first, so the bound covers them
    set_memory(0, 150, 400, 100, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].delay_max       = 24;
      l2_cfg[c].ddat_depth      = 32;
      l2_cfg[c].max_outstanding = 16;
    end
    start_test();
    queue_masks_reset();
    queue_watch_begin();
    for (int c = 0; c < CORES; c++) l2_cfg[c].delay_max = 6;
    queue_slice = $urandom_range(7);
    set = $urandom_range((1 << `HYL_SET_W) - QUEUE_STREAM_SETS - 4);
    $display("slice %0d, sets %0d to %0d", queue_slice, set, set + QUEUE_STREAM_SETS + 3);
    queue_mask_writes = 0;

    start = cycle;
    queue_dirty_stream(queue_slice, set, mid_reset);
    $display("MEASURE dirty_stream_cycles=%0d", cycle - start);
    start = cycle;
    queue_write_mask(0, 16'hFFFF);
    set_memory(0, 10, 80, 100, 0, 0);
    queue_snoop_storm(queue_slice, set + QUEUE_STREAM_SETS, mid_reset);
    $display("MEASURE snoop_storm_cycles=%0d", cycle - start);
    queue_watch_on = 1'b0;

    queue_no_refusal("queue exhaustion");
    if (queue_mask_with_ack == 0) tb_error("no class mask write met a CompAck of the slice");
    print_stats();
    final_sweep();
  endtask
