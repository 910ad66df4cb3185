// Pass arbitration and retirement timing at the ports, included inside tb_top

  localparam int TIMING_SLOTS = 1 << `HYL_SLOT_W;
  localparam int TIMING_TXNS = 1 << `HYL_TXN_W;
  localparam int BANK_SETS = 3;
  localparam int BANK_SET_LINES = 24;
  localparam int BANK_SHARED_FROM = 20;
  localparam int BANK_READERS = 6;
  localparam int BANK_WRITER_LINES = 16;
  localparam int ALIGN_OFFSETS = 13;
  localparam int ALIGN_WAITERS = 6;
  localparam int REUSE_IDS = 6;
  localparam int REUSE_RANGE_LINES = 64;
  localparam int REUSE_OPERATIONS = 6;
  localparam int REUSE_IO_OPEN = 14;
  localparam int STORM_LINES_PER_CORE = 64;
  localparam int STORM_RANGE_LINES = 4096;
  // The set walk covers the sets of the hot lines, a quarter of the cache,
  // because the whole cache takes the non-inclusive run past three minutes
  localparam int STORM_WALK_SETS = MAINT_SETS / 4;
  // Share of walk cycles with a CompAck at every slice below which the storm
  // is too thin to mean anything
  localparam real STORM_ACK_SHARE_MIN = 0.30;

  // Which mask write meets the freed way
  typedef enum int {
    ALIGN_SAME,
    ALIGN_ADD_WAY,
    ALIGN_MOVE_CLASS_1,
    ALIGN_MOVE_IO,
    ALIGN_KINDS
  } align_e;

  // Entry lifetimes from the hook wires

  typedef struct {
    longint cycles;
    int     slice;
    int     entry;
    longint line;
    int     agent;
    longint alloc_cycle;
  } life_t;

  bit     life_on = 1'b0;
  life_t  life_worst [TIMING_TXNS];
  longint life_count [TIMING_TXNS];
  longint life_alloc [`HYL_NUM_SLICES][TIMING_SLOTS];
  int     life_txn   [`HYL_NUM_SLICES][TIMING_SLOTS];
  int     life_agent [`HYL_NUM_SLICES][TIMING_SLOTS];
  longint life_line  [`HYL_NUM_SLICES][TIMING_SLOTS];
  int     timing_busy[`HYL_NUM_SLICES];

  // Entries freed by an I/O write or a maintenance transaction while the
  // watched slice was full, and what took them next. Index 0 counts I/O
  // writes, index 1 maintenance.
  int     reuse_slice = -1;
  bit     reuse_freed     [SLICE_ENTRIES];
  longint reuse_freed_at  [SLICE_ENTRIES];
  int     reuse_freed_kind[SLICE_ENTRIES];
  bit     reuse_taken     [SLICE_ENTRIES];
  int     reuse_taken_kind[SLICE_ENTRIES];
  longint reuse_full_retires[2];
  longint reuse_by_core   [2];
  longint reuse_by_other  [2];
  longint reuse_gap_least [2];
  longint reuse_gap_most  [2];
  longint reuse_back_to_back[2];
  longint reuse_last_retire;

  function automatic void life_clear();
    for (int t = 0; t < TIMING_TXNS; t++) begin
      life_worst[t] = '{cycles: -1, slice: 0, entry: 0, line: 0, agent: 0, alloc_cycle: 0};
      life_count[t] = 0;
    end
  endfunction

  function automatic void reuse_clear();
    for (int e = 0; e < SLICE_ENTRIES; e++) begin
      reuse_freed[e] = 1'b0;
      reuse_taken[e] = 1'b0;
    end
    reuse_full_retires = '{default: 0};
    reuse_by_core      = '{default: 0};
    reuse_by_other     = '{default: 0};
    reuse_gap_least    = '{default: -1};
    reuse_gap_most     = '{default: -1};
    reuse_back_to_back = '{default: 0};
    reuse_last_retire  = -2;
  endfunction

  function automatic int reuse_kind(int txn);
    if (txn == `HYL_TXN_IO_WRITE_PART || txn == `HYL_TXN_IO_WRITE_FULL) return 0;
    if (txn == `HYL_TXN_MAINT_CLEAN || txn == `HYL_TXN_MAINT_FLUSH) return 1;
    return -1;
  endfunction

  for (genvar s = 0; s < `HYL_NUM_SLICES; s++) begin : g_timing_hooks
    always @(posedge clk) begin
      int entry;
      int kind;
      longint life;
      if (rst) begin
        timing_busy[s] = 0;
      end else begin
        // Commit, retire, alloc, as the commit monitor takes them
        if (dut.g_slice[s].u_slice.commit_valid) begin
          entry = int'(dut.g_slice[s].u_slice.commit_entry);
          life_txn[s][entry]   = int'(dut.g_slice[s].u_slice.commit_txn);
          life_agent[s][entry] = int'(dut.g_slice[s].u_slice.commit_agent);
          life_line[s][entry]  = longint'(dut.g_slice[s].u_slice.commit_line);
          if (s == reuse_slice && entry < SLICE_ENTRIES && reuse_taken[entry]) begin
            reuse_taken[entry] = 1'b0;
            if (life_agent[s][entry] < CORES) reuse_by_core[reuse_taken_kind[entry]]++;
            else reuse_by_other[reuse_taken_kind[entry]]++;
          end
        end

        if (dut.g_slice[s].u_slice.retire_valid) begin
          entry = int'(dut.g_slice[s].u_slice.retire_entry);
          life  = cycle - life_alloc[s][entry];
          if (life_on && life_txn[s][entry] >= 0) begin
            life_count[life_txn[s][entry]]++;
            if (life > life_worst[life_txn[s][entry]].cycles)
              life_worst[life_txn[s][entry]] = '{cycles: life, slice: s, entry: entry,
                                                 line: life_line[s][entry],
                                                 agent: life_agent[s][entry],
                                                 alloc_cycle: life_alloc[s][entry]};
          end
          if (entry < SLICE_ENTRIES) begin
            kind = reuse_kind(life_txn[s][entry]);
            if (s == reuse_slice && kind >= 0) begin
              if (reuse_last_retire == cycle - 1) reuse_back_to_back[kind]++;
              if (timing_busy[s] == SLICE_ENTRIES) begin
                reuse_full_retires[kind]++;
                reuse_freed[entry]      = 1'b1;
                reuse_freed_at[entry]   = cycle;
                reuse_freed_kind[entry] = kind;
              end
            end
            if (s == reuse_slice) reuse_last_retire = cycle;
            timing_busy[s]--;
          end
        end

        if (dut.g_slice[s].u_slice.alloc_valid) begin
          entry = int'(dut.g_slice[s].u_slice.alloc_entry);
          life_alloc[s][entry] = cycle;
          life_txn[s][entry]   = -1;
          if (entry < SLICE_ENTRIES) begin
            timing_busy[s]++;
            if (s == reuse_slice && reuse_freed[entry]) begin
              kind = reuse_freed_kind[entry];
              life = cycle - reuse_freed_at[entry];
              if (reuse_gap_least[kind] < 0 || life < reuse_gap_least[kind])
                reuse_gap_least[kind] = life;
              if (life > reuse_gap_most[kind]) reuse_gap_most[kind] = life;
              reuse_freed[entry]      = 1'b0;
              reuse_taken[entry]      = 1'b1;
              reuse_taken_kind[entry] = kind;
            end
          end
        end
      end
    end
  end

  function automatic string txn_label(int txn);
    case (txn)
      `HYL_TXN_READ_SHARED:   return "read_shared";
      `HYL_TXN_READ_UNIQUE:   return "read_unique";
      `HYL_TXN_UPGRADE:       return "upgrade";
      `HYL_TXN_IO_READ:       return "io_read";
      `HYL_TXN_IO_WRITE_PART: return "io_write_partial";
      `HYL_TXN_IO_WRITE_FULL: return "io_write_full";
      `HYL_TXN_WRITE_BACK:    return "writeback";
      `HYL_TXN_EVICT_CLEAN:   return "evict_clean";
      `HYL_TXN_MAINT_CLEAN:   return "maint_clean";
      `HYL_TXN_MAINT_FLUSH:   return "maint_flush";
      default:                return $sformatf("txn%0d", txn);
    endcase
  endfunction

  // Worst lifetime of every transaction type retired since life_clear
  function automatic longint life_report(string what);
    longint worst;
    worst = 0;
    for (int t = 0; t < TIMING_TXNS; t++) begin
      if (life_count[t] == 0) continue;
      $display("MEASURE %s_worst_%s_cycles=%0d retired=%0d (slice %0d entry %0d line %0h agent %0d, taken at cycle %0d)",
               what, txn_label(t), life_worst[t].cycles, life_count[t], life_worst[t].slice,
               life_worst[t].entry, life_worst[t].line, life_worst[t].agent,
               life_worst[t].alloc_cycle);
      if (life_worst[t].cycles > worst) worst = life_worst[t].cycles;
    end
    $display("MEASURE %s_worst_retirement_cycles=%0d bound=%0d", what, worst, watchdog_bound());
    return worst;
  endfunction

  // CompAcks at the core ports, per home slice

  bit     ack_census_on = 1'b0;
  longint ack_census_cycles;
  longint ack_cycles   [`HYL_NUM_SLICES];
  longint ack_run      [`HYL_NUM_SLICES];
  longint ack_run_most [`HYL_NUM_SLICES];
  longint ack_gap      [`HYL_NUM_SLICES];
  longint ack_gap_most [`HYL_NUM_SLICES];

  // The CompAck of one core for one slice, for the alignment test
  int     align_core = -1;
  int     align_slice;
  longint align_ack_cycle;

  function automatic void ack_census_clear();
    ack_census_cycles = 0;
    ack_cycles   = '{default: 0};
    ack_run      = '{default: 0};
    ack_run_most = '{default: 0};
    ack_gap      = '{default: 0};
    ack_gap_most = '{default: 0};
  endfunction

  always @(posedge clk) begin
    bit [`HYL_NUM_SLICES-1:0] acked;
    bit [`HYL_SRSP_W-1:0] flit;
    if (!rst && init_done) begin
      acked = '0;
      for (int c = 0; c < CORES; c++) begin
        flit = core_srsp_flit[c*`HYL_SRSP_W+:`HYL_SRSP_W];
        if (core_srsp_valid[c] && flit[`HYL_SRSP_KIND] == `HYL_SRSP_COMP_ACK) begin
          acked[int'(flit[`HYL_SRSP_SLICE])] = 1'b1;
          if (c == align_core && int'(flit[`HYL_SRSP_SLICE]) == align_slice &&
              align_ack_cycle < 0)
            align_ack_cycle = cycle;
        end
      end
      if (ack_census_on) begin
        ack_census_cycles++;
        for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
          if (acked[s]) begin
            ack_cycles[s]++;
            ack_run[s]++;
            ack_gap[s] = 0;
            if (ack_run[s] > ack_run_most[s]) ack_run_most[s] = ack_run[s];
          end else begin
            ack_run[s] = 0;
            ack_gap[s]++;
            if (ack_gap[s] > ack_gap_most[s]) ack_gap_most[s] = ack_gap[s];
          end
        end
      end
    end
  end

  // Returns the lowest share of census cycles with a CompAck over the slices
  function automatic real ack_census_report(string what);
    real share;
    real least;
    least = 1.0;
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      share = (ack_census_cycles > 0) ? real'(ack_cycles[s]) / real'(ack_census_cycles) : 0.0;
      if (share < least) least = share;
      $display("MEASURE %s_slice%0d_compack_share=%0.3f longest_run=%0d longest_gap=%0d", what, s,
               share, ack_run_most[s], ack_gap_most[s]);
    end
    $display("MEASURE %s_compack_cycles=%0d least_share=%0.3f", what, ack_census_cycles, least);
    return least;
  endfunction

  // With +ack_census any test prints the CompAck census of its whole run
  initial ack_census_on = $test$plusargs("ack_census");

  final begin
    if ($test$plusargs("ack_census")) void'(ack_census_report("run"));
  end

  // Traffic in one tag bank

  // Misses, fills, WriteBacks and EvictCleans from every core over three sets
  // of one bank in every slice, then read hits from six cores at full rate
  // while two cores stream stores and evictions through the same bank
  task automatic t_one_tag_bank();
    int     bank;
    int     base;
    int     sets[`HYL_NUM_SLICES][BANK_SETS];
    longint own[CORES][$];
    longint shared[$];
    longint readers[CORES][$];
    longint writers[$];
    longint line;
    longint reads_before;
    longint writes_before;
    longint flood_start;
    longint flood_cycles;

    set_memory(0, 20, 200, 80, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].issue_pct       = 100;
      l2_cfg[c].load_weight     = 45;
      l2_cfg[c].store_weight    = 35;
      l2_cfg[c].evict_weight    = 20;
      l2_cfg[c].noisy_pct       = 50;
      l2_cfg[c].load_after      = after_e'(c % 3);
      l2_cfg[c].delay_max       = 2;
      l2_cfg[c].credit_pct      = 90;
      l2_cfg[c].ddat_depth      = 32;
      l2_cfg[c].drsp_depth      = 8;
      l2_cfg[c].max_outstanding = 16;
      l2_cfg[c].cos             = -1;
    end
    start_test();

    // PA[7:6] is set[1:0], so every set below is in one tag and data bank
    bank = $urandom_range(3);
    region++;
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      base = $urandom_range((1 << (`HYL_SET_W - 2)) - 1);
      for (int j = 0; j < BANK_SETS; j++) begin
        sets[s][j] = ((base + 85 * j) % (1 << (`HYL_SET_W - 2))) * 4 + bank;
        for (int k = 0; k < BANK_SET_LINES; k++) begin
          line = make_line(s, sets[s][j], (longint'(region) << 14) | (j << 8) | k);
          remember(line);
          if (k >= BANK_SHARED_FROM) shared.push_back(line);
          else own[(k + s + j) % CORES].push_back(line);
        end
      end
    end
    $display("bank %0d, %0d sets per slice, %0d lines per set", bank, BANK_SETS, BANK_SET_LINES);

    // Random traffic of every class on the bank
    for (int c = 0; c < CORES; c++) begin
      l2_hot[c] = own[c];
      foreach (shared[k]) l2_hot[c].push_back(shared[k]);
    end
    reads_before  = memory_reads();
    writes_before = memory_writes();
    life_clear();
    life_on = 1'b1;
    random_traffic(1'b1);
    wait_cycles(traffic_cycles);
    random_traffic(1'b0);
    wait_idle(watchdog_bound());
    life_on = 1'b0;
    void'(life_report("one_tag_bank_random"));
    $display("one_tag_bank_random: %0d memory reads, %0d memory writes",
             memory_reads() - reads_before, memory_writes() - writes_before);
    if (life_count[`HYL_TXN_WRITE_BACK] == 0 || life_count[`HYL_TXN_EVICT_CLEAN] == 0 ||
        memory_reads() == reads_before || memory_writes() == writes_before)
      tb_error("random phase lacks WriteBacks, EvictCleans, fills or dirty evictions");

    // Reader lines in the first set of every slice, left in the LLC with empty vectors
    region++;
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      for (int k = 0; k < BANK_READERS; k++) begin
        line = make_line(s, sets[s][0], (longint'(region) << 14) | k);
        remember(line);
        readers[(k + s) % BANK_READERS].push_back(line);
      end
    end
    for (int c = 0; c < BANK_READERS; c++) begin
      foreach (readers[c][k]) push(c, make_op(OP_LOAD, readers[c][k], AFTER_EVICT));
    end
    wait_idle();

    // Writer lines in the other two sets, twice the ways those sets hold
    region++;
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      for (int j = 1; j < BANK_SETS; j++) begin
        for (int k = 0; k < BANK_WRITER_LINES * 2; k++) begin
          line = make_line(s, sets[s][j], (longint'(region) << 14) | (j << 8) | k);
          remember(line);
          writers.push_back(line);
        end
      end
    end

    for (int c = 0; c < BANK_READERS; c++) begin
      l2_cfg[c].delay_max       = 0;
      l2_cfg[c].credit_pct      = 100;
      l2_cfg[c].ddat_depth      = 48;
      l2_cfg[c].max_outstanding = 24;
      l2_cfg[c].load_weight     = 100;
      l2_cfg[c].store_weight    = 0;
      l2_cfg[c].evict_weight    = 0;
      l2_cfg[c].load_after      = AFTER_DROP;
      l2_hot[c]                 = readers[c];
    end

    // Stores that WriteBack and loads that EvictClean, so every writer line misses
    foreach (writers[k]) begin
      if (k % 3 == 2) push(CORES - 1 - k % 2, make_op(OP_LOAD, writers[k], AFTER_EVICT));
      else push(CORES - 1 - k % 2, make_op(OP_STORE, writers[k], AFTER_EVICT));
    end

    life_clear();
    life_on     = 1'b1;
    ddat_beats  = 0;
    count_beats = 1'b1;
    flood_start = cycle;
    for (int c = 0; c < BANK_READERS; c++) l2_cfg[c].random_on = 1'b1;
    wait_core_idle(CORES - 2, "writer under the read flood", watchdog_bound());
    wait_core_idle(CORES - 1, "writer under the read flood", watchdog_bound());
    flood_cycles = cycle - flood_start;
    count_beats  = 1'b0;
    random_traffic(1'b0);
    wait_idle(watchdog_bound());
    life_on = 1'b0;
    $display("MEASURE one_tag_bank_flood_cycles=%0d read_beats_per_cycle=%0.2f", flood_cycles,
             real'(ddat_beats) / real'(flood_cycles));
    void'(life_report("one_tag_bank_flood"));
    if (life_count[`HYL_TXN_WRITE_BACK] == 0 || life_count[`HYL_TXN_EVICT_CLEAN] == 0 ||
        life_count[`HYL_TXN_READ_UNIQUE] == 0)
      tb_error("flood phase lacks WriteBacks, EvictCleans or store misses");

    print_stats();
    final_sweep();
  endtask

  // Mask writes around the CompAck that frees a way

  task automatic align_write(align_e kind, bit [15:0] ways, bit [15:0] extra, bit [15:0] other);
    case (kind)
      ALIGN_SAME:         apb_write(REG_COS_MASK, {16'h0, ways});
      ALIGN_ADD_WAY:      apb_write(REG_COS_MASK, {16'h0, ways | extra});
      ALIGN_MOVE_CLASS_1: apb_write(REG_COS_MASK + 4, {16'h0, other});
      default:            apb_write(REG_IO_MASK, {16'h0, other});
    endcase
  endtask

  task automatic park_wait(longint target, string what);
    longint parks;
    longint start;
    start = cycle;
    read_event(EVT_PARK, parks);
    while (parks < target && cycle - start < 2000) begin
      wait_cycles(4);
      read_event(EVT_PARK, parks);
    end
    if (parks < target)
      tb_error($sformatf("%s: PARK counts %0d, at least %0d expected", what, parks, target));
  endtask

  // Both allowed ways of a fresh set are held by misses whose CompAcks wait,
  // five core misses and an I/O write park on the set, then core 0's CompAck
  // frees one way while a mask write takes effect `offset` cycles later
  task automatic align_round(int round, align_e kind, int offset, int shift, int first_set,
                             ref bit seen[ALIGN_KINDS][ALIGN_OFFSETS]);
    int        slice;
    int        set;
    int        position;
    int        realized;
    bit [15:0] ways;
    bit [15:0] extra;
    bit [15:0] other;
    longint    lines[$];
    longint    grants[2];
    longint    parks;
    longint    written;

    slice    = round % `HYL_NUM_SLICES;
    set      = (first_set + round) % MAINT_SETS;
    position = 2 * (round % 7);
    ways     = 16'h3 << position;
    extra    = 16'h4 << position;
    other    = 16'h3 << ((position + 4) % 14);
    apb_write(REG_COS_MASK, {16'h0, ways});
    apb_write(REG_COS_MASK + 4, {16'h0, ways});
    apb_write(REG_IO_MASK, {16'h0, ways});
    set_lines(slice, set, 2 + ALIGN_WAITERS, lines);

    // Holders
    l2_cfg[0].hold_compacks = 1'b1;
    l2_cfg[7].hold_compacks = 1'b1;
    grants[0] = l2_stat[0].grants;
    grants[1] = l2_stat[7].grants;
    push(0, make_op(OP_LOAD, lines[0], AFTER_DROP));
    push(7, make_op(OP_STORE, lines[1]));
    wait_grants(0, grants[0] + 1, "first holder", 4000);
    wait_grants(7, grants[1] + 1, "second holder", 4000);

    // Waiters
    read_event(EVT_PARK, parks);
    for (int c = 1; c <= 4; c++)
      push(c, make_op((c % 2) ? OP_STORE : OP_LOAD, lines[1 + c], AFTER_DROP));
    push(5, make_op(OP_LOAD, lines[6], AFTER_DROP));
    u_io.write(round % 8, addr_of(lines[7]), 1, 5);
    park_wait(parks + ALIGN_WAITERS, $sformatf("round %0d", round));

    // Release and mask write
    align_slice     = slice;
    align_ack_cycle = -1;
    align_core      = 0;
    wait_cycles(shift);
    fork
      begin
        wait_cycles(2);
        l2_cfg[0].hold_compacks = 1'b0;
      end
      begin
        wait_cycles(offset);
        align_write(kind, ways, extra, other);
        written = cycle;
      end
    join
    while (align_ack_cycle < 0 && cycle - written < 200) @(posedge clk);
    align_core = -1;
    if (align_ack_cycle < 0) begin
      tb_error($sformatf("round %0d: no CompAck from core 0 for slice %0d", round, slice));
    end else begin
      realized = int'(written - align_ack_cycle);
      if (realized >= 0 && realized < ALIGN_OFFSETS) seen[kind][realized] = 1'b1;
      $display("round %0d: %s write %0d cycles after the CompAck (slice %0d set %0h ways %04h)",
               round, kind.name(), realized, slice, set, ways);
    end

    // The second holder lets go later, and every waiter must finish within the bound
    wait_cycles(150);
    l2_cfg[7].hold_compacks = 1'b0;
    wait_idle(watchdog_bound());
  endtask

  task automatic t_mask_lock_align();
    bit seen[ALIGN_KINDS][ALIGN_OFFSETS];
    int first_set;
    int round;
    set_memory(150, 150, 150, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    l2_cfg[5].cos = 1;
    start_test();
    first_set = $urandom_range(MAINT_SETS - 1);
    seen = '{default: 1'b0};
    life_clear();
    life_on = 1'b1;
    round = 0;
    for (int shift = 0; shift < 2; shift++) begin
      for (int k = 0; k < int'(ALIGN_KINDS); k++) begin
        for (int offset = 0; offset < ALIGN_OFFSETS; offset++) begin
          align_round(round, align_e'(k), offset, shift, first_set, seen);
          round++;
        end
      end
    end
    life_on = 1'b0;
    void'(life_report("mask_lock_align"));

    for (int k = 0; k < int'(ALIGN_KINDS); k++) begin
      align_e kind;
      kind = align_e'(k);
      for (int offset = 0; offset < ALIGN_OFFSETS; offset++) begin
        if (!seen[k][offset])
          tb_error($sformatf("no %s write landed %0d cycles after the CompAck", kind.name(),
                             offset));
      end
    end

    for (int c = 0; c < 4; c++) apb_write(REG_COS_MASK + 12'(4 * c), 32'hFFFF);
    apb_write(REG_IO_MASK, 32'h3);
    print_stats();
    u_io.print_stats();
    final_sweep();
  endtask

  // Entries freed by I/O writes and maintenance taken again at once

  bit reuse_io_on = 1'b0;

  // One-line bursts, mostly writes. The ID follows the line, so two open
  // writes of one line share an ID and must become visible in data order.
  task automatic reuse_io_traffic(longint lines[$]);
    io_burst_t burst;
    int index;
    while (reuse_io_on) begin
      @(posedge clk);
      if (!reuse_io_on) break;
      if ($urandom_range(99) < 30) continue;
      index = $urandom_range(lines.size() - 1);
      if ($urandom_range(99) < 20) begin
        if (u_io.reads_open.size() + u_io.ar_queue.size() < 8)
          u_io.read($urandom_range(REUSE_IDS - 1), addr_of(lines[index]), 1, 5);
      end else if (u_io.writes_open.size() < REUSE_IO_OPEN) begin
        burst = u_io.make_burst(1'b1, index % REUSE_IDS, addr_of(lines[index]), 1, 5);
        if ($urandom_range(2) == 0) burst.strb[$urandom_range(1)] = u_io.random_strobe();
        u_io.push(burst);
      end
    end
  endtask

  task automatic t_retire_reuse();
    int        slice;
    int        sets[FULL_SETS];
    longint    first_line;
    longint    range_own[$];
    longint    shared[$];
    longint    io_lines[$];
    longint    line;
    longint    start;
    longint    elapsed;
    longint    bound;
    maint_op_t op;

    set_memory(0, 200, 400, 100, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].issue_pct       = 100;
      l2_cfg[c].load_weight     = 45;
      l2_cfg[c].store_weight    = 35;
      l2_cfg[c].evict_weight    = 20;
      l2_cfg[c].noisy_pct       = 50;
      l2_cfg[c].load_after      = (c % 2 == 0) ? AFTER_DROP : AFTER_KEEP;
      l2_cfg[c].ddat_depth      = 48;
      l2_cfg[c].drsp_depth      = 8;
      l2_cfg[c].max_outstanding = 24;
      l2_cfg[c].delay_max       = (c < 4) ? 4 : 0;
      l2_cfg[c].cos             = -1;
    end
    start_test();
    slice = $urandom_range(7);

    // A block of consecutive lines for the maintenance ranges, some of them in the slice
    region++;
    first_line = (longint'(region) << 24) | (longint'($urandom_range(255)) << 10);
    for (int i = 0; i < REUSE_RANGE_LINES; i++) begin
      remember(first_line + i);
      if (slice_of(first_line + i) == slice) range_own.push_back(first_line + i);
    end
    if (range_own.size() < 2)
      $fatal(1, "only %0d lines of the range map to slice %0d", range_own.size(), slice);

    // Core lines over a few sets of the slice, the shared ones twice for Upgrades
    region++;
    for (int j = 0; j < FULL_SETS; j++) sets[j] = $urandom_range(MAINT_SETS - 1);
    for (int k = 0; k < FULL_SHARED_LINES; k++) begin
      line = make_line(slice, sets[k % FULL_SETS], (longint'(region) << 14) | (CORES << 8) | k);
      remember(line);
      shared.push_back(line);
    end
    foreach (range_own[k]) shared.push_back(range_own[k]);
    for (int c = 0; c < CORES; c++) begin
      l2_hot[c] = shared;
      foreach (shared[k]) l2_hot[c].push_back(shared[k]);
      for (int k = 0; k < FULL_LINES_PER_CORE; k++) begin
        line = make_line(slice, sets[k % FULL_SETS], (longint'(region) << 14) | (c << 8) | k);
        remember(line);
        l2_hot[c].push_back(line);
      end
    end
    io_lines = range_own;
    for (int k = 0; k < FULL_IO_LINES; k++) begin
      line = make_line(slice, sets[k % FULL_SETS], (longint'(region) << 14) | ((CORES + 1) << 8) | k);
      remember(line);
      io_lines.push_back(line);
    end
    $display("slice %0d, range %0h to %0h with %0d lines in the slice", slice, first_line,
             first_line + REUSE_RANGE_LINES - 1, range_own.size());

    reuse_clear();
    reuse_slice = slice;
    life_clear();
    life_on = 1'b1;
    random_traffic(1'b1);
    reuse_io_on = 1'b1;
    fork
      reuse_io_traffic(io_lines);
    join_none

    start = cycle;
    while (timing_busy[slice] < SLICE_ENTRIES && cycle - start < 20000) @(posedge clk);
    if (timing_busy[slice] < SLICE_ENTRIES)
      tb_error($sformatf("slice %0d never had every tracker entry busy", slice));

    // Range cleans and flushes walked by address, one after another
    for (int n = 0; n < REUSE_OPERATIONS; n++) begin
      op = maint_range(n % 2 == 1, first_line, first_line + REUSE_RANGE_LINES - 1);
      maint_run_bounded(op, elapsed, bound);
      $display("MEASURE retire_reuse_%s_%0d_cycles=%0d bound=%0d", op.flush ? "flush" : "clean",
               n, elapsed, bound);
    end
    wait_cycles(traffic_cycles / 4);

    random_traffic(1'b0);
    reuse_io_on = 1'b0;
    wait_idle(watchdog_bound());
    wait_io("I/O writes after the walks", watchdog_bound());
    life_on = 1'b0;
    reuse_slice = -1;

    void'(life_report("retire_reuse"));
    for (int kind = 0; kind < 2; kind++) begin
      $display("MEASURE retire_reuse_%s_full_retires=%0d reused_by_core=%0d by_other=%0d gap=%0d..%0d back_to_back=%0d",
               kind ? "maint" : "io_write", reuse_full_retires[kind], reuse_by_core[kind],
               reuse_by_other[kind], reuse_gap_least[kind], reuse_gap_most[kind],
               reuse_back_to_back[kind]);
      if (reuse_by_core[kind] == 0)
        tb_error($sformatf("no entry freed by %s in the full slice went to a core request",
                           kind ? "a maintenance transaction" : "an I/O write"));
      if (reuse_back_to_back[kind] == 0)
        tb_error($sformatf("no %s retired in the cycle after another retirement",
                           kind ? "maintenance transaction" : "I/O write"));
    end

    print_stats();
    u_io.print_stats();
    final_sweep();
  endtask

  // A flush under full-rate read hits and prompt CompAcks

  task automatic t_maint_flush_ackstorm();
    longint    first_line;
    longint    lines[CORES][$];
    longint    line;
    longint    elapsed;
    longint    bound;
    real       least;
    maint_op_t op;

    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].ddat_depth      = 48;
      l2_cfg[c].drsp_depth      = 8;
      l2_cfg[c].max_outstanding = 24;
      l2_cfg[c].issue_pct       = 100;
      l2_cfg[c].load_weight     = 100;
      l2_cfg[c].store_weight    = 0;
      l2_cfg[c].evict_weight    = 0;
      l2_cfg[c].load_after      = AFTER_DROP;
    end
    start_test();

    // Two lines in each of the walked sets, all inside the range flushed by address
    region++;
    first_line = (longint'(region) << 24) | (longint'($urandom_range(255)) << 14);
    for (int k = 0; k < STORM_LINES_PER_CORE * CORES; k++) begin
      line = first_line + k % STORM_WALK_SETS + k / STORM_WALK_SETS * MAINT_SETS;
      remember(line);
      lines[k % CORES].push_back(line);
    end
    for (int c = 0; c < CORES; c++) begin
      foreach (lines[c][k]) push(c, make_op(OP_LOAD, lines[c][k], AFTER_EVICT));
      l2_hot[c] = lines[c];
    end
    wait_idle();
    random_traffic(1'b1);
    wait_cycles(500);

    life_clear();
    life_on = 1'b1;
    op = maint_range(1'b1, first_line, first_line + STORM_RANGE_LINES - 1);
    ack_census_clear();
    ack_census_on = 1'b1;
    maint_run_bounded(op, elapsed, bound);
    ack_census_on = 1'b0;
    $display("MEASURE maint_flush_ackstorm_range_cycles=%0d bound=%0d", elapsed, bound);
    least = ack_census_report("maint_flush_ackstorm_range");
    if (least < STORM_ACK_SHARE_MIN)
      tb_error($sformatf("a slice saw CompAcks in %0.3f of the walk's cycles, %0.2f needed",
                         least, STORM_ACK_SHARE_MIN));

    op = maint_set_way(1'b1, 0, STORM_WALK_SETS - 1);
    ack_census_clear();
    ack_census_on = 1'b1;
    maint_run_bounded(op, elapsed, bound);
    ack_census_on = 1'b0;
    $display("MEASURE maint_flush_ackstorm_cycles=%0d bound=%0d", elapsed, bound);
    least = ack_census_report("maint_flush_ackstorm");
    if (least < STORM_ACK_SHARE_MIN)
      tb_error($sformatf("a slice saw CompAcks in %0.3f of the walk's cycles, %0.2f needed",
                         least, STORM_ACK_SHARE_MIN));

    random_traffic(1'b0);
    wait_idle();
    life_on = 1'b0;
    void'(life_report("maint_flush_ackstorm"));
    print_stats();
    final_sweep();
  endtask
