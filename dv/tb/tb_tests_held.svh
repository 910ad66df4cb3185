// Passes held at the write stage behind a full snoop queue or writeback buffer, included inside tb_top

  localparam int HELD_HOT_SETS = 8;
  localparam int HELD_OWNED = 8;
  localparam int HELD_FILLERS = 4;
  localparam int HELD_EXTRA = 2;
  localparam int HELD_STREAM_SETS = 4;
  localparam int HELD_STREAM_LINES = 48;
  localparam int HELD_OWNERS = 4;
  localparam int HELD_SLOWEST = 1000;
  localparam int HELD_RANDOM_LINES = 16;

  bit     held_toggle_on;
  longint held_snoop_windows;

  // Owners sit on their snoops for long windows, so the slice's snoop queue
  // fills. Memory is slowest while they do, which keeps the writes of the
  // dirty stream open, so the writeback buffer is still full when the dirty
  // answers come in after the window.
  task automatic held_snoop_toggler();
    while (held_toggle_on) begin
      for (int c = 0; c < HELD_OWNERS; c++) l2_cfg[c].hold_snoops = 1'b1;
      set_memory(0, 600, HELD_SLOWEST, 25, 0, 0);
      held_snoop_windows++;
      wait_cycles($urandom_range(800, 400));
      for (int c = 0; c < HELD_OWNERS; c++) l2_cfg[c].hold_snoops = 1'b0;
      wait_cycles($urandom_range(300, 100));
      set_memory(0, 150, 400, 40, 0, 0);
      wait_cycles($urandom_range(200, 100));
    end
  endtask

  function automatic bit held_readers_busy();
    for (int c = HELD_OWNERS; c < CORES; c++) if (l2_ops[c].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Every way of the stream sets goes dirty, so each later miss there has a dirty victim
  task automatic held_dirty_prefill(int slice, int first_set);
    longint line;
    region++;
    for (int k = 0; k < HELD_STREAM_SETS * `HYL_WAYS; k++) begin
      line = make_line(slice, first_set + k % HELD_STREAM_SETS, (longint'(region) << 14) | k);
      remember(line);
      push(HELD_OWNERS + k % (CORES - HELD_OWNERS), make_op(OP_STORE, line, AFTER_EVICT));
    end
    wait_idle();
  endtask

  // One round: owners take lines in M whose LLC copies are then pushed out
  // through a single way, and under slow memory the other cores read them
  // while storing a stream of dirty victims in the same slice
  task automatic held_round(int round, int slice, int hot_set, int stream_set);
    longint owned[$];
    longint fillers[$];
    longint extra[$];
    longint stream[$];
    longint line;
    longint snoops_before;
    longint writes_before;
    int way;
    int core;

    // Setup at full memory speed. Class 1 has one way, so each owner fill
    // replaces the previous line of its set in the LLC.
    set_memory(0, 10, 40, 100, 0, 0);
    way = $urandom_range(WAYS - 1);
    apb_write(REG_COS_MASK + 4, 32'(1) << way);
    for (int c = 0; c < HELD_OWNERS; c++) l2_cfg[c].cos = 1;
    region++;
    for (int s = 0; s < HELD_HOT_SETS; s++) begin
      for (int k = 0; k < HELD_OWNED; k++) begin
        line = make_line(slice, hot_set + s, (longint'(region) << 14) | (s << 8) | k);
        remember(line);
        owned.push_back(line);
        push((s + k) % HELD_OWNERS, make_op(OP_STORE, line));
      end
    end
    wait_idle();

    // The last owned line of each set leaves the LLC too, and readers keep
    // fillers so that the filter sets are full
    region++;
    for (int s = 0; s < HELD_HOT_SETS; s++) begin
      line = make_line(slice, hot_set + s, (longint'(region) << 14) | (s << 8));
      remember(line);
      push(s % HELD_OWNERS, make_op(OP_LOAD, line, AFTER_EVICT, 1'b1));
      for (int k = 0; k < HELD_FILLERS; k++) begin
        line = make_line(slice, hot_set + s, (longint'(region) << 14) | (s << 8) | (k + 1));
        remember(line);
        fillers.push_back(line);
        push(HELD_OWNERS + k % (CORES - HELD_OWNERS), make_op(OP_LOAD, line));
      end
      for (int k = 0; k < HELD_EXTRA; k++) begin
        line = make_line(slice, hot_set + s, (longint'(region) << 14) | (s << 8) | (k + 16));
        remember(line);
        extra.push_back(line);
      end
    end
    wait_idle();
    for (int c = 0; c < HELD_OWNERS; c++) l2_cfg[c].cos = 0;
    apb_write(REG_COS_MASK + 4, 32'h0000_FFFF);

    // Contention under slow memory with backpressure
    set_memory(0, 150, 400, 40, 0, 0);
    snoops_before = sum_stat("snoops");
    writes_before = memory_writes();
    region++;
    for (int j = 0; j < HELD_STREAM_LINES; j++) begin
      for (int c = HELD_OWNERS; c < CORES; c++) begin
        line = make_line(slice, stream_set + (j * CORES + c) % HELD_STREAM_SETS,
                         (longint'(region) << 14) | (c << 8) | j);
        remember(line);
        stream.push_back(line);
      end
    end

    // Owners store at random over lines of their own in the stream sets
    region++;
    for (int c = 0; c < HELD_OWNERS; c++) begin
      l2_hot[c].delete();
      for (int k = 0; k < HELD_RANDOM_LINES; k++) begin
        line = make_line(slice, stream_set + k % HELD_STREAM_SETS,
                         (longint'(region) << 14) | (c << 8) | k);
        remember(line);
        l2_hot[c].push_back(line);
      end
      l2_cfg[c].load_weight  = 10;
      l2_cfg[c].store_weight = 70;
      l2_cfg[c].evict_weight = 20;
      l2_cfg[c].issue_pct    = 20;
      l2_cfg[c].random_on    = 1'b1;
    end
    held_toggle_on = 1'b1;
    fork
      held_snoop_toggler();
    join_none
    for (int j = 0; j < HELD_STREAM_LINES; j++) begin
      for (int c = HELD_OWNERS; c < CORES; c++) begin
        push(c, make_op(OP_STORE, stream[j * (CORES - HELD_OWNERS) + c - HELD_OWNERS],
                        AFTER_EVICT));
        if (j < HELD_OWNED * HELD_HOT_SETS / (CORES - HELD_OWNERS))
          push(c, make_op(OP_LOAD, owned[(j * (CORES - HELD_OWNERS) + c - HELD_OWNERS + round) %
                                         owned.size()]));
        if (j % 4 == 3 && j / 4 < extra.size() / (CORES - HELD_OWNERS))
          push(c, make_op(OP_LOAD, extra[(c - HELD_OWNERS) * extra.size() / (CORES - HELD_OWNERS) +
                                         j / 4]));
      end
    end
    while (held_readers_busy()) @(posedge clk);
    wait_cycles(600);
    for (int c = 0; c < HELD_OWNERS; c++) l2_cfg[c].random_on = 1'b0;
    held_toggle_on = 1'b0;
    wait_cycles(500);
    for (int c = 0; c < HELD_OWNERS; c++) l2_cfg[c].hold_snoops = 1'b0;
    wait_idle(400000);
    $display("round %0d: %0d snoops, %0d memory writes", round, sum_stat("snoops") - snoops_before,
             memory_writes() - writes_before);

    // Readers check the owned lines again, then every core empties its L2
    set_memory(0, 10, 40, 100, 0, 0);
    foreach (owned[k]) begin
      core = HELD_OWNERS + (k + round + 1) % (CORES - HELD_OWNERS);
      push(core, make_op(OP_LOAD, owned[k], AFTER_DROP));
    end
    wait_idle();
    for (int c = 0; c < CORES; c++) push(c, make_op(OP_FLUSH, 0, AFTER_KEEP, 1'b1));
    wait_idle();
  endtask

  task automatic t_held_writes();
    int slice;
    int hot_set;
    int stream_set;
    int rounds;
    rounds = 5;
    void'($value$plusargs("held_rounds=%d", rounds));

    // The slowest settings come first, so the retirement bound covers them
    set_memory(0, 600, HELD_SLOWEST, 25, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].delay_max       = 8;
      l2_cfg[c].credit_pct      = 70;
      l2_cfg[c].ddat_depth      = 32;
      l2_cfg[c].max_outstanding = 16;
    end
    for (int c = 0; c < HELD_OWNERS; c++) l2_cfg[c].snp_depth = 1;
    start_test();
    slice      = $urandom_range(7);
    hot_set    = 4 * $urandom_range((1 << `HYL_SET_W) / 4 - 4);
    stream_set = (hot_set + HELD_HOT_SETS) % (1 << `HYL_SET_W);
    $display("slice %0d, hot sets %0d to %0d, stream sets %0d to %0d", slice, hot_set,
             hot_set + HELD_HOT_SETS - 1, stream_set, stream_set + HELD_STREAM_SETS - 1);
    held_snoop_windows = 0;

    set_memory(0, 10, 40, 100, 0, 0);
    held_dirty_prefill(slice, stream_set);
    for (int round = 0; round < rounds; round++) held_round(round, slice, hot_set, stream_set);

    $display("COVER held_snoop_windows=%0d snoops_on_m=%0d", held_snoop_windows,
             sum_stat("snoops_on_m"));
    if (sum_stat("snoops_on_m") == 0) tb_error("no snoop reached a line held M");
    print_stats();
    final_sweep();
  endtask
