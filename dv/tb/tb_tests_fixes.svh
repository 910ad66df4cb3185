// Register reset values, and a set waiter's age across its wait for a writeback buffer entry

  localparam int FIXES_DIRTY_SETS = 12;
  localparam int FIXES_SLOW_READ = 3000;

  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
    string     name;
  } fixes_reg_t;

  // Every register of the map with the reset value the specification gives
  function automatic void fixes_reset_values(ref fixes_reg_t regs[$]);
    string names[8];
    names = '{"MAINT_CTRL", "MAINT_STATUS", "MAINT_SETS", "MAINT_WAYS", "MAINT_START_LO",
              "MAINT_START_HI", "MAINT_END_LO", "MAINT_END_HI"};
    regs.delete();
    for (int s = 0; s < `HYL_NUM_SLICES; s++)
      regs.push_back('{REG_ECC_LOG + 12'(8 * s), 32'h0, $sformatf("ECC_LOG[%0d]", s)});
    regs.push_back('{REG_ID, ID_VALUE, "ID"});
    for (int c = 0; c < 4; c++)
      regs.push_back('{REG_COS_MASK + 12'(4 * c), 32'h0000_FFFF, $sformatf("COS_MASK[%0d]", c)});
    regs.push_back('{REG_IO_MASK, 32'h3, "IO_MASK"});
    regs.push_back('{REG_REPL_MODE, 32'h2, "REPL_MODE"});
    regs.push_back('{REG_IRQ_STATUS, 32'h0, "IRQ_STATUS"});
    regs.push_back('{REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE"});
    foreach (names[k]) regs.push_back('{REG_MAINT_FIRST + 12'(4 * k), 32'h0, names[k]});
    regs.push_back('{REG_MEM_WR_ERR_COUNT, 32'h0, "MEM_WR_ERR_COUNT"});
    for (int e = 0; e < 8; e++)
      regs.push_back('{REG_EVT_COUNT + 12'(4 * e), 32'h0, $sformatf("EVT_COUNT[%0d]", e)});
    for (int s = 0; s < `HYL_NUM_SLICES; s++)
      regs.push_back('{REG_ECC_COUNT + 12'(8 * s), 32'h0, $sformatf("ECC_COUNT[%0d]", s)});
  endfunction

  // An APB read that keeps X, since apb_read returns two-state data. With
  // end_reset set, reset ends in the setup phase.
  task automatic fixes_read(input bit [11:0] addr, output logic [31:0] data, input string what,
                            input bit end_reset = 1'b0);
    @(posedge clk);
    if (end_reset) begin
      rst <= 1'b0;
      ref_running = 1'b1;
    end
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= addr;
    apb_pwdata  <= '0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    data = apb_prdata;
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0)
      tb_error($sformatf("%s: read of %03h ends its first access cycle with PREADY %b PSLVERR %b",
                         what, addr, apb_pready, apb_pslverr));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic fixes_compare(fixes_reg_t entry, string what, output string wrong,
                               input bit end_reset = 1'b0);
    logic [31:0] value;
    fixes_read(entry.addr, value, what, end_reset);
    wrong = "";
    if (value !== entry.value)
      wrong = $sformatf("%s (%03h) reads %08h, expected %08h", entry.name, entry.addr, value,
                        entry.value);
  endtask

  // One error for the whole map, so that the run stays below the error limit
  task automatic fixes_expect_all(fixes_reg_t regs[$], string what);
    string wrong;
    string first;
    int count;
    count = 0;
    foreach (regs[k]) begin
      fixes_compare(regs[k], what, wrong);
      if (wrong != "") begin
        $display("%s: %s", what, wrong);
        if (count == 0) first = wrong;
        count++;
      end
    end
    if (count > 0)
      tb_error($sformatf("%s: %0d registers off their reset value, the first %s", what, count,
                         first));
  endtask

  // Every register away from its reset value: a logged uncorrectable error,
  // a finished maintenance operation, and written masks, modes and counts
  task automatic fixes_leave_reset_values();
    longint line;
    bit [31:0] value;
    longint start;
    int slice;

    slice = $urandom_range(`HYL_NUM_SLICES - 1);
    line  = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    push(0, make_op(OP_LOAD, line, AFTER_EVICT));
    wait_idle();
    apb_write(REG_IRQ_ENABLE, 32'h7);
    flip_all_ways(line, 1, 70);
    flip_all_ways(line, 1, 71);
    push(1, make_op(OP_LOAD, line, AFTER_DROP));
    wait_idle();
    apb_expect(REG_ECC_LOG + 12'(8 * slice), ECC_LOG_VALID, "ECC_LOG after a double error",
               ECC_LOG_VALID);

    // A set-and-way operation with no way selected finishes at once
    apb_write(REG_MAINT_FIRST + 12'h8, 32'h0);
    apb_write(REG_MAINT_FIRST + 12'hC, 32'h0);
    apb_write(REG_MAINT_FIRST, 32'h1);
    start = cycle;
    do apb_read(REG_MAINT_FIRST + 12'h4, value); while (!value[1] && cycle - start < 2000);
    if (!value[1]) tb_error("an empty set-and-way operation did not finish within 2,000 cycles");
    apb_expect(REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after an uncorrectable error and an operation");

    apb_write(REG_MAINT_FIRST, 32'h6);
    apb_write(REG_MAINT_FIRST + 12'h8, 32'h0123_0045);
    apb_write(REG_MAINT_FIRST + 12'hC, 32'h0001_8001);
    apb_write(REG_MAINT_FIRST + 12'h10, 32'h89AB_CDEF);
    apb_write(REG_MAINT_FIRST + 12'h14, 32'h0000_0155);
    apb_write(REG_MAINT_FIRST + 12'h18, 32'hFEDC_BA98);
    apb_write(REG_MAINT_FIRST + 12'h1C, 32'h0000_02AA);
    apb_write(REG_COS_MASK, 32'h00FF);
    apb_write(REG_COS_MASK + 12'h4, 32'hFF00);
    apb_write(REG_COS_MASK + 12'h8, 32'h0F0F);
    apb_write(REG_COS_MASK + 12'hC, 32'hF0F0);
    apb_write(REG_IO_MASK, 32'h0030);
    apb_write(REG_REPL_MODE, 32'(tb_seed % 2));
    apb_write(REG_MEM_WR_ERR_COUNT, 32'h0000_1234);
    for (int e = 0; e < 8; e++) apb_write(REG_EVT_COUNT + 12'(4 * e), 32'h0001_0000 + 32'(e));
    for (int s = 0; s < `HYL_NUM_SLICES; s++)
      apb_write(REG_ECC_COUNT + 12'(8 * s), 32'h0005_0007 + 32'(s));
    apb_expect(REG_MAINT_FIRST, 32'h6, "MAINT_CTRL written");
    apb_expect(REG_MAINT_FIRST + 12'h8, 32'h0123_0045, "MAINT_SETS written");
    apb_expect(REG_COS_MASK + 12'hC, 32'hF0F0, "COS_MASK[3] written");
  endtask

  // Reset values from a random initial state, then again after a reset under
  // traffic with every register moved away from them. The first read after
  // that reset has its setup phase in the first cycle after it.
  task automatic t_reset_regs();
    fixes_reg_t regs[$];
    longint lines[$];
    string what;
    string wrong;
    int slice;

    fixes_reset_values(regs);
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    fixes_expect_all(regs, "after the first reset");

    fixes_leave_reset_values();
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 24, lines);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    wait_cycles(1000 + $urandom_range(500));

    // The cores and the memory drop everything with the block, and the model
    // restarts while the block is in reset
    @(posedge clk);
    rst <= 1'b1;
    random_traffic(1'b0);
    for (int c = 0; c < CORES; c++) l2_ops[c].delete();
    ref_running = 1'b0;
    repeat (2) @(posedge clk);
    hyl_ref_init(INCLUSIVE, tb_seed + 1, watchdog_bound());
    hyl_ref_io_watch();
    all_lines.delete();
    line_known.delete();

    // ECC_LOG[slice], which leads the list
    slice = $urandom_range(`HYL_NUM_SLICES - 1);
    what  = "first cycle after a reset under traffic";
    fixes_compare(regs[slice], what, wrong, 1'b1);
    if (wrong != "") tb_error($sformatf("%s: %s", what, wrong));
    if (init_done) tb_error("initialization ended before the read in the first cycle after reset");
    fixes_expect_all(regs, "during initialization after a reset under traffic");
    if (init_done) tb_error("initialization ended before every register was read");
    wait_init();
    fixes_expect_all(regs, "after initialization");
  endtask

  // Memory controls

  function automatic void fixes_hold_awready(bit hold);
    g_mem[0].u_mem.hold_awready = hold;
    g_mem[1].u_mem.hold_awready = hold;
  endfunction

  function automatic void fixes_slow_read(longint line, int latency);
    if (slice_of(line) < `HYL_SLICES_PER_PORT) g_mem[0].u_mem.slow_next_read[line] = latency;
    else g_mem[1].u_mem.slow_next_read[line] = latency;
  endfunction

  function automatic longint fixes_retired_at(longint line, int first);
    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].line == line) begin
        foreach (order_retires[k])
          if (order_retires[k].slice == commit_log[i].slice &&
              order_retires[k].entry == commit_log[i].entry &&
              order_retires[k].cycle >= commit_log[i].cycle)
            return order_retires[k].cycle;
        return -1;
      end
    end
    return -1;
  endfunction

  // A waiter of set S leaves for a writeback buffer entry and comes back to
  // S behind a younger waiter. D is dirty in way 0 of S, and twelve dirty
  // lines in way 2 of other sets of the slice become victims of core 7's
  // reads while AWREADY is low, so every entry is held. A holds way 1 behind
  // a slow memory read. W1 parks on S, is woken into way 0 and parks for an
  // entry, class 0 goes back to way 1, and Y of class 1 parks on S. Once the
  // writes drain, W1 finds way 1 held and parks on S again. When A retires,
  // W1 must take way 1 ahead of Y.
  task automatic t_order_wb_rejoin_age();
    longint dirty[$];
    longint fills[$];
    longint granted;
    longint parks;
    longint d;
    longint a;
    longint w1;
    longint y;
    longint a_read_at;
    longint a_retired_at;
    longint woken_at;
    longint released_at;
    string  what;
    bit     used[int];
    int     slice;
    int     set;
    int     other;
    int     first;
    int     first_read;
    int     first_write;

    // A's read is the longest memory response of the retirement bound
    set_memory(FIXES_SLOW_READ, FIXES_SLOW_READ, FIXES_SLOW_READ, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    what  = $sformatf("slice %0d set %0d", slice, set);
    $display("%s", what);

    // Dirty lines: D in way 0 of S, twelve in way 2 of other sets
    order_mask(0, 16'h0001);
    d = fresh_line(slice, set);
    order_dirty(1, 0, d);
    order_mask(2, 16'h0004);
    used[set] = 1'b1;
    for (int k = 0; k < FIXES_DIRTY_SETS; k++) begin
      do other = $urandom_range((1 << `HYL_SET_W) - 1); while (used.exists(other));
      used[other] = 1'b1;
      dirty.push_back(fresh_line(slice, other));
      fills.push_back(fresh_line(slice, other));
    end
    l2_cfg[1].cos = 2;
    foreach (dirty[k]) push(1, make_op(OP_STORE, dirty[k], AFTER_EVICT));
    wait_idle(5000);
    l2_cfg[1].cos = 0;
    order_mask(1, 16'h0002);

    // Every writeback buffer entry held behind a low AWREADY
    first_write = order_writes.size();
    fixes_hold_awready(1'b1);
    order_parks_baseline();
    granted = l2_stat[7].grants;
    l2_cfg[7].cos = 2;
    foreach (fills[k]) push(7, make_op(OP_LOAD, fills[k], AFTER_DROP));
    wait_cycles(600);
    read_event(EVT_PARK, parks);
    $display("%s: core 7's reads with AWREADY low: %0d granted, %0d parks", what,
             l2_stat[7].grants - granted, parks - order_parks);

    // A holds way 1 behind its slow read
    order_mask(0, 16'h0002);
    a = fresh_line(slice, set);
    w1 = fresh_line(slice, set);
    y = fresh_line(slice, set);
    fixes_slow_read(a, FIXES_SLOW_READ);
    first      = commit_log.size();
    first_read = order_reads.size();
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    order_wait_read(a, first_read, 500);
    a_read_at = order_read_at(a, first_read);
    if (a_read_at < 0) tb_error($sformatf("%s: A sent no memory read within 500 cycles", what));

    // W1 parks on S, then for an entry
    order_parks_baseline();
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_park_step("W1 on its set", 1);
    woken_at = cycle;
    order_mask(0, 16'h0001);
    order_park_step("W1 on a writeback buffer entry", 1);
    order_mask(0, 16'h0002);
    if (order_position(order_reads, w1, first_read) >= 0)
      tb_error($sformatf("%s: W1 read memory at cycle %0d, though every entry was held", what,
                         order_read_at(w1, first_read)));

    // Y parks on S while W1 waits for its entry
    l2_cfg[6].cos = 1;
    push(6, make_op(OP_LOAD, y, AFTER_DROP));
    order_park_step("Y on its set", 1);

    // Entries come free, and W1 finds way 1 held
    released_at = cycle;
    fixes_hold_awready(1'b0);
    order_park_step("W1 again on its set", 1);
    if (order_position(order_reads, w1, first_read) >= 0 ||
        order_position(order_reads, y, first_read) >= 0 || order_commit_at(a, first) >= 0)
      tb_error($sformatf("%s: %s (sent at %0d): W1 read memory at %0d, Y at %0d, A commit at %0d",
                         what, "before A's slow read returned", a_read_at,
                         order_read_at(w1, first_read), order_read_at(y, first_read),
                         order_commit_at(a, first)));

    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    $display("%s: A read at %0d, W1 woken into way 0 at %0d, AWREADY high at %0d", what,
             a_read_at, woken_at, released_at);
    a_retired_at = fixes_retired_at(a, first);
    $display("%s: A retired at %0d, memory reads %0d cycles later for W1 and %0d for Y", what,
             a_retired_at, order_read_at(w1, first_read) - a_retired_at,
             order_read_at(y, first_read) - a_retired_at);
    order_expect_w1_y(what, w1, y, first, first_read, 1'b1);

    foreach (dirty[k])
      if (order_position(order_writes, dirty[k], first_write) < 0)
        tb_error($sformatf("%s: dirty victim %0h of core 7's read %0h never reached memory", what,
                           dirty[k], fills[k]));
    queue_watch_on = 1'b0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
    print_stats();
    final_sweep();
  endtask
