// Directed tests for rules the other tests leave open, included inside tb_top

  // Open eviction of one L2 toward one slice
  function automatic bit eviction_open(int core, int slice);
    case (core)
      0: return g_core[0].u_l2.wb_buffer[slice].valid;
      1: return g_core[1].u_l2.wb_buffer[slice].valid;
      2: return g_core[2].u_l2.wb_buffer[slice].valid;
      3: return g_core[3].u_l2.wb_buffer[slice].valid;
      4: return g_core[4].u_l2.wb_buffer[slice].valid;
      5: return g_core[5].u_l2.wb_buffer[slice].valid;
      6: return g_core[6].u_l2.wb_buffer[slice].valid;
      default: return g_core[7].u_l2.wb_buffer[slice].valid;
    endcase
  endfunction

  function automatic int snoops_held(int core);
    case (core)
      0: return g_core[0].u_l2.snp_buffer.size();
      1: return g_core[1].u_l2.snp_buffer.size();
      2: return g_core[2].u_l2.snp_buffer.size();
      3: return g_core[3].u_l2.snp_buffer.size();
      4: return g_core[4].u_l2.snp_buffer.size();
      5: return g_core[5].u_l2.snp_buffer.size();
      6: return g_core[6].u_l2.snp_buffer.size();
      default: return g_core[7].u_l2.snp_buffer.size();
    endcase
  endfunction

  // Index of the first commit of a line, transaction and agent from `first` on
  function automatic int find_commit(int first, longint line, int txn, int agent);
    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].line == line && commit_log[i].txn == txn && commit_log[i].agent == agent)
        return i;
    end
    return -1;
  endfunction

  // The credit model's counterexample of the superseded L2 rule. A holds X
  // in M and B holds Y in E. A sends ReadUnique Y and WriteBack X, D's miss
  // back-invalidates X and A answers from its writeback buffer. B stores to
  // Y, sends WriteBack Y and ReadShared X. The home grants X to B and Y to A,
  // and each WriteBack queues behind the other core's grant. Note that B's
  // WriteBack data holds both of B's data credits until the block takes it,
  // and B's answer to SnpUnique Y needs them.
  task automatic crossed_round(int round, int slice, int set, bit hold_acks, int offset);
    longint lines[$];
    longint other[$];
    longint x;
    longint y;
    longint z;
    longint start;
    longint grants_a;
    longint grants_b;
    longint grants_d;
    longint wb_hits_a;
    longint wb_hits_b;
    int a;
    int b;
    int c;
    int d;
    int first;
    int read_x;
    int writeback_x;
    int read_y;
    int writeback_y;
    string what;

    a = round % CORES;
    b = (a + 1) % CORES;
    c = (a + 2) % CORES;
    d = (a + 3) % CORES;
    for (int k = 0; k < CORES; k++) l2_cfg[k].cos = 0;
    l2_cfg[c].cos = 1;
    set_lines(slice, set, 13, lines);
    set_lines(slice, set + 1, 1, other);
    x = lines[0];
    z = lines[1];
    y = other[0];
    what = $sformatf("round %0d (%s, offset %0d) A=%0d B=%0d X=%0h Y=%0h", round,
                     hold_acks ? "CompAcks held" : "prompt CompAcks", offset, a, b, x, y);

    // A holds X in M, B holds Y in E
    push(a, make_op(OP_LOAD, x));
    push(a, make_op(OP_STORE, x));
    push(b, make_op(OP_LOAD, y));
    wait_idle();

    // C fills the rest of X's set, so X holds the oldest filter entry
    for (int k = 2; k < 13; k++) push(c, make_op(OP_LOAD, lines[k]));
    wait_idle();
    if (l2_state(a, x) != ST_M || l2_state(b, y) != ST_E) begin
      tb_error($sformatf("%s: A holds X in %0d and B holds Y in %0d before the trace", what,
                         l2_state(a, x), l2_state(b, y)));
      return;
    end

    first     = commit_log.size();
    grants_a  = l2_stat[a].grants;
    grants_b  = l2_stat[b].grants;
    grants_d  = l2_stat[d].grants;
    wb_hits_a = l2_stat[a].wb_buffer_hits;
    wb_hits_b = l2_stat[b].wb_buffer_hits;
    l2_cfg[a].hold_evictions = 1'b1;
    l2_cfg[b].hold_snoops = 1'b1;
    l2_cfg[a].hold_compacks = hold_acks;
    l2_cfg[b].hold_compacks = hold_acks;

    // A: ReadUnique Y and WriteBack X, the WriteBack kept in A for now
    push(a, make_op(OP_EVICT, x, AFTER_KEEP, 1'b1));
    push(a, make_op(OP_STORE, y));
    start = cycle;
    while (snoops_held(b) == 0) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        tb_error($sformatf("%s: no SnpUnique Y reached B", what));
        break;
      end
    end

    // D's miss back-invalidates X, and A answers from its writeback buffer
    push(d, make_op(OP_LOAD, z, AFTER_DROP));
    wait_grants(d, grants_d + 1, $sformatf("%s, D's read of Z", what));
    if (l2_stat[a].wb_buffer_hits != wb_hits_a + 1)
      tb_error($sformatf("%s: X's back-invalidation did not meet A's writeback buffer", what));

    // B: store to Y, WriteBack Y, ReadShared X
    push(b, make_op(OP_STORE, y));
    push(b, make_op(OP_EVICT, y, AFTER_KEEP, 1'b1));
    push(b, make_op(OP_LOAD, x));
    start = cycle;
    while (find_commit(first, x, `HYL_TXN_READ_SHARED, b) < 0) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        tb_error($sformatf("%s: B's ReadShared X not granted", what));
        break;
      end
    end

    // A's WriteBack X reaches the home behind B's grant of X
    wait_cycles(offset);
    l2_cfg[a].hold_evictions = 1'b0;
    wait_cycles(hold_acks ? 40 : offset);

    // B answers SnpUnique Y from its writeback buffer, with its WriteBack
    // data already sitting in the block. Both grants must then be taken
    // while both WriteBacks wait.
    l2_cfg[b].hold_snoops = 1'b0;
    wait_grants(a, grants_a + 1, $sformatf("%s, A's read of Y", what));
    wait_grants(b, grants_b + 1, $sformatf("%s, B's read of X", what));
    if (l2_state(b, x) == ST_I)
      tb_error($sformatf("%s: B did not install X", what));
    if (l2_stat[b].wb_buffer_hits != wb_hits_b + 1)
      tb_error($sformatf("%s: SnpUnique Y did not meet B's writeback buffer", what));
    if (l2_state(a, y) != ST_M)
      tb_error($sformatf("%s: A holds Y in %0d after a grant with dirty data", what,
                         l2_state(a, y)));

    // Both WriteBacks must finish once the CompAcks are in
    if (hold_acks) begin
      wait_cycles(40);
      l2_cfg[a].hold_compacks = 1'b0;
      l2_cfg[b].hold_compacks = 1'b0;
    end
    start = cycle;
    while (eviction_open(a, slice) || eviction_open(b, slice)) begin
      @(posedge clk);
      if (cycle - start > 4 * longint'(watchdog_bound())) begin
        tb_error($sformatf("%s: WbAck missing, A %0d B %0d", what, eviction_open(a, slice),
                           eviction_open(b, slice)));
        ->dump_open;
        break;
      end
    end
    wait_idle();

    // Each WriteBack is served after the grant it queued behind
    read_x      = find_commit(first, x, `HYL_TXN_READ_SHARED, b);
    writeback_x = find_commit(first, x, `HYL_TXN_WRITE_BACK, a);
    read_y      = find_commit(first, y, `HYL_TXN_READ_UNIQUE, a);
    writeback_y = find_commit(first, y, `HYL_TXN_WRITE_BACK, b);
    if (read_x < 0 || writeback_x < 0 || read_y < 0 || writeback_y < 0)
      tb_error($sformatf("%s: commits missing, ReadShared X %0d WriteBack X %0d ReadUnique Y %0d WriteBack Y %0d",
                         what, read_x, writeback_x, read_y, writeback_y));
    else if (writeback_x < read_x || writeback_y < read_y)
      tb_error($sformatf("%s: a WriteBack committed ahead of the grant it arrived behind", what));
    if (l2_state(a, y) != ST_M || l2_state(b, x) != ST_E || l2_state(a, x) != ST_I ||
        l2_state(b, y) != ST_I)
      tb_error($sformatf("%s: final states A X=%0d Y=%0d, B X=%0d Y=%0d", what, l2_state(a, x),
                         l2_state(a, y), l2_state(b, x), l2_state(b, y)));

    // Third readers of both lines
    push(c, make_op(OP_LOAD, x, AFTER_DROP));
    push(d, make_op(OP_LOAD, y, AFTER_DROP));
    wait_idle();
  endtask

  task automatic t_crossed_evictions();
    int set;
    int round;
    for (int k = 0; k < CORES; k++) begin
      l2_cfg[k].snp_depth  = 1;
      l2_cfg[k].drsp_depth = 1;
      l2_cfg[k].ddat_depth = 2;
    end
    start_test();
    apb_write(REG_COS_MASK, 32'h0001);
    apb_write(REG_COS_MASK + 4, 32'hFFFE);
    set = 2 * $urandom_range(((1 << `HYL_SET_W) - 40) / 2);
    round = 0;
    for (int hold_acks = 1; hold_acks >= 0; hold_acks--) begin
      for (int offset = 0; offset < 8; offset++) begin
        crossed_round(round, round % 8, set + 2 * round, hold_acks, 3 * offset);
        round++;
      end
    end
    print_stats();
    final_sweep();
  endtask

  // I/O access to lines with an uncorrectable error

  bit         read_watch;
  bit [1:0]   read_resp[$];
  bit [255:0] read_data[$];

  always @(posedge clk) begin
    if (!rst && read_watch && io_rvalid && io_rready) begin
      read_resp.push_back(io_rresp);
      read_data.push_back(io_rdata);
    end
  end

  // One INCR read burst, every beat of `bad` answered SLVERR with zero data
  // and every other beat OKAY
  task automatic read_around(longint address, int len, int size, longint bad, string what);
    longint beat_address;
    longint line;
    read_resp.delete();
    read_data.delete();
    read_watch = 1'b1;
    u_io.read(1, address, len, size);
    wait_io(what);
    read_watch = 1'b0;
    if (read_resp.size() != len + 1) begin
      tb_error($sformatf("%s: %0d R beats for a %0d-beat read", what, read_resp.size(), len + 1));
      return;
    end
    for (int n = 0; n <= len; n++) begin
      beat_address = (n == 0) ? address : ((address >> size) << size) + longint'(n) * (1 << size);
      line = beat_address >> 6;
      if (line == bad && (read_resp[n] != 2'b10 || read_data[n] != '0))
        tb_error($sformatf("%s: beat %0d of failed line %0h has RRESP %0d data %0h", what, n,
                           line, read_resp[n], read_data[n]));
      if (line != bad && read_resp[n] != 2'b00)
        tb_error($sformatf("%s: beat %0d of line %0h has RRESP %0d", what, n, line,
                           read_resp[n]));
    end
  endtask

  task automatic io_ecc_round(int round, int set);
    longint line;
    longint lines[$];
    io_burst_t burst;
    bit [31:0] count;
    bit [31:0] log_value;
    longint uncorrectable;
    longint corrected;
    longint cancelled;
    longint errors_before;
    int slice;
    int beat;
    int bit_index;
    string what;

    slice = round % 8;
    beat  = round % 2;
    line  = make_line(slice, set, (longint'(3) << 24) | (longint'(round) << 14) | 5);
    lines = '{line - 1, line, line + 1};
    foreach (lines[k]) remember(lines[k]);
    what = $sformatf("round %0d line %0h (slice %0d set %0h, error in beat %0d, %s)", round, line,
                     slice, set, beat, round % 4 < 2 ? "clean" : "dirty");

    // The three lines sit in the LLC with no holder, clean or dirty
    foreach (lines[k]) begin
      if (round % 4 < 2) push(0, make_op(OP_LOAD, lines[k], AFTER_EVICT));
      else push(0, make_op(OP_STORE, lines[k], AFTER_EVICT));
    end
    wait_idle();

    apb_read(REG_ECC_COUNT + 12'(8 * slice), count);
    corrected     = count[15:0];
    uncorrectable = count[31:16];
    apb_write(REG_ECC_LOG + 12'(8 * slice), ECC_LOG_VALID);
    apb_write(REG_IRQ_STATUS, IRQ_ECC_UNCORR);

    bit_index = $urandom_range(3) * 64 + $urandom_range(62);
    flip_all_ways(line, beat, bit_index);
    flip_all_ways(line, beat, bit_index + 1);

    // Reads: the failed line alone answers SLVERR, in either half
    u_io.errors_allowed = 1'b1;
    read_around(addr_of(line), 3, 5, line, $sformatf("%s, failed line first", what));
    read_around(addr_of(line - 1), 3, 5, line, $sformatf("%s, failed line second", what));
    if (beat == 1)
      read_around(addr_of(line) - 32, 7, 3, line, $sformatf("%s, clean lower half", what));
    else
      read_around(addr_of(line, 32), 7, 3, line, $sformatf("%s, clean upper half", what));
    uncorrectable += 3;
    u_io.errors_allowed = 1'b0;

    // A partial write of the clean half is cancelled and leaves the line alone
    cancelled = u_io.cancelled_writes;
    burst = u_io.make_burst(1'b1, 2, addr_of(line, beat == 1 ? 0 : 32), 0, 5);
    burst.strb[0] = 32'h0000_FFFF;
    burst.expect_error = 1'b1;
    u_io.push(burst);
    wait_io($sformatf("%s, partial write", what));
    if (u_io.cancelled_writes != cancelled + 1)
      tb_error($sformatf("%s: partial write of a line with an uncorrectable error not cancelled",
                         what));
    uncorrectable++;
    u_io.errors_allowed = 1'b1;
    read_around(addr_of(line), 1, 5, line, $sformatf("%s, after the cancelled write", what));
    u_io.errors_allowed = 1'b0;
    uncorrectable++;

    // A full write reads nothing, commits, and mends the line
    u_io.write(2, addr_of(line), 1, 5);
    wait_io($sformatf("%s, full write", what));
    if (u_io.cancelled_writes != cancelled + 1)
      tb_error($sformatf("%s: full-line write cancelled", what));
    read_around(addr_of(line), 1, 5, -1, $sformatf("%s, after the full write", what));
    errors_before = l2_stat[1].err_grants;
    push(1, make_op(OP_LOAD, line, AFTER_DROP));
    wait_idle();
    if (l2_stat[1].err_grants != errors_before)
      tb_error($sformatf("%s: core read after the full write carried err", what));

    // Registers: each read of the line from the LLC counts its failed beat once
    apb_expect(REG_ECC_COUNT + 12'(8 * slice),
               32'(uncorrectable << 16 | corrected),
               $sformatf("%s: ECC_COUNT", what));
    apb_read(REG_ECC_LOG + 12'(8 * slice), log_value);
    if (!log_value[31] || log_value[17:16] != set[1:0] || log_value[12:5] != set[9:2] ||
        log_value[0] != beat[0] || log_value[30:18] != 0 || log_value[15:13] != 0)
      tb_error($sformatf("%s: ECC_LOG[%0d] = %0h", what, slice, log_value));
    apb_expect(REG_IRQ_STATUS, IRQ_ECC_UNCORR, $sformatf("%s: IRQ_STATUS", what), IRQ_ECC_UNCORR);
  endtask

  task automatic t_io_ecc_uncorr();
    int set;
    start_test();
    set = 4 + 8 * $urandom_range(((1 << `HYL_SET_W) - 200) / 8);
    for (int round = 0; round < 16; round++) io_ecc_round(round, set + 8 * round);
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // Maintenance that writes a line with an uncorrectable error to memory
  task automatic maint_ecc_round(int round, int set);
    longint line;
    longint lines[$];
    longint writes_before;
    bit [511:0] flipped;
    bit [511:0] seen;
    bit [31:0] count;
    bit [31:0] log_value;
    bit [31:0] status;
    longint uncorrectable;
    longint corrected;
    int slice;
    int beat;
    int bit_index;
    bit flush;
    string what;

    slice = round % 8;
    flush = round % 2;
    beat  = (round / 2) % 2;
    line  = make_line(slice, set, (longint'(5) << 24) | (longint'(round) << 14) | 9);
    lines = '{line};
    remember(line);
    what = $sformatf("round %0d one-line %s of line %0h (slice %0d set %0h, error in beat %0d)",
                     round, flush ? "flush" : "clean", line, slice, set, beat);

    // Dirty in the LLC with no holder
    push(round % CORES, make_op(OP_STORE, line, AFTER_EVICT));
    wait_idle();

    apb_read(REG_ECC_COUNT + 12'(8 * slice), count);
    corrected     = count[15:0];
    uncorrectable = count[31:16];
    apb_write(REG_ECC_LOG + 12'(8 * slice), ECC_LOG_VALID);
    apb_write(REG_IRQ_STATUS, IRQ_ECC_UNCORR);

    bit_index = $urandom_range(3) * 64 + $urandom_range(62);
    flip_all_ways(line, beat, bit_index);
    flip_all_ways(line, beat, bit_index + 1);
    flipped = '0;
    flipped[beat * 256 + bit_index]     = 1'b1;
    flipped[beat * 256 + bit_index + 1] = 1'b1;

    writes_before = memory_writes();
    maint_run(maint_range(flush, line, line), 2, status);

    // The line goes to memory as it was read, flipped bits and all
    if (memory_writes() - writes_before != 1)
      tb_error($sformatf("%s: %0d memory writes", what, memory_writes() - writes_before));
    seen = memory_line(line);
    if (hyl_ref_memory_check(line, seen ^ flipped, cycle) != 0)
      tb_error($sformatf("%s: memory holds %0h, not the line as read from the LLC", what, seen));
    apb_expect(REG_ECC_COUNT + 12'(8 * slice), 32'((uncorrectable + 1) << 16 | corrected),
               $sformatf("%s: ECC_COUNT", what));
    apb_read(REG_ECC_LOG + 12'(8 * slice), log_value);
    if (!log_value[31] || log_value[17:16] != set[1:0] || log_value[12:5] != set[9:2] ||
        log_value[0] != beat[0] || log_value[30:18] != 0 || log_value[15:13] != 0)
      tb_error($sformatf("%s: ECC_LOG[%0d] = %0h", what, slice, log_value));
    apb_expect(REG_IRQ_STATUS, IRQ_ECC_UNCORR, $sformatf("%s: IRQ_STATUS", what), IRQ_ECC_UNCORR);
    apb_write(REG_IRQ_STATUS, IRQ_ECC_UNCORR);

    // The model still holds the data before the flip, so a full write
    // replaces the line before anyone reads it again
    u_io.write(0, addr_of(line), 1, 5);
    wait_io($sformatf("%s, full write", what));
    push((round + 1) % CORES, make_op(OP_LOAD, line, AFTER_DROP));
    wait_idle();
  endtask

  task automatic t_maint_ecc_uncorr();
    int set;
    start_test();
    set = 8 * $urandom_range(((1 << `HYL_SET_W) - 100) / 8);
    for (int round = 0; round < 8; round++) maint_ecc_round(round, set + 8 * round);
    print_stats();
    final_sweep();
  endtask

  // Event counters and the two DONE clears over one operation on lines held every way
  task automatic maint_events_round(bit flush, bit range);
    longint lines[$];
    longint extra[$];
    longint counts[8];
    longint snoops;
    longint reads;
    longint writes;
    maint_op_t op;
    bit [31:0] status;
    string what;

    maint_lines(24, lines);
    maint_hold(lines, extra);
    if (range) op = maint_range(flush, lines[0], lines[$]);
    else op = maint_set_way(flush, int'(lines[0][`HYL_SET_W-1:0]), int'(lines[$][`HYL_SET_W-1:0]));
    what = maint_name(op);

    for (int e = 0; e < 8; e++) apb_write(REG_EVT_COUNT + 12'(4 * e), 0);
    snoops = sum_stat("snoops");
    reads  = memory_reads();
    writes = memory_writes();
    maint_start(op);
    do begin
      apb_read(REG_MAINT_STATUS, status);
      if (cycle - maint_start_cycle > maint_bound(op, 2 * (lines.size() + extra.size())) + 16) begin
        tb_error($sformatf("%s not done within its walk bound", what));
        ->dump_open;
        return;
      end
    end while (!(status & MAINT_DONE));
    ref_check(hyl_ref_maint_done(cycle));
    if (status != MAINT_DONE) tb_error($sformatf("%s: MAINT_STATUS %0h at DONE", what, status));

    // DONE and IRQ_STATUS.MAINT_DONE clear separately
    if (flush) begin
      apb_write(REG_MAINT_STATUS, MAINT_DONE);
      apb_expect(REG_MAINT_STATUS, 0, $sformatf("%s: MAINT_STATUS after clearing DONE", what));
      apb_expect(REG_IRQ_STATUS, IRQ_MAINT_DONE,
                 $sformatf("%s: IRQ_STATUS after clearing DONE", what), IRQ_MAINT_DONE);
      apb_write(REG_IRQ_STATUS, IRQ_MAINT_DONE);
    end else begin
      apb_write(REG_IRQ_STATUS, IRQ_MAINT_DONE);
      apb_expect(REG_IRQ_STATUS, 0, $sformatf("%s: IRQ_STATUS after clearing MAINT_DONE", what),
                 IRQ_MAINT_DONE);
      apb_expect(REG_MAINT_STATUS, MAINT_DONE,
                 $sformatf("%s: MAINT_STATUS after clearing IRQ_STATUS.MAINT_DONE", what));
      apb_write(REG_MAINT_STATUS, MAINT_DONE);
    end
    apb_expect(REG_MAINT_STATUS, 0, $sformatf("%s: MAINT_STATUS after both clears", what));
    apb_expect(REG_IRQ_STATUS, 0, $sformatf("%s: IRQ_STATUS after both clears", what),
               IRQ_MAINT_DONE);
    for (int e = 0; e < 8; e++) read_event(e, counts[e]);

    if (counts[EVT_READ_HIT] != 0 || counts[EVT_READ_MISS] != 0)
      tb_error($sformatf("%s: READ_HIT %0d and READ_MISS %0d", what, counts[EVT_READ_HIT],
                         counts[EVT_READ_MISS]));
    if (counts[EVT_SNOOP] != sum_stat("snoops") - snoops)
      tb_error($sformatf("%s: SNOOP counted %0d of %0d snoops", what, counts[EVT_SNOOP],
                         sum_stat("snoops") - snoops));
    if (counts[EVT_MEM_WRITE] != memory_writes() - writes)
      tb_error($sformatf("%s: MEM_WRITE counted %0d of %0d memory writes", what,
                         counts[EVT_MEM_WRITE], memory_writes() - writes));
    if (counts[EVT_MEM_READ] != memory_reads() - reads)
      tb_error($sformatf("%s: MEM_READ counted %0d of %0d memory reads", what,
                         counts[EVT_MEM_READ], memory_reads() - reads));
    if (counts[EVT_WRITE_BACK] != 0 || counts[EVT_ECC_CORRECTED] != 0)
      tb_error($sformatf("%s: WRITE_BACK %0d and ECC_CORRECTED %0d without WriteBacks or errors",
                         what, counts[EVT_WRITE_BACK], counts[EVT_ECC_CORRECTED]));
    if (sum_stat("snoops") == snoops || memory_writes() == writes)
      tb_error($sformatf("%s: %0d snoops and %0d memory writes, nothing to count", what,
                         sum_stat("snoops") - snoops, memory_writes() - writes));
    $display("%s: %0d snoops, %0d memory writes", what, counts[EVT_SNOOP], counts[EVT_MEM_WRITE]);
    check_memory(lines, what);
  endtask

  task automatic t_maint_events();
    start_test();
    for (int round = 0; round < 4; round++) maint_events_round(round % 2, round / 2);
    print_stats();
    final_sweep();
  endtask
