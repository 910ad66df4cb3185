// Maintenance, Upgrade and filter-victim waits, included inside tb_top

  localparam int CORNER_MAINT_ROUNDS = 8;
  localparam int CORNER_UPGRADE_ROUNDS = 9;
  localparam int CORNER_UPGRADE_LINES = 12;
  localparam int CORNER_FILTER_ROUNDS = 6;
  localparam int CORNER_FILLERS = 12;
  localparam int CORNER_SNOOP_PLACES = 4;

  longint corner_maint_behind_core [2];
  longint corner_maint_behind_maint;
  longint corner_core_behind_maint;
  longint corner_parks;

  // Every snoop on the core ports

  typedef struct {
    longint cycle;
    int     core;
    longint line;
  } corner_snoop_t;

  corner_snoop_t corner_snoops [$];

  always @(posedge clk) begin
    if (!rst) begin
      for (int c = 0; c < CORES; c++) begin
        bit [`HYL_SNP_W-1:0] snoop;
        corner_snoop_t record;
        snoop = core_snp_flit[c*`HYL_SNP_W+:`HYL_SNP_W];
        if (core_snp_valid[c]) begin
          record.cycle = cycle;
          record.core  = c;
          record.line  = longint'(snoop[`HYL_SNP_LINE]);
          corner_snoops.push_back(record);
        end
      end
    end
  end

  function automatic longint corner_snoop_at(int core, longint line, int first);
    for (int i = first; i < corner_snoops.size(); i++)
      if (corner_snoops[i].core == core && corner_snoops[i].line == line) return corner_snoops[i].cycle;
    return -1;
  endfunction

  task automatic corner_park_count(output longint value);
    read_event(EVT_PARK, value);
  endtask

  function automatic void corner_hold_snoops(int first_core, int count, bit hold);
    for (int c = first_core; c < first_core + count; c++) l2_cfg[c].hold_snoops = hold;
  endfunction

  // Meetings on the given lines since a point of the commit log. A
  // transaction waited behind another when it arrived after it and before
  // that one committed.
  function automatic void corner_count_meetings(longint lines[$], int first, bit range);
    for (int i = first; i < commit_log.size(); i++) begin
      if (!line_in(commit_log[i].line, lines, 0)) continue;
      for (int j = first; j < commit_log.size(); j++) begin
        if (j == i || commit_log[j].line != commit_log[i].line) continue;
        if (commit_log[j].alloc_cycle >= commit_log[i].alloc_cycle ||
            commit_log[j].cycle <= commit_log[i].alloc_cycle)
          continue;
        if (commit_log[i].agent == `HYL_MAINT_AGENT) begin
          if (commit_log[j].agent == `HYL_MAINT_AGENT) corner_maint_behind_maint++;
          else corner_maint_behind_core[range]++;
        end else if (commit_log[j].agent == `HYL_MAINT_AGENT) begin
          corner_core_behind_maint++;
        end
      end
    end
  endfunction

  // Maintenance behind open transactions

  // Sixteen hot lines, either consecutive (a range walked by address) or two
  // per slice in one set (a set-and-way walk of that set). Every fourth line
  // is shared and upgraded, held M and written back or read unique, held E
  // and read unique by another core, or missed to slow memory. One core sits
  // on its snoops and two hold their CompAcks, so the walk meets open entries.
  // Cores 6 and 7 then read the lines and run random traffic on them until
  // the walk is done.
  task automatic corner_maint_round(int round, bit flush, bit range, int offset);
    longint lines[$];
    longint pair[$];
    maint_op_t op;
    longint elapsed;
    longint bound;
    int first;
    int set;
    int holder;

    if (range) begin
      maint_lines(16, lines);
      op = maint_range(flush, lines[0], lines[$]);
    end else begin
      set = $urandom_range(MAINT_SETS - 1);
      lines.delete();
      for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
        set_lines(s, set, 2, pair);
        lines.push_back(pair[0]);
        lines.push_back(pair[1]);
      end
      op = maint_set_way(flush, set, set);
    end

    // Holders
    foreach (lines[k]) begin
      int owner;
      owner = (k + round) % 6;
      case (k % 4)
        0: begin
          push(owner, make_op(OP_LOAD, lines[k]));
          push((owner + 3) % 6, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 30));
          push((owner + 3) % 6, make_op(OP_LOAD, lines[k]));
        end
        1: push(owner, make_op(OP_STORE, lines[k]));
        2: push(owner, make_op(OP_LOAD, lines[k]));
        default: ;
      endcase
    end
    wait_idle();

    // Race
    set_memory(0, 300, 400, 100, 0, 0);
    holder = round % 6;
    first  = commit_log.size();
    l2_cfg[holder].hold_snoops = 1'b1;
    l2_cfg[6].hold_compacks = round[0];
    l2_cfg[7].hold_compacks = !round[0];
    foreach (lines[k]) begin
      int owner;
      owner = (k + round) % 6;
      case (k % 4)
        0: push(owner, make_op(OP_STORE, lines[k]));
        1: if (round[1]) push(owner, make_op(OP_EVICT, lines[k]));
           else push(6, make_op(OP_STORE, lines[k]));
        2: push(7, make_op(OP_STORE, lines[k]));
        default: push(6 + k % 2, make_op(OP_LOAD, lines[k]));
      endcase
    end
    wait_cycles(offset);
    fork
      maint_run_bounded(op, elapsed, bound);
      begin
        // Reads that arrive behind the walk's transactions
        wait_cycles(40);
        foreach (lines[k]) if (k % 4 != 3) push(k % 4 == 2 ? 6 : 7, make_op(OP_LOAD, lines[k]));
        for (int c = 6; c < 8; c++) begin
          l2_hot[c] = lines;
          l2_cfg[c].random_on = 1'b1;
        end
        wait_cycles(260);
        l2_cfg[holder].hold_snoops = 1'b0;
        l2_cfg[6].hold_compacks = 1'b0;
        l2_cfg[7].hold_compacks = 1'b0;
      end
    join
    l2_cfg[6].random_on = 1'b0;
    l2_cfg[7].random_on = 1'b0;
    wait_idle();
    corner_count_meetings(lines, first, range);
    $display("round %0d %s, start %0d cycles after the requests: done in %0d cycles, bound %0d",
             round, maint_name(op), offset, elapsed, bound);
    set_memory(0, 10, 80, 70, 0, 0);
  endtask

  task automatic t_corner_maint_wait();
    corner_maint_behind_core  = '{0, 0};
    corner_maint_behind_maint = 0;
    corner_core_behind_maint  = 0;
    start_test();
    queue_watch_begin();
    for (int round = 0; round < CORNER_MAINT_ROUNDS; round++)
      corner_maint_round(round, round[0], round[2], 8 * (round % 4) + $urandom_range(7));
    queue_watch_on = 1'b0;
    $display("COVER maint_behind_core range=%0d set_way=%0d maint_behind_maint=%0d core_behind_maint=%0d",
             corner_maint_behind_core[1], corner_maint_behind_core[0], corner_maint_behind_maint,
             corner_core_behind_maint);
    if (corner_maint_behind_core[1] == 0)
      tb_error("no maintenance transaction of a range arrived behind an open core transaction");
    if (corner_core_behind_maint == 0)
      tb_error("no core request arrived behind an open maintenance transaction");
    print_stats();
    final_sweep();
  endtask

  // Upgrades that wait

  // Twelve lines of one set shared by cores 1 (S) and 2 (F) fill a filter
  // set, and the first of them sits alone in the LLC way of class 1. Core 2
  // takes one snoop at a time and sits on it, so the slice's snoop queue
  // fills and most of core 1's Upgrades park. Core 3's miss of a thirteenth
  // line, with class 1, back-invalidates a victim among them (the filter
  // victim, or the LLC way's line in the inclusive build). The miss comes
  // after the Upgrades, before them while its memory read is slow and the
  // LLC copy of the first line is replaced, or before them while core 1 sits
  // on the victim's SnpInv, so that the victim's Upgrade waits and its copy
  // is invalidated meanwhile.
  typedef enum int {
    UPGRADE_QUEUE,
    UPGRADE_REPLACED,
    UPGRADE_INVALIDATED,
    UPGRADE_KINDS
  } upgrade_e;

  task automatic corner_upgrade_round(int round, upgrade_e kind, int slice, int set);
    longint lines[$];
    longint comps;
    longint data;
    longint grants;
    longint parks_before;
    longint parks_after;
    int first;
    int snooped;
    int upgrades;
    int previous;

    set_lines(slice, set, CORNER_UPGRADE_LINES + 1, lines);
    order_mask(0, 16'hFFFE);
    order_mask(1, 16'h0001);
    l2_cfg[1].cos = 1;
    l2_cfg[2].cos = 1;
    push(1, make_op(OP_LOAD, lines[0]));
    push(1, make_op(OP_WAIT_IDLE));
    push(2, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 40));
    push(2, make_op(OP_LOAD, lines[0]));
    wait_idle();
    l2_cfg[1].cos = 0;
    l2_cfg[2].cos = 0;
    for (int k = 1; k < CORNER_UPGRADE_LINES; k++) begin
      push(1, make_op(OP_LOAD, lines[k]));
      push(2, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 40));
      push(2, make_op(OP_LOAD, lines[k]));
    end
    wait_idle();

    comps  = l2_stat[1].comps;
    data   = l2_stat[1].upgrade_data;
    grants = l2_stat[1].grants;
    corner_park_count(parks_before);
    first = commit_log.size();
    snooped = corner_snoops.size();
    l2_cfg[2].hold_snoops = 1'b1;
    l2_cfg[3].cos = 1;
    case (kind)
      UPGRADE_QUEUE: begin
        for (int k = 0; k < CORNER_UPGRADE_LINES; k++) push(1, make_op(OP_STORE, lines[k]));
        push(3, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 4 * round + $urandom_range(40)));
        push(3, make_op(OP_LOAD, lines[CORNER_UPGRADE_LINES]));
      end
      UPGRADE_REPLACED: begin
        set_memory(400, 400, 400, 100, 0, 0);
        push(3, make_op(OP_LOAD, lines[CORNER_UPGRADE_LINES]));
        push(1, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 3 * round));
        for (int k = 0; k < CORNER_UPGRADE_LINES; k++) push(1, make_op(OP_STORE, lines[k]));
      end
      default: begin
        longint start;
        l2_cfg[1].hold_snoops = 1'b1;
        push(3, make_op(OP_LOAD, lines[CORNER_UPGRADE_LINES]));
        start = cycle;
        while (g_core[1].u_l2.snp_buffer.size() == 0 && cycle - start < 1000) @(posedge clk);
        if (g_core[1].u_l2.snp_buffer.size() == 0)
          tb_error($sformatf("round %0d: core 1 got no SnpInv for the victim", round));
        wait_cycles($urandom_range(8));
        for (int k = 0; k < CORNER_UPGRADE_LINES; k++) push(1, make_op(OP_STORE, lines[k]));
        wait_cycles(100 + $urandom_range(100));
        l2_cfg[1].hold_snoops = 1'b0;
      end
    endcase
    wait_cycles(500);
    corner_park_count(parks_after);
    l2_cfg[2].hold_snoops = 1'b0;
    wait_idle();
    set_memory(0, 10, 80, 70, 0, 0);
    l2_cfg[3].cos = 0;

    upgrades = 0;
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].txn == `HYL_TXN_UPGRADE && commit_log[i].agent == 1) upgrades++;
    comps = l2_stat[1].comps - comps;
    data  = l2_stat[1].upgrade_data - data;
    $display("round %0d (%s): %0d Upgrades, %0d Comps, %0d answered with data, %0d parks while core 2 held its snoop",
             round, kind.name(), upgrades, comps, data, parks_after - parks_before);
    if (l2_stat[1].grants - grants != CORNER_UPGRADE_LINES)
      tb_error($sformatf("round %0d: core 1 got %0d grants for %0d stores", round,
                         l2_stat[1].grants - grants, CORNER_UPGRADE_LINES));

    // Core 2's one snoop credit and the four places of the snoop queue let
    // five jobs through, so the other Upgrades must park
    if (kind != UPGRADE_REPLACED &&
        parks_after - parks_before < CORNER_UPGRADE_LINES - 1 - CORNER_SNOOP_PLACES)
      tb_error($sformatf("round %0d: only %0d parks with %0d Upgrades behind a full snoop queue",
                         round, parks_after - parks_before, CORNER_UPGRADE_LINES));
    if (kind != UPGRADE_REPLACED && comps < CORNER_UPGRADE_LINES - 1 - CORNER_SNOOP_PLACES - 1)
      tb_error($sformatf("round %0d: %0d Comps, expected the parked Upgrades of held copies to get Comp",
                         round, comps));

    // Upgrades past the first six parked for a snoop queue place in the order
    // they arrived, so their SnpInvs to core 2 leave in that order. Lines that
    // core 1 was snooped for are left out, as their requests changed.
    previous = -1;
    for (int k = CORNER_SNOOP_PLACES + 2; kind != UPGRADE_REPLACED && k < CORNER_UPGRADE_LINES; k++) begin
      if (corner_snoop_at(1, lines[k], snooped) >= 0) continue;
      if (previous >= 0 &&
          corner_snoop_at(2, lines[k], snooped) < corner_snoop_at(2, lines[previous], snooped))
        tb_error($sformatf("round %0d: SnpInv for Upgrade %0d left at cycle %0d, before Upgrade %0d's at %0d",
                           round, k, corner_snoop_at(2, lines[k], snooped), previous,
                           corner_snoop_at(2, lines[previous], snooped)));
      previous = k;
    end

    // The victim's Upgrade waited behind the back-invalidation, which took
    // core 1's copy, so it must be answered with data
    if (kind == UPGRADE_INVALIDATED && data == 0)
      tb_error($sformatf("round %0d: no Upgrade was answered with data after its copy was invalidated",
                         round));
    corner_parks += parks_after - parks_before;
    order_mask(0, 16'hFFFF);
    order_mask(1, 16'hFFFF);
  endtask

  task automatic t_corner_upgrade_wait();
    int slice;
    int set;
    // Core 1 needs a response slot and two data beats for every Upgrade it keeps open
    l2_cfg[1].drsp_depth = 16;
    l2_cfg[1].ddat_depth = 32;
    l2_cfg[2].snp_depth = 1;
    corner_parks = 0;
    start_test();
    queue_watch_begin();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - CORNER_UPGRADE_ROUNDS);
    for (int round = 0; round < CORNER_UPGRADE_ROUNDS; round++)
      corner_upgrade_round(round, upgrade_e'(round % int'(UPGRADE_KINDS)), (slice + round / 3) % 8,
                           set + round);
    queue_watch_on = 1'b0;
    print_stats();
    $display("COVER upgrade_comp=%0d upgrade_data=%0d snoops_on_pinned=%0d parks=%0d",
             l2_stat[1].comps, l2_stat[1].upgrade_data, sum_stat("snoops_on_pinned"), corner_parks);
    if (sum_stat("snoops_on_pinned") == 0) tb_error("no snoop met an Upgrade in flight");
    if (l2_stat[1].comps == 0) tb_error("no Upgrade was answered with Comp");
    final_sweep();
  endtask

  // Misses that wait after taking a way, behind a full filter set

  // Twelve filler lines of one set are held M by cores 4 to 7, three each,
  // which take one snoop at a time and sit on it. Cores 0 to 3 then miss new
  // lines of the set with class 1, sent 30 cycles apart. With a mask of one
  // way each miss parks on the set in turn and holds the way until it
  // retires, so the misses must commit in the order they were sent. With two
  // ways or every way the misses take their ways and then wait for the
  // victims' snoops, snoop queue places and writeback buffer entries.
  task automatic corner_filter_round(int round, int slice, int set, bit [15:0] mask, int misses);
    longint fillers[$];
    longint lines[$];
    longint expected[$];
    longint seen[$];
    string  labels[$];
    longint parks_before;
    longint parks_after;
    int first;

    set_lines(slice, set, CORNER_FILLERS + misses, lines);
    for (int k = 0; k < CORNER_FILLERS; k++) begin
      fillers.push_back(lines[k]);
      push(4 + k % 4, make_op(OP_STORE, lines[k]));
    end
    wait_idle();
    for (int k = 0; k < CORNER_FILLERS; k++) void'(lines.pop_front());

    order_mask(1, mask);
    for (int c = 0; c < 4; c++) l2_cfg[c].cos = 1;
    corner_hold_snoops(4, 4, 1'b1);
    corner_park_count(parks_before);
    first = commit_log.size();
    foreach (lines[k]) begin
      push(k % 4, make_op(OP_LOAD, lines[k]));
      labels.push_back($sformatf("W%0d", k));
      wait_cycles(30);
    end
    wait_cycles(200);
    corner_park_count(parks_after);
    corner_hold_snoops(4, 4, 1'b0);
    wait_idle();
    for (int c = 0; c < 4; c++) l2_cfg[c].cos = 0;
    order_mask(1, 16'hFFFF);

    $display("round %0d: mask %04h, %0d misses, %0d parks while the holders sat on their snoops",
             round, mask, misses, parks_after - parks_before);
    corner_parks += parks_after - parks_before;
    if ($countones(mask) == 1) begin
      if (parks_after - parks_before < misses - 1)
        tb_error($sformatf("round %0d: %0d parks, expected one for each of the %0d misses behind the first",
                           round, parks_after - parks_before, misses - 1));
      expected = lines;
      order_committed(lines, first, seen);
      order_expect($sformatf("round %0d commits of the one-way set", round), expected, seen, lines,
                   labels);
    end

    // With every way allowed, a miss that finds an empty way needs no victim.
    // The others each send one snoop to one holder, so four held snoops and
    // the four places of the snoop queue let eight through and the rest park.
    if (mask == 16'hFFFF &&
        parks_after - parks_before < misses - 2 * CORNER_SNOOP_PLACES - (INCLUSIVE ? WAYS - CORNER_FILLERS : 0))
      tb_error($sformatf("round %0d: %0d parks, expected at least %0d behind the held victims",
                         round, parks_after - parks_before,
                         misses - 2 * CORNER_SNOOP_PLACES - (INCLUSIVE ? WAYS - CORNER_FILLERS : 0)));

    // Every core lets go of its lines before the next round
    for (int c = 0; c < 4; c++) begin
      push(c, make_op(OP_FLUSH, 0, AFTER_KEEP, 1'b1));
      push(c + 4, make_op(OP_FLUSH, 0, AFTER_KEEP, 1'b1));
    end
    wait_idle();
  endtask

  task automatic t_corner_filter_wait();
    int slice;
    int set;
    for (int c = 4; c < 8; c++) l2_cfg[c].snp_depth = 1;
    corner_parks = 0;
    set_memory(0, 100, 200, 100, 0, 0);
    start_test();
    queue_watch_begin();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 2 * CORNER_FILTER_ROUNDS);
    for (int round = 0; round < CORNER_FILTER_ROUNDS; round++) begin
      bit [15:0] mask;
      int misses;
      case (round % 3)
        0: begin mask = 16'h0001 << $urandom_range(15); misses = 6; end
        1: begin mask = 16'h0003 << 2 * $urandom_range(7); misses = 8; end
        default: begin mask = 16'hFFFF; misses = 14; end
      endcase
      corner_filter_round(round, (slice + round) % 8, set + 2 * round, mask, misses);
    end
    queue_watch_on = 1'b0;
    print_stats();
    $display("COVER filter_parks=%0d", corner_parks);
    if (corner_parks == 0) tb_error("no miss parked behind the full set");
    final_sweep();
  endtask
