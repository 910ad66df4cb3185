// Maintenance tests, included inside tb_top

  localparam bit [11:0] REG_MAINT_CTRL = 12'h040;
  localparam bit [11:0] REG_MAINT_STATUS = 12'h044;
  localparam bit [11:0] REG_MAINT_SETS = 12'h048;
  localparam bit [11:0] REG_MAINT_WAYS = 12'h04C;
  localparam bit [11:0] REG_MAINT_START_LO = 12'h050;
  localparam bit [11:0] REG_MAINT_START_HI = 12'h054;
  localparam bit [11:0] REG_MAINT_END_LO = 12'h058;
  localparam bit [11:0] REG_MAINT_END_HI = 12'h05C;
  localparam bit [31:0] MAINT_START = 32'h1;
  localparam bit [31:0] MAINT_OP_FLUSH = 32'h2;
  localparam bit [31:0] MAINT_MODE_RANGE = 32'h4;
  localparam bit [31:0] MAINT_BUSY = 32'h1;
  localparam bit [31:0] MAINT_DONE = 32'h2;
  localparam bit [31:0] MAINT_WR_ERR = 32'h4;
  localparam bit [31:0] IRQ_MAINT_DONE = 32'h4;
  localparam int MAINT_SETS = 1 << `HYL_SET_W;
  localparam int MAINT_FILTER_WAYS = 12;
  localparam int MAINT_IN_FLIGHT = 4;
  // Every LLC way, and in the non-inclusive build every filter way
  localparam bit [31:0] MAINT_ALL_WAYS = INCLUSIVE ? 32'h0000_FFFF : 32'h0FFF_FFFF;
  localparam longint LAST_LINE = (longint'(1) << `HYL_LINE_W) - 1;

  // How each line of a test range is held before the operation
  typedef enum int {
    HELD_LLC_DIRTY,
    HELD_M,
    HELD_E_MODIFIED,
    HELD_SHARED,
    HELD_SHARED_LLC_DIRTY,
    HELD_FILTER_ONLY,
    HELD_KINDS
  } held_e;

  typedef struct {
    bit     flush;
    bit     range;
    int     first_set;
    int     last_set;
    bit [31:0] ways;
    longint first_line;
    longint last_line;
  } maint_op_t;

  longint maint_start_cycle;

  function automatic maint_op_t maint_set_way(bit flush, int first_set, int last_set,
                                              bit [31:0] ways = MAINT_ALL_WAYS);
    maint_op_t op;
    op = '{default: 0};
    op.flush     = flush;
    op.first_set = first_set;
    op.last_set  = last_set;
    op.ways      = ways;
    return op;
  endfunction

  function automatic maint_op_t maint_range(bit flush, longint first_line, longint last_line);
    maint_op_t op;
    op = '{default: 0};
    op.flush      = flush;
    op.range      = 1'b1;
    op.first_line = first_line;
    op.last_line  = last_line;
    return op;
  endfunction

  function automatic string maint_name(maint_op_t op);
    return $sformatf("%s %s", op.range ? "range" : "set-and-way", op.flush ? "flush" : "clean");
  endfunction

  // Operands of the chosen mode, then the start
  task automatic maint_start(maint_op_t op, bit expect_error = 1'b0);
    if (op.range) begin
      apb_write(REG_MAINT_START_LO, op.first_line[31:0]);
      apb_write(REG_MAINT_START_HI, 32'(op.first_line[41:32]));
      apb_write(REG_MAINT_END_LO, op.last_line[31:0]);
      apb_write(REG_MAINT_END_HI, 32'(op.last_line[41:32]));
    end else begin
      apb_write(REG_MAINT_SETS, {16'(op.last_set), 16'(op.first_set)});
      apb_write(REG_MAINT_WAYS, op.ways);
    end
    apb_write(REG_MAINT_CTRL, MAINT_START | (op.flush ? MAINT_OP_FLUSH : 0) |
              (op.range ? MAINT_MODE_RANGE : 0), expect_error);
    maint_start_cycle = cycle;
    if (!expect_error)
      hyl_ref_maint_start(op.flush, op.range, op.first_line, op.last_line, op.first_set,
                          op.last_set, `HYL_SET_W, cycle);
  endtask

  function automatic bit maint_by_address(maint_op_t op);
    return op.range && hyl_ref_maint_by_address(op.first_line, op.last_line, `HYL_SET_W) != 0;
  endfunction

  // Lines of a range walked by address that map to the busiest slice
  function automatic longint maint_address_lines(maint_op_t op);
    longint per_slice[`HYL_NUM_SLICES];
    longint most;
    per_slice = '{default: 0};
    for (longint line = op.first_line; line <= op.last_line; line++)
      per_slice[slice_of(line)]++;
    most = 0;
    foreach (per_slice[s]) if (per_slice[s] > most) most = per_slice[s];
    return most;
  endfunction

  // Visits of one slice without repeats
  function automatic longint maint_visits(maint_op_t op);
    if (maint_by_address(op)) return op.last_line - op.first_line + 1;
    if (op.range) return longint'(MAINT_SETS) * (INCLUSIVE ? WAYS : WAYS + MAINT_FILTER_WAYS);
    return longint'(op.last_set - op.first_set + 1) * $countones(op.ways & MAINT_ALL_WAYS);
  endfunction

  // The specification's walk bound without traffic, for at most `transactions` per slice
  function automatic longint maint_bound(maint_op_t op, longint transactions);
    longint memory_time;
    longint core_time;
    memory_time = (g_mem[0].u_mem.fixed_latency > 0) ? g_mem[0].u_mem.fixed_latency :
        g_mem[0].u_mem.latency_max;
    memory_time += 64;
    core_time = 32;
    for (int c = 0; c < CORES; c++) begin
      if (2 * l2_cfg[c].delay_max + 32 > core_time) core_time = 2 * l2_cfg[c].delay_max + 32;
    end
    if (maint_by_address(op) && maint_address_lines(op) > transactions)
      transactions = maint_address_lines(op);
    return 5 * maint_visits(op) +
        (transactions + MAINT_IN_FLIGHT - 1) / MAINT_IN_FLIGHT * (2 * memory_time + 2 * core_time + 256) +
        memory_time + 64;
  endfunction

  // Poll MAINT_STATUS until DONE. A bound of zero only guards the run.
  task automatic maint_wait(maint_op_t op, longint bound, output bit [31:0] status);
    longint limit;
    limit = (bound > 0) ? bound : 40 * maint_bound(op, 64);
    do begin
      apb_read(REG_MAINT_STATUS, status);
      if (cycle - maint_start_cycle > limit + 16) begin
        tb_error($sformatf("%s not done %0d cycles after its start", maint_name(op),
                           cycle - maint_start_cycle));
        ->dump_open;
        return;
      end
    end while (!(status & MAINT_DONE));
    ref_check(hyl_ref_maint_done(cycle));
    if (status & MAINT_BUSY) tb_error($sformatf("%s: DONE with BUSY set", maint_name(op)));
    $display("%s done in %0d cycles, bound %0d", maint_name(op), cycle - maint_start_cycle, bound);
    apb_expect(REG_IRQ_STATUS, IRQ_MAINT_DONE, "MAINT_DONE after the operation", IRQ_MAINT_DONE);
    apb_write(REG_MAINT_STATUS, MAINT_DONE | MAINT_WR_ERR);
    apb_write(REG_IRQ_STATUS, IRQ_MAINT_DONE);
    apb_expect(REG_MAINT_STATUS, 0, "MAINT_STATUS after its clear");
  endtask

  task automatic maint_run(maint_op_t op, longint transactions, output bit [31:0] status);
    maint_start(op);
    maint_wait(op, maint_bound(op, transactions), status);
    if (status & MAINT_WR_ERR) tb_error($sformatf("%s: WR_ERR without a write error", maint_name(op)));
  endtask

  // Checks from what the testbench can see

  function automatic int l2_state(int core, longint line);
    case (core)
      0: return g_core[0].u_l2.lines.exists(line) ? g_core[0].u_l2.lines[line].state : ST_I;
      1: return g_core[1].u_l2.lines.exists(line) ? g_core[1].u_l2.lines[line].state : ST_I;
      2: return g_core[2].u_l2.lines.exists(line) ? g_core[2].u_l2.lines[line].state : ST_I;
      3: return g_core[3].u_l2.lines.exists(line) ? g_core[3].u_l2.lines[line].state : ST_I;
      4: return g_core[4].u_l2.lines.exists(line) ? g_core[4].u_l2.lines[line].state : ST_I;
      5: return g_core[5].u_l2.lines.exists(line) ? g_core[5].u_l2.lines[line].state : ST_I;
      6: return g_core[6].u_l2.lines.exists(line) ? g_core[6].u_l2.lines[line].state : ST_I;
      default: return g_core[7].u_l2.lines.exists(line) ? g_core[7].u_l2.lines[line].state : ST_I;
    endcase
  endfunction

  function automatic bit [511:0] memory_line(longint line);
    if (slice_of(line) / `HYL_SLICES_PER_PORT == 0) return g_mem[0].u_mem.backdoor_read(line);
    return g_mem[1].u_mem.backdoor_read(line);
  endfunction

  // Memory holds the newest data of every line
  function automatic void check_memory(longint lines[$], string what);
    foreach (lines[k]) begin
      if (hyl_ref_memory_check(lines[k], memory_line(lines[k]), cycle) != 0) begin
        $display("%s: memory line %0h is not the newest data", what, lines[k]);
        ref_check(1);
      end
    end
  endfunction

  function automatic void l2_snapshot(longint lines[$], ref int states[$]);
    states.delete();
    foreach (lines[k]) for (int c = 0; c < CORES; c++) states.push_back(l2_state(c, lines[k]));
  endfunction

  function automatic void check_l2_unchanged(longint lines[$], int states[$], string what);
    foreach (lines[k]) begin
      for (int c = 0; c < CORES; c++) begin
        if (l2_state(c, lines[k]) != states[k * CORES + c])
          tb_error($sformatf("%s: core %0d holds line %0h in state %0d, %0d before", what, c,
                             lines[k], l2_state(c, lines[k]), states[k * CORES + c]));
      end
    end
  endfunction

  // No L2 holds a line, and a read of each one misses the LLC and filter: it
  // goes to memory and snoops nobody, which the model checks at its commit
  task automatic check_flushed(longint lines[$], string what);
    int     first_read[2];
    bit     read_seen[longint];
    foreach (lines[k]) begin
      for (int c = 0; c < CORES; c++) begin
        if (l2_state(c, lines[k]) != ST_I)
          tb_error($sformatf("%s: core %0d still holds line %0h in state %0d", what, c,
                             lines[k], l2_state(c, lines[k])));
      end
    end
    first_read[0] = g_mem[0].u_mem.read_order.size();
    first_read[1] = g_mem[1].u_mem.read_order.size();
    foreach (lines[k]) push(0, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();
    for (int i = first_read[0]; i < g_mem[0].u_mem.read_order.size(); i++)
      read_seen[g_mem[0].u_mem.read_order[i]] = 1'b1;
    for (int i = first_read[1]; i < g_mem[1].u_mem.read_order.size(); i++)
      read_seen[g_mem[1].u_mem.read_order[i]] = 1'b1;
    foreach (lines[k]) begin
      if (!read_seen.exists(lines[k]))
        tb_error($sformatf("%s: a read of line %0h after the flush did not reach memory", what,
                           lines[k]));
    end
  endtask

  // Test lines

  // Consecutive line addresses, so a range crosses every slice; each has a set of its own
  function automatic void maint_lines(int count, ref longint lines[$]);
    int first_set;
    longint base;
    region++;
    lines.delete();
    first_set = $urandom_range(MAINT_SETS - count);
    base = (longint'(region) << 24) | (longint'($urandom_range(255)) << 14) | first_set;
    for (int i = 0; i < count; i++) begin
      lines.push_back(base + i);
      remember(base + i);
    end
  endfunction

  // Hold each line as its kind says. Cores 6 and 7 fill with class 1, which
  // gets way 0 only, so a second line of the set pushes a filter-only line out
  // of the LLC (in the inclusive build it back-invalidates it instead).
  task automatic maint_hold(longint lines[$], ref longint extra[$]);
    extra.delete();
    apb_write(REG_COS_MASK + 4, 32'h0001);
    l2_cfg[6].cos = 1;
    l2_cfg[7].cos = 1;
    foreach (lines[k]) begin
      held_e kind;
      int core;
      kind = held_e'(k % int'(HELD_KINDS));
      core = (k + k / int'(HELD_KINDS)) % 6;
      case (kind)
        HELD_LLC_DIRTY:        push(core, make_op(OP_STORE, lines[k], AFTER_EVICT));
        HELD_M:                push(core, make_op(OP_STORE, lines[k]));
        HELD_E_MODIFIED:       push(core, make_op(OP_LOAD, lines[k]));
        HELD_SHARED:           push(core, make_op(OP_LOAD, lines[k]));
        HELD_SHARED_LLC_DIRTY: push(core, make_op(OP_STORE, lines[k], AFTER_EVICT));
        default:               push(7, make_op(OP_STORE, lines[k]));
      endcase
    end
    wait_idle();
    foreach (lines[k]) begin
      held_e kind;
      int core;
      kind = held_e'(k % int'(HELD_KINDS));
      core = (k + k / int'(HELD_KINDS)) % 6;
      case (kind)
        HELD_E_MODIFIED: push(core, make_op(OP_STORE, lines[k]));
        HELD_SHARED: push((core + 3) % 6, make_op(OP_LOAD, lines[k]));
        HELD_SHARED_LLC_DIRTY: begin
          push(core, make_op(OP_LOAD, lines[k]));
          push((core + 3) % 6, make_op(OP_LOAD, lines[k]));
        end
        HELD_FILTER_ONLY: begin
          longint other;
          other = make_line(slice_of(lines[k]), int'(lines[k][`HYL_SET_W-1:0]),
                            (longint'(region) << 14) | 14'h3FFF);
          extra.push_back(other);
          remember(other);
          push(6, make_op(OP_LOAD, other));
        end
        default: ;
      endcase
    end
    wait_idle();
    apb_write(REG_COS_MASK + 4, 32'hFFFF);
    l2_cfg[6].cos = 0;
    l2_cfg[7].cos = 0;
  endtask

  // One operation over lines held every way, then the outcome the specification gives without traffic
  task automatic maint_held(bit flush, bit range);
    longint lines[$];
    longint extra[$];
    int states[$];
    maint_op_t op;
    bit [31:0] status;
    start_test();
    maint_lines(24, lines);
    maint_hold(lines, extra);
    if (range) op = maint_range(flush, lines[0], lines[$]);
    else op = maint_set_way(flush, int'(lines[0][`HYL_SET_W-1:0]), int'(lines[$][`HYL_SET_W-1:0]));
    l2_snapshot(lines, states);
    maint_run(op, 2 * (lines.size() + extra.size()), status);
    check_memory(lines, maint_name(op));
    if (flush) begin
      if (!range) check_flushed(extra, maint_name(op));
      check_flushed(lines, maint_name(op));
    end else begin
      check_l2_unchanged(lines, states, maint_name(op));
    end
    print_stats();
    final_sweep();
  endtask

  task automatic t_maint_clean_set_way();
    maint_held(1'b0, 1'b0);
  endtask

  task automatic t_maint_flush_set_way();
    maint_held(1'b1, 1'b0);
  endtask

  task automatic t_maint_clean_range();
    maint_held(1'b0, 1'b1);
  endtask

  task automatic t_maint_flush_range();
    maint_held(1'b1, 1'b1);
  endtask

  // Each operation under random core traffic (and I/O traffic when asked).
  // The first half of the range is left alone by the traffic and must end as
  // without it; the second half is hot, so only the model judges it.
  task automatic maint_traffic(bit with_io);
    longint lines[$];
    longint extra[$];
    longint quiet[$];
    longint hot[$];
    longint spread[$];
    maint_op_t op;
    bit [31:0] status;
    int states[$];
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    for (int round = 0; round < 4; round++) begin
      bit flush;
      bit range;
      flush = round[0];
      range = round[1];
      maint_lines(32, lines);
      for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
      maint_hold(lines, extra);
      quiet = lines[0:15];
      hot   = lines[16:31];
      private_lines(0, 16, spread);
      foreach (spread[k]) hot.push_back(spread[k]);
      for (int c = 0; c < CORES; c++) begin
        l2_cfg[c].cos = -1;
        l2_hot[c] = hot;
      end
      if (with_io) begin
        u_io.hot           = hot;
        u_io.write_pct     = 50;
        u_io.full_line_pct = 50;
        u_io.id_count      = 4;
        u_io.refused_pct   = 3;
      end
      if (range) op = maint_range(flush, lines[0], lines[$]);
      else op = maint_set_way(flush, int'(lines[0][`HYL_SET_W-1:0]), int'(lines[$][`HYL_SET_W-1:0]));
      l2_snapshot(quiet, states);
      random_traffic(1'b1);
      u_io.random_on = with_io;
      wait_cycles($urandom_range(200));
      maint_start(op);
      maint_wait(op, 0, status);
      random_traffic(1'b0);
      u_io.random_on = 1'b0;
      wait_idle();
      if (with_io) wait_io_idle();
      // I/O bursts run on past their first line and wrap in their page, so a
      // quiet line that the I/O port touched is left to the model
      for (int k = quiet.size() - 1; k >= 0; k--) begin
        if (u_io.touched.exists(quiet[k])) begin
          quiet.delete(k);
          for (int c = CORES - 1; c >= 0; c--) states.delete(k * CORES + c);
        end
      end
      check_memory(quiet, maint_name(op));
      if (flush) check_flushed(quiet, maint_name(op));
      else check_l2_unchanged(quiet, states, maint_name(op));
    end
    print_stats();
    final_sweep();
  endtask

  task automatic t_maint_traffic();
    maint_traffic(1'b0);
  endtask

  task automatic t_maint_traffic_io();
    maint_traffic(1'b1);
  endtask

  // A range of one line leaves its dirty neighbours alone. It is walked by
  // address, so a line that the LLC and the filter both hold is looked up
  // once and written to memory once.
  task automatic t_maint_one_line();
    longint lines[$];
    longint single[$];
    int states[$];
    longint writes_before;
    bit [31:0] status;
    start_test();
    maint_lines(3, lines);
    foreach (lines[k]) push(k, make_op(OP_STORE, lines[k]));
    wait_idle();
    single.push_back(lines[1]);
    for (int flush = 0; flush < 2; flush++) begin
      if (flush) push(1, make_op(OP_STORE, lines[1]));
      wait_idle();
      l2_snapshot(lines, states);
      writes_before = memory_writes();
      maint_run(maint_range(flush, lines[1], lines[1]), 2, status);
      if (memory_writes() - writes_before != 1)
        tb_error($sformatf("one-line %s wrote %0d lines to memory", flush ? "flush" : "clean",
                           memory_writes() - writes_before));
      check_memory(single, "one-line range");
      states[CORES + 1] = flush ? ST_I : states[CORES + 1];
      check_l2_unchanged(lines, states, "one-line range");
    end
    check_flushed(single, "one-line flush");
    print_stats();
    final_sweep();
  endtask

  // Every set and way of the cache, with lines held in every state spread over it
  task automatic t_maint_flush_all();
    longint lines[$];
    longint extra[$];
    longint all[$];
    maint_op_t op;
    bit [31:0] status;
    start_test();
    for (int group = 0; group < 4; group++) begin
      maint_lines(12, lines);
      maint_hold(lines, extra);
      foreach (lines[k]) all.push_back(lines[k]);
      foreach (extra[k]) all.push_back(extra[k]);
    end
    op = maint_set_way(1'b1, 0, MAINT_SETS - 1);
    maint_run(op, 2 * all.size(), status);
    check_memory(all, maint_name(op));
    check_flushed(all, maint_name(op));
    print_stats();
    final_sweep();
  endtask

  // A reset in mid-walk ends the operation; an APB access in the first cycle
  // after it and a start during initialization are served normally
  task automatic t_maint_reset();
    longint lines[$];
    longint extra[$];
    bit [31:0] status;
    maint_op_t op;
    start_test();
    maint_lines(12, lines);
    maint_hold(lines, extra);
    op = maint_range(1'b1, 0, LAST_LINE);
    maint_start(op);
    wait_cycles(1000 + $urandom_range(2000));
    apb_expect(REG_MAINT_STATUS, MAINT_BUSY, "MAINT_STATUS in mid-walk");

    @(posedge clk);
    rst <= 1'b1;
    for (int c = 0; c < CORES; c++) l2_ops[c].delete();
    ref_running = 1'b0;
    repeat (2) @(posedge clk);
    hyl_ref_init(INCLUSIVE, tb_seed + 1, watchdog_bound());
    hyl_ref_io_watch();
    all_lines.delete();
    line_known.delete();

    // Setup phase in the first cycle after reset, access phase in the next
    @(posedge clk);
    rst         <= 1'b0;
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= REG_MAINT_STATUS;
    ref_running = 1'b1;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    if (!apb_pready) tb_error("APB access in the first cycle after reset got no PREADY");
    if (apb_pslverr) tb_error("APB access in the first cycle after reset got PSLVERR");
    if (apb_prdata != 0)
      tb_error($sformatf("MAINT_STATUS reads %0h in the first cycle after reset", apb_prdata));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    if (init_done) tb_error("initialization ended before the first APB access");

    // Started during initialization, walked once it ends
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after a reset in mid-walk");
    apb_expect(REG_MAINT_CTRL, 0, "MAINT_CTRL after a reset in mid-walk");
    maint_lines(12, lines);
    op = maint_set_way(1'b0, int'(lines[0][`HYL_SET_W-1:0]), int'(lines[$][`HYL_SET_W-1:0]));
    maint_start(op);
    if (init_done) tb_error("initialization ended before the start it should delay");
    wait_init();
    maint_wait(op, maint_bound(op, 0) + (cycle - maint_start_cycle), status);

    maint_hold(lines, extra);
    maint_run(maint_range(1'b1, lines[0], lines[$]), 2 * (lines.size() + extra.size()), status);
    check_memory(lines, "flush after the reset");
    check_flushed(lines, "flush after the reset");
    print_stats();
    final_sweep();
  endtask

  // Memory write errors during a flush set WR_ERR, count and interrupt, and the flush goes on
  task automatic t_maint_write_err();
    longint lines[$];
    longint extra[$];
    longint errors_before;
    maint_op_t op;
    bit [31:0] status;
    bit [31:0] count;
    start_test();
    maint_lines(24, lines);
    maint_hold(lines, extra);
    apb_write(REG_MEM_WR_ERR_COUNT, 0);
    errors_before = write_errors();
    set_errors(0, 50);
    op = maint_range(1'b1, lines[0], lines[$]);
    maint_start(op);
    maint_wait(op, maint_bound(op, 2 * lines.size()), status);
    set_errors(0, 0);
    if (write_errors() == errors_before) tb_error("no memory write failed during the flush");
    if (!(status & MAINT_WR_ERR)) tb_error("WR_ERR clear after a flush with write errors");
    apb_read(REG_MEM_WR_ERR_COUNT, count);
    if (longint'(count) != write_errors() - errors_before)
      tb_error($sformatf("MEM_WR_ERR_COUNT %0d after %0d write errors", count,
                         write_errors() - errors_before));
    apb_expect(REG_IRQ_STATUS, IRQ_MEM_WR_ERR, "MEM_WR_ERR after the flush", IRQ_MEM_WR_ERR);
    apb_write(REG_IRQ_STATUS, IRQ_MEM_WR_ERR);
    // The memory model keeps the data of a failed write, so the flush is still checkable
    check_memory(lines, "flush with write errors");
    check_flushed(lines, "flush with write errors");
    print_stats();
    final_sweep();
  endtask

  // Class masks written during a set-and-way flush change nothing in the walk
  task automatic t_maint_mask_change();
    longint lines[$];
    longint extra[$];
    longint spread[$];
    maint_op_t op;
    bit [31:0] status;
    start_test();
    maint_lines(24, lines);
    maint_hold(lines, extra);
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 16, spread);
      l2_backpressure(c);
      l2_hot[c] = spread;
    end
    op = maint_set_way(1'b1, int'(lines[0][`HYL_SET_W-1:0]), int'(lines[$][`HYL_SET_W-1:0]));
    random_traffic(1'b1);
    maint_start(op);
    do begin
      apb_write(REG_COS_MASK + 12'(4 * $urandom_range(3)), 32'($urandom_range(16'hFFFF, 1)));
      wait_cycles($urandom_range(20));
      apb_read(REG_MAINT_STATUS, status);
    end while (!(status & MAINT_DONE) && cycle - maint_start_cycle < 40 * maint_bound(op, 64));
    maint_wait(op, 0, status);
    for (int c = 0; c < 4; c++) apb_write(REG_COS_MASK + 12'(4 * c), 32'hFFFF);
    random_traffic(1'b0);
    wait_idle();
    check_memory(lines, maint_name(op));
    check_flushed(lines, maint_name(op));
    print_stats();
    final_sweep();
  endtask

  // Refused starts and operand writes change nothing
  task automatic t_maint_apb();
    longint lines[$];
    bit [31:0] status;
    bit [31:0] bad_filter;
    maint_op_t op;
    start_test();

    // Operands read back, bar the reserved bits of the HI registers
    apb_write(REG_MAINT_SETS, 32'h0123_0045);
    apb_expect(REG_MAINT_SETS, 32'h0123_0045, "MAINT_SETS written");
    apb_write(REG_MAINT_WAYS, 32'h0ABC_1234);
    apb_expect(REG_MAINT_WAYS, 32'h0ABC_1234, "MAINT_WAYS written");
    apb_write(REG_MAINT_START_LO, 32'hDEAD_BEEF);
    apb_write(REG_MAINT_START_HI, 32'hFFFF_FFFF);
    apb_write(REG_MAINT_END_LO, 32'h1234_5678);
    apb_write(REG_MAINT_END_HI, 32'h0000_0155);
    apb_expect(REG_MAINT_START_LO, 32'hDEAD_BEEF, "MAINT_START_LO written");
    apb_expect(REG_MAINT_START_HI, 32'h0000_03FF, "MAINT_START_HI written");
    apb_expect(REG_MAINT_END_LO, 32'h1234_5678, "MAINT_END_LO written");
    apb_expect(REG_MAINT_END_HI, 32'h0000_0155, "MAINT_END_HI written");

    // Without START, OP and MODE are stored and nothing starts
    apb_write(REG_MAINT_CTRL, 32'hFFFF_FFFE);
    apb_expect(REG_MAINT_CTRL, 32'h6, "MAINT_CTRL without START");
    wait_cycles(4);
    apb_expect(REG_MAINT_STATUS, 0, "MAINT_STATUS after a write without START");

    // Operands outside the geometry, and empty ranges
    bad_filter = INCLUSIVE ? 32'h0001_0000 : 32'h1000_0000;
    apb_write(REG_MAINT_CTRL, 0);
    maint_start(maint_set_way(1'b0, MAINT_SETS, MAINT_SETS, 32'h1), 1'b1);
    maint_start(maint_set_way(1'b1, 0, MAINT_SETS, 32'h1), 1'b1);
    maint_start(maint_set_way(1'b0, 5, 4, 32'h1), 1'b1);
    maint_start(maint_set_way(1'b1, 0, 3, 32'h1 | bad_filter), 1'b1);
    maint_start(maint_range(1'b1, 32'h1001, 32'h1000), 1'b1);
    maint_start(maint_range(1'b0, (longint'(1) << 32) + 5, 5), 1'b1);
    apb_expect(REG_MAINT_STATUS, 0, "MAINT_STATUS after refused starts");
    apb_expect(REG_MAINT_CTRL, 0, "MAINT_CTRL after refused starts");
    apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after refused starts");

    // Empty way masks visit nothing; the other mode's operands are not checked
    maint_run(maint_set_way(1'b1, 0, MAINT_SETS - 1, 32'h0), 0, status);
    apb_write(REG_MAINT_SETS, 32'h0000_0005);
    maint_run(maint_range(1'b0, 32'h40, 32'h40), 0, status);

    // Refusals while an operation runs, status clears accepted
    maint_lines(8, lines);
    foreach (lines[k]) push(k, make_op(OP_STORE, lines[k], AFTER_EVICT));
    wait_idle();
    op = maint_range(1'b0, 0, LAST_LINE);
    maint_start(op);
    apb_expect(REG_MAINT_STATUS, MAINT_BUSY, "MAINT_STATUS after an accepted start");
    apb_write(REG_MAINT_CTRL, MAINT_START | MAINT_OP_FLUSH | MAINT_MODE_RANGE, 1'b1);
    apb_write(REG_MAINT_CTRL, 32'h0, 1'b1);
    apb_write(REG_MAINT_SETS, 32'h0, 1'b1);
    apb_write(REG_MAINT_WAYS, 32'h0, 1'b1);
    apb_write(REG_MAINT_START_LO, 32'h5, 1'b1);
    apb_write(REG_MAINT_START_HI, 32'h1, 1'b1);
    apb_write(REG_MAINT_END_LO, 32'h0, 1'b1);
    apb_write(REG_MAINT_END_HI, 32'h0, 1'b1);
    apb_write(REG_MAINT_STATUS, '1);
    apb_expect(REG_MAINT_CTRL, MAINT_MODE_RANGE, "MAINT_CTRL after refused writes while busy");
    apb_expect(REG_MAINT_SETS, 32'h0000_0005, "MAINT_SETS after a refused write");
    apb_expect(REG_MAINT_START_LO, 32'h0, "MAINT_START_LO after a refused write");
    apb_expect(REG_MAINT_START_HI, 32'h0, "MAINT_START_HI after a refused write");
    apb_expect(REG_MAINT_END_LO, LAST_LINE[31:0], "MAINT_END_LO after a refused write");
    apb_expect(REG_MAINT_END_HI, 32'(LAST_LINE[41:32]), "MAINT_END_HI after a refused write");
    apb_expect(REG_MAINT_STATUS, MAINT_BUSY, "MAINT_STATUS after refused writes");
    maint_wait(op, maint_bound(op, 2 * lines.size()), status);
    check_memory(lines, "range clean of every line");
    print_stats();
    final_sweep();
  endtask
