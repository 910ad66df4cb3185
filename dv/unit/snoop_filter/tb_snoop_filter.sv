// Unit test of hyl_snoop_filter against a reference model of its entries and NRU choice
`include "hyl_defs.vh"

module tb_snoop_filter;

  localparam int SET_W = `HYL_SET_W;
  localparam int SETS = 1 << SET_W;
  localparam int ROWS = SETS / 4;
  localparam int WAYS = 12;
  localparam int WAY_W = 4;
  localparam int TAG_W = `HYL_TAG_BITS(SET_W);
  localparam int CORES = `HYL_NUM_CORES;
  localparam int CORE_W = `HYL_CORE_W;
  localparam int HOT_SETS = 8;
  localparam int HOT_TAGS = 18;
  localparam int HOT_CYCLES = 30000;
  localparam int WIDE_CYCLES = 15000;
  localparam int WATCHDOG_CYCLES = 150000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Device under test
  logic init_done;
  logic lookup_valid;
  logic [SET_W-1:0] lookup_set;
  logic [TAG_W-1:0] lookup_tag;
  logic [WAYS-1:0] lookup_locked;
  logic hit;
  logic [WAY_W-1:0] hit_way;
  logic hit_locked;
  logic [CORES-1:0] hit_vector;
  logic hit_excl;
  logic [CORE_W-1:0] hit_fwd;
  logic free_found;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic write_entry;
  logic write_touch;
  logic write_reread;
  logic [SET_W-1:0] write_set;
  logic [WAY_W-1:0] write_way;
  logic [TAG_W-1:0] write_tag;
  logic [CORES-1:0] write_vector;
  logic write_excl;
  logic [CORE_W-1:0] write_fwd;
  logic [TAG_W-1:0] reread_tag;
  logic [CORES-1:0] reread_vector;
  logic reread_excl;

  hyl_snoop_filter #(
      .SET_W(SET_W),
      .WAYS (WAYS),
      .WAY_W(WAY_W)
  ) u_filter (
      .clk          (clk),
      .rst          (rst),
      .init_done    (init_done),
      .lookup_valid (lookup_valid),
      .lookup_set   (lookup_set),
      .lookup_tag   (lookup_tag),
      .lookup_locked(lookup_locked),
      .hit          (hit),
      .hit_way      (hit_way),
      .hit_locked   (hit_locked),
      .hit_vector   (hit_vector),
      .hit_excl     (hit_excl),
      .hit_fwd      (hit_fwd),
      .free_found   (free_found),
      .victim_found (victim_found),
      .victim_way   (victim_way),
      .write_entry  (write_entry),
      .write_touch  (write_touch),
      .write_reread (write_reread),
      .write_set    (write_set),
      .write_way    (write_way),
      .write_tag    (write_tag),
      .write_vector (write_vector),
      .write_excl   (write_excl),
      .write_fwd    (write_fwd),
      .reread_tag   (reread_tag),
      .reread_vector(reread_vector),
      .reread_excl  (reread_excl)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference model

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [CORES-1:0]  vector;
    logic              excl;
    logic [CORE_W-1:0] fwd;
  } entry_t;

  entry_t model_entry[SETS][WAYS];
  logic [WAYS-1:0] model_nru[SETS];

  // A pass and the results the model expects for it
  typedef struct {
    bit valid;
    int set;
    logic [TAG_W-1:0] tag;
    logic [WAYS-1:0] locked;
    bit hit;
    int hit_way;
    bit hit_locked;
    entry_t hit_entry;
    bit free_found;
    bit victim_found;
    int victim_way;
  } pass_t;

  // Index 0 is the first SRAM cycle, 1 the second, 2 decide and 3 the write stage
  pass_t pipe[4];

  // Re-reads by the cycle their data is due
  typedef struct {
    bit valid;
    entry_t entry;
    int set;
    int way;
  } reread_t;

  reread_t reread_due[3];

  // Coverage of the interesting cases
  int count_hits = 0;
  int count_hit_locked = 0;
  int count_free_victims = 0;
  int count_nru_victims = 0;
  int count_fallback_victims = 0;
  int count_no_victim = 0;
  int count_nru_wraps = 0;
  int count_rereads = 0;
  int count_invalidations = 0;
  int count_excl_writes = 0;
  int count_lookups = 0;
  int count_resets = 0;

  function automatic void model_clear();
    for (int set = 0; set < SETS; set++) begin
      model_nru[set] = '0;
      for (int way = 0; way < WAYS; way++) model_entry[set][way] = '0;
    end
  endfunction

  function automatic pass_t model_lookup(int set, logic [TAG_W-1:0] tag, logic [WAYS-1:0] locked);
    pass_t result;
    int free_way = -1;
    int unused_way = -1;
    int open_way = -1;
    result = '{default: 0};
    result.valid = 1;
    result.set = set;
    result.tag = tag;
    result.locked = locked;
    result.victim_way = -1;
    for (int way = 0; way < WAYS; way++) begin
      entry_t entry = model_entry[set][way];
      bit present = entry.vector != '0;
      if (present && entry.tag == tag) begin
        if (result.hit) $fatal(1, "testbench: set %0d holds tag %h twice", set, tag);
        result.hit = 1;
        result.hit_way = way;
        result.hit_entry = entry;
        result.hit_locked = locked[way];
      end
      if (!locked[way]) begin
        if (open_way < 0) open_way = way;
        if (!present && free_way < 0) free_way = way;
        if (!model_nru[set][way] && unused_way < 0) unused_way = way;
      end
    end
    result.free_found   = free_way >= 0;
    result.victim_found = open_way >= 0;
    if (free_way >= 0) result.victim_way = free_way;
    else if (unused_way >= 0) result.victim_way = unused_way;
    else result.victim_way = open_way;
    return result;
  endfunction

  function automatic void model_touch(int set, int way);
    logic [WAYS-1:0] marked = model_nru[set] | (WAYS'(1) << way);
    if (marked == '1) begin
      marked = WAYS'(1) << way;
      count_nru_wraps++;
    end
    model_nru[set] = marked;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  int hot_set[HOT_SETS];
  logic [TAG_W-1:0] hot_tag[HOT_TAGS];

  function automatic void choose_hot_pool();
    for (int index = 0; index < HOT_SETS; index++) begin
      bit fresh;
      do begin
        // Two sets in every bank
        hot_set[index] = (($urandom % (SETS / 4)) << 2) | (index % 4);
        fresh = 1;
        for (int other = 0; other < index; other++) begin
          if (hot_set[other] == hot_set[index]) fresh = 0;
        end
      end while (!fresh);
    end
    for (int index = 0; index < HOT_TAGS; index++) hot_tag[index] = TAG_W'({$urandom, $urandom});
  endfunction

  function automatic logic [WAYS-1:0] random_locked();
    int roll = $urandom % 100;
    logic [WAYS-1:0] mask = '0;
    if (roll < 50) return '0;
    if (roll < 78) begin
      for (int way = 0; way < WAYS; way++) mask[way] = ($urandom % 5) == 0;
      return mask;
    end
    if (roll < 86) return '1;
    if (roll < 95) return ~(WAYS'(1) << ($urandom % WAYS));
    for (int way = 0; way < WAYS; way++) mask[way] = ($urandom % 4) != 0;
    return mask;
  endfunction

  function automatic logic [CORES-1:0] random_vector(bit excl);
    logic [CORES-1:0] vector;
    if (excl) return CORES'(1) << ($urandom % CORES);
    do vector = CORES'($urandom); while (vector == '0);
    return vector;
  endfunction

  // A new pass may not meet a set in flight or the bank of the write stage
  function automatic bit set_allowed(int set);
    for (int stage = 1; stage < 4; stage++) begin
      if (pipe[stage].valid && pipe[stage].set == set) return 0;
    end
    if (pipe[3].valid && (pipe[3].set % 4) == (set % 4)) return 0;
    return 1;
  endfunction

  task automatic drive_idle();
    lookup_valid  = 1'b0;
    lookup_set    = '0;
    lookup_tag    = '0;
    lookup_locked = '0;
    write_entry   = 1'b0;
    write_touch   = 1'b0;
    write_reread  = 1'b0;
    write_set     = '0;
    write_way     = '0;
    write_tag     = '0;
    write_vector  = '0;
    write_excl    = 1'b0;
    write_fwd     = '0;
  endtask

  task automatic issue_lookup(int set, logic [TAG_W-1:0] tag, logic [WAYS-1:0] locked);
    pass_t expect_pass = model_lookup(set, tag, locked);
    pipe[0]       = expect_pass;
    lookup_valid  = 1'b1;
    lookup_set    = SET_W'(set);
    lookup_tag    = tag;
    lookup_locked = locked;
    count_lookups++;
    if (expect_pass.hit) count_hits++;
    if (expect_pass.hit_locked) count_hit_locked++;
    if (!expect_pass.victim_found) count_no_victim++;
    else if (expect_pass.free_found) count_free_victims++;
    else if (!model_nru[set][expect_pass.victim_way]) count_nru_victims++;
    else count_fallback_victims++;
  endtask

  task automatic write_new(int set, int way, logic [TAG_W-1:0] tag, bit invalidate, bit touch);
    entry_t entry;
    bit excl = !invalidate && ($urandom % 3 == 0);
    entry.tag    = tag;
    entry.vector = invalidate ? '0 : random_vector(excl);
    entry.excl   = excl;
    entry.fwd    = CORE_W'($urandom);
    write_entry  = 1'b1;
    write_touch  = touch;
    write_set    = SET_W'(set);
    write_way    = WAY_W'(way);
    write_tag    = entry.tag;
    write_vector = entry.vector;
    write_excl   = entry.excl;
    write_fwd    = entry.fwd;
    model_entry[set][way] = entry;
    if (touch) model_touch(set, way);
    if (invalidate) count_invalidations++;
    if (excl) count_excl_writes++;
  endtask

  task automatic reread(int set, int way, bit touch);
    write_reread = 1'b1;
    write_touch  = touch;
    write_set    = SET_W'(set);
    write_way    = WAY_W'(way);
    reread_due[0] = '{valid: 1, entry: model_entry[set][way], set: set, way: way};
    if (touch) model_touch(set, way);
    count_rereads++;
  endtask

  task automatic touch_only(int set, int way);
    write_touch = 1'b1;
    write_set   = SET_W'(set);
    write_way   = WAY_W'(way);
    model_touch(set, way);
  endtask

  // What the write stage of a pass does, chosen from the expected lookup result
  task automatic write_stage(pass_t pass);
    int roll = $urandom % 100;
    if (pass.hit) begin
      if (roll < 45)
        write_new(pass.set, pass.hit_way, pass.tag, $urandom % 7 == 0, $urandom % 8 != 0);
      else if (roll < 62) touch_only(pass.set, pass.hit_way);
      else if (roll < 72) reread(pass.set, pass.hit_way, $urandom % 2 == 1);
      else if (roll < 78)
        write_new(pass.set, $urandom % WAYS, TAG_W'($urandom), 1, $urandom % 2 == 1);
    end else if (pass.victim_found) begin
      if (pass.free_found || roll < 45)
        write_new(pass.set, pass.victim_way, pass.tag, 0, $urandom % 10 != 0);
      else if (roll < 80) reread(pass.set, pass.victim_way, $urandom % 3 == 0);
    end else if (roll < 10) begin
      touch_only(pass.set, $urandom % WAYS);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Checks

  task automatic check_decide();
    pass_t pass = pipe[2];
    if (!pass.valid) begin
      if (hit !== 1'b0 || hit_locked !== 1'b0 || free_found !== 1'b0 || victim_found !== 1'b0) begin
        $error("cycle %0d: result flags %b%b%b%b without a lookup", cycle, hit, hit_locked,
               free_found, victim_found);
        errors++;
      end
      return;
    end
    if (hit !== pass.hit || free_found !== pass.free_found || victim_found !== pass.victim_found) begin
      $error("cycle %0d: set %0d tag %h locked %b: hit %b free %b found %b, expected %b %b %b",
             cycle, pass.set, pass.tag, pass.locked, hit, free_found, victim_found, pass.hit,
             pass.free_found, pass.victim_found);
      errors++;
    end
    if (pass.hit && (hit_way !== WAY_W'(pass.hit_way) || hit_locked !== pass.hit_locked ||
        hit_vector !== pass.hit_entry.vector || hit_excl !== pass.hit_entry.excl ||
        hit_fwd !== pass.hit_entry.fwd)) begin
      $error(
          "cycle %0d: set %0d hit way %0d locked %b vector %b excl %b fwd %0d, expected %0d %b %b %b %0d",
          cycle, pass.set, hit_way, hit_locked, hit_vector, hit_excl, hit_fwd, pass.hit_way,
          pass.hit_locked, pass.hit_entry.vector, pass.hit_entry.excl, pass.hit_entry.fwd);
      errors++;
    end
    if (!pass.hit && hit_locked !== 1'b0) begin
      $error("cycle %0d: hit_locked without a hit", cycle);
      errors++;
    end
    if (pass.victim_found && victim_way !== WAY_W'(pass.victim_way)) begin
      $error("cycle %0d: set %0d locked %b NRU %b: victim way %0d, expected %0d", cycle, pass.set,
             pass.locked, model_nru[pass.set], victim_way, pass.victim_way);
      errors++;
    end
  endtask

  task automatic check_reread();
    reread_t due = reread_due[2];
    if (!due.valid) return;
    if (reread_tag !== due.entry.tag || reread_vector !== due.entry.vector ||
        reread_excl !== due.entry.excl) begin
      $error(
          "cycle %0d: re-read of set %0d way %0d gave tag %h vector %b excl %b, expected %h %b %b",
          cycle, due.set, due.way, reread_tag, reread_vector, reread_excl, due.entry.tag,
          due.entry.vector, due.entry.excl);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cycle loop

  typedef enum {
    TRAFFIC_NONE,
    TRAFFIC_HOT,
    TRAFFIC_WIDE
  } traffic_t;

  // Advance one cycle: check what is due, then drive the write stage and a new lookup
  task automatic step(traffic_t traffic);
    @(posedge clk);
    #1;
    pipe[3] = pipe[2];
    pipe[2] = pipe[1];
    pipe[1] = pipe[0];
    pipe[0] = '{default: 0};
    reread_due[2] = reread_due[1];
    reread_due[1] = reread_due[0];
    reread_due[0] = '{default: 0};
    drive_idle();

    check_decide();
    check_reread();

    if (pipe[3].valid) write_stage(pipe[3]);

    if (traffic != TRAFFIC_NONE && ($urandom % 100) < 85) begin
      for (int attempt = 0; attempt < 6; attempt++) begin
        int set;
        logic [TAG_W-1:0] tag;
        if (traffic == TRAFFIC_HOT) begin
          set = hot_set[$urandom%HOT_SETS];
          tag = hot_tag[$urandom%HOT_TAGS];
        end else begin
          set = $urandom % SETS;
          tag = TAG_W'($urandom % 64);
        end
        if (set_allowed(set)) begin
          issue_lookup(set, tag, random_locked());
          break;
        end
      end
    end
  endtask

  task automatic clear_pipe();
    for (int stage = 0; stage < 4; stage++) pipe[stage] = '{default: 0};
    for (int stage = 0; stage < 3; stage++) reread_due[stage] = '{default: 0};
  endtask

  // Reset for a few cycles, then follow the clear walk to the first cycle after it
  task automatic reset_and_init(int reset_cycles, int cut_walk_at);
    int walked;
    @(posedge clk);
    #1;
    drive_idle();
    rst = 1'b1;
    repeat (reset_cycles) @(posedge clk);
    #1;
    rst = 1'b0;
    clear_pipe();
    model_clear();
    count_resets++;
    walked = 0;
    while (walked < ROWS) begin
      @(posedge clk);
      #1;
      walked++;
      if (init_done !== (walked == ROWS)) begin
        $error("cycle %0d: init_done %b after %0d cycles of the clear walk", cycle, init_done,
               walked);
        errors++;
      end
      if (hit !== 1'b0 || free_found !== 1'b0 || victim_found !== 1'b0) begin
        $error("cycle %0d: result flags set during the clear walk", cycle);
        errors++;
      end
      if (walked == cut_walk_at) begin
        // A second reset in the middle of the walk starts it again
        rst = 1'b1;
        @(posedge clk);
        #1;
        rst = 1'b0;
        walked = 0;
        cut_walk_at = -1;
      end
    end
  endtask

  // Look up every set once, all of which must be empty
  task automatic sweep();
    for (int set = 0; set < SETS; set++) begin
      if (set == 0) begin
        // The first lookup goes in the first cycle after the walk
        issue_lookup(set, TAG_W'({$urandom, $urandom}), random_locked());
      end else begin
        step(TRAFFIC_NONE);
        issue_lookup(set, TAG_W'({$urandom, $urandom}), random_locked());
      end
      if (pipe[0].hit || (!pipe[0].free_found && pipe[0].victim_found))
        $fatal(1, "testbench: model not empty at set %0d", set);
    end
    repeat (4) step(TRAFFIC_NONE);
  endtask

  task automatic run(traffic_t traffic, int cycles);
    repeat (cycles) step(traffic);
  endtask

  initial begin
    drive_idle();
    clear_pipe();
    choose_hot_pool();

    // Power-up reset over random SRAM contents, then every set must be empty
    reset_and_init(4, -1);
    sweep();

    run(TRAFFIC_HOT, HOT_CYCLES / 2);

    // Reset in mid-traffic, a lookup in the first cycle after the walk
    reset_and_init(1 + $urandom % 3, -1);
    sweep();

    // Reset alone, and again in the middle of its clear walk
    reset_and_init(2, ROWS / 2);
    choose_hot_pool();
    run(TRAFFIC_HOT, HOT_CYCLES / 2);
    run(TRAFFIC_WIDE, WIDE_CYCLES);
    run(TRAFFIC_HOT, HOT_CYCLES / 4);
    run(TRAFFIC_NONE, 4);

    $display(
        "snoop filter: %0d lookups, %0d hits (%0d locked), victims %0d free %0d NRU %0d first-unlocked, %0d without victim",
        count_lookups, count_hits, count_hit_locked, count_free_victims, count_nru_victims,
        count_fallback_victims, count_no_victim);
    $display(
        "snoop filter: %0d NRU wraps, %0d re-reads, %0d invalidations, %0d exclusive writes, %0d resets",
        count_nru_wraps, count_rereads, count_invalidations, count_excl_writes, count_resets);

    if (count_hits < 1000 || count_hit_locked < 50 || count_free_victims < 500 ||
        count_nru_victims < 500 || count_fallback_victims < 20 || count_no_victim < 200 ||
        count_nru_wraps < 100 || count_rereads < 500 || count_invalidations < 200 ||
        count_excl_writes < 500) begin
      $error("a case was not reached often enough");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
