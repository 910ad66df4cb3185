// Unit test of hyl_repl against a reference model of RRPV replacement and DRRIP set dueling
`include "hyl_defs.vh"

module tb_repl;

  localparam int WAYS = `HYL_WAYS;
  localparam int WAY_W = `HYL_WAY_W;
  localparam int RRPV_W = `HYL_RRPV_W;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_OPS = 60000;
  localparam int SELECTOR_MAX = 1023;

  localparam logic [1:0] OP_HIT = 2'd0;
  localparam logic [1:0] OP_VICTIM = 2'd1;
  localparam logic [1:0] OP_FILL = 2'd2;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  // Two instances: the full set index and an odd, reduced one
  localparam int FULL_SET_W = `HYL_SET_W;
  localparam int SMALL_SET_W = 7;
  localparam int DUTS = 2;

  logic [1:0] cfg_mode;
  logic op_valid;
  logic [1:0] op;
  logic [FULL_SET_W-1:0] op_set;
  logic [WAY_W-1:0] op_way;
  logic [WAYS*RRPV_W-1:0] rrpv_in;
  logic [WAYS-1:0] cand_in;
  logic [WAYS-1:0] invalid_in;
  logic [WAYS-1:0] empty_in;

  logic victim_found[DUTS];
  logic [WAY_W-1:0] victim_way[DUTS];
  logic [WAYS*RRPV_W-1:0] rrpv_out[DUTS];

  hyl_repl #(
      .SET_W(FULL_SET_W)
  ) u_full (
      .clk         (clk),
      .rst         (rst),
      .cfg_mode    (cfg_mode),
      .op_valid    (op_valid),
      .op          (op),
      .op_set      (op_set),
      .op_way      (op_way),
      .rrpv_in     (rrpv_in),
      .cand_in     (cand_in),
      .invalid_in  (invalid_in),
      .empty_in    (empty_in),
      .victim_found(victim_found[0]),
      .victim_way  (victim_way[0]),
      .rrpv_out    (rrpv_out[0])
  );

  hyl_repl #(
      .SET_W(SMALL_SET_W)
  ) u_small (
      .clk         (clk),
      .rst         (rst),
      .cfg_mode    (cfg_mode),
      .op_valid    (op_valid),
      .op          (op),
      .op_set      (op_set[SMALL_SET_W-1:0]),
      .op_way      (op_way),
      .rrpv_in     (rrpv_in),
      .cand_in     (cand_in),
      .invalid_in  (invalid_in),
      .empty_in    (empty_in),
      .victim_found(victim_found[1]),
      .victim_way  (victim_way[1]),
      .rrpv_out    (rrpv_out[1])
  );

  // Reference model
  int set_width[DUTS] = '{FULL_SET_W, SMALL_SET_W};
  int model_selector[DUTS];
  int model_fills[DUTS];

  function automatic int leader_bits(int width);
    return (width / 2 < 5) ? width / 2 : 5;
  endfunction

  // 1: SRRIP leader, 2: BRRIP leader, 0: follower
  function automatic int leader_kind(int width, int set);
    int bits = leader_bits(width);
    int mask = (1 << bits) - 1;
    int high = (set >> (width - bits)) & mask;
    int low = set & mask;
    if (high == low) return 1;
    if (high == (~low & mask)) return 2;
    return 0;
  endfunction

  function automatic int rrpv_of(logic [WAYS*RRPV_W-1:0] row, int way);
    return int'(row[way*RRPV_W+:RRPV_W]);
  endfunction

  typedef struct {
    bit found;
    int way;
    logic [WAYS*RRPV_W-1:0] row;
    int selector;
    int fills;
  } expect_t;

  function automatic expect_t predict(int dut, logic [1:0] mode, logic valid, logic [1:0] kind,
                                      int set, int way, logic [WAYS*RRPV_W-1:0] row,
                                      logic [WAYS-1:0] cand, logic [WAYS-1:0] invalid,
                                      logic [WAYS-1:0] empty);
    expect_t result;
    int oldest = -1;
    int leader = leader_kind(set_width[dut], set);
    bit brrip;
    bit took_invalid = 0;
    result.row = row;
    result.selector = model_selector[dut];
    result.fills = model_fills[dut];
    result.found = cand != 0;
    result.way = 0;

    // Victim: first invalid candidate, else the first oldest candidate, an empty one first
    for (int w = 0; w < WAYS; w++) begin
      if (cand[w] && rrpv_of(row, w) > oldest) oldest = rrpv_of(row, w);
    end
    begin : choose
      for (int w = 0; w < WAYS; w++) begin
        if (cand[w] && invalid[w]) begin
          result.way   = w;
          took_invalid = 1;
          disable choose;
        end
      end
      for (int w = 0; w < WAYS; w++) begin
        if (cand[w] && empty[w] && rrpv_of(row, w) == oldest) begin
          result.way = w;
          disable choose;
        end
      end
      for (int w = 0; w < WAYS; w++) begin
        if (cand[w] && rrpv_of(row, w) == oldest) begin
          result.way = w;
          disable choose;
        end
      end
    end

    if (mode == `HYL_REPL_BRRIP) brrip = 1;
    else if (mode == `HYL_REPL_DRRIP)
      brrip = leader == 2 || (leader == 0 && model_selector[dut] >= 512);
    else brrip = 0;

    if (valid) begin
      case (kind)
        OP_HIT:  result.row[way*RRPV_W+:RRPV_W] = 0;
        OP_VICTIM: begin
          if (cand != 0 && !took_invalid) begin
            for (int w = 0; w < WAYS; w++) begin
              if (cand[w]) result.row[w*RRPV_W+:RRPV_W] = rrpv_of(row, w) + (3 - oldest);
            end
          end
          if (cand != 0 && mode == `HYL_REPL_DRRIP) begin
            if (leader == 1 && result.selector < SELECTOR_MAX) result.selector++;
            if (leader == 2 && result.selector > 0) result.selector--;
          end
        end
        OP_FILL: begin
          if (brrip) begin
            result.row[way*RRPV_W+:RRPV_W] = (model_fills[dut] % 32 == 0) ? 2 : 3;
            result.fills = model_fills[dut] + 1;
          end else begin
            result.row[way*RRPV_W+:RRPV_W] = 2;
          end
        end
        default: ;
      endcase
    end
    return result;
  endfunction

  // Coverage of the interesting cases, required at the end
  int seen_invalid_pick;
  int seen_empty_pick;
  int seen_no_cand;
  int seen_selector_max;
  int seen_selector_min;
  int seen_bimodal_long;
  int seen_bimodal_distant;
  int seen_follower_brrip;
  int seen_follower_srrip;
  int errors;
  int cycles = 0;

  // Drive one operation, check the combinational outputs, then clock it in
  task automatic do_op(logic [1:0] mode, logic valid, logic [1:0] kind, int set, int way,
                       logic [WAYS*RRPV_W-1:0] row, logic [WAYS-1:0] cand, logic [WAYS-1:0] invalid,
                       logic [WAYS-1:0] empty);
    expect_t expected[DUTS];
    cfg_mode = mode;
    op_valid = valid;
    op = kind;
    op_set = set[FULL_SET_W-1:0];
    op_way = way[WAY_W-1:0];
    rrpv_in = row;
    cand_in = cand;
    invalid_in = invalid;
    empty_in = empty;
    for (int d = 0; d < DUTS; d++) begin
      expected[d] = predict(d, mode, valid, kind, set & ((1 << set_width[d]) - 1), way, row, cand,
                            invalid, empty);
    end
    #1;
    for (int d = 0; d < DUTS; d++) begin
      if (victim_found[d] !== expected[d].found) begin
        $error("dut %0d: victim_found %b, expected %b", d, victim_found[d], expected[d].found);
        errors++;
      end
      if (expected[d].found && victim_way[d] !== expected[d].way[WAY_W-1:0]) begin
        $error("dut %0d: victim_way %0d, expected %0d (cand %h invalid %h empty %h rrpv %h)", d,
               victim_way[d], expected[d].way, cand, invalid, empty, row);
        errors++;
      end
      if (rrpv_out[d] !== expected[d].row) begin
        $error("dut %0d: op %0d mode %0d set %0d way %0d: rrpv_out %h, expected %h", d, kind, mode,
               set, way, rrpv_out[d], expected[d].row);
        errors++;
      end
    end

    // Coverage on the full-size instance
    if (valid && kind == OP_VICTIM) begin
      if (cand == 0) seen_no_cand++;
      else if ((cand & invalid) != 0) seen_invalid_pick++;
      else if (empty[expected[0].way]) seen_empty_pick++;
    end
    if (valid && kind == OP_FILL && mode == `HYL_REPL_DRRIP && leader_kind(
            FULL_SET_W, set
        ) == 0) begin
      if (model_selector[0] >= 512) seen_follower_brrip++;
      else seen_follower_srrip++;
    end
    if (valid && kind == OP_FILL && expected[0].fills != model_fills[0]) begin
      if (model_fills[0] % 32 == 0) seen_bimodal_long++;
      else seen_bimodal_distant++;
    end

    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      model_selector[d] = expected[d].selector;
      model_fills[d] = expected[d].fills;
    end
    if (model_selector[0] == SELECTOR_MAX) seen_selector_max++;
    if (model_selector[0] == 0) seen_selector_min++;
    @(negedge clk);
  endtask

  function automatic logic [WAYS*RRPV_W-1:0] random_row();
    logic [WAYS*RRPV_W-1:0] row;
    for (int w = 0; w < WAYS; w++) row[w*RRPV_W+:RRPV_W] = RRPV_W'($urandom);
    return row;
  endfunction

  function automatic logic [WAYS-1:0] sparse_mask(int percent);
    logic [WAYS-1:0] mask;
    for (int w = 0; w < WAYS; w++) mask[w] = ($urandom % 100) < percent;
    return mask;
  endfunction

  // A set index of the given kind (1 SRRIP leader, 2 BRRIP leader, 0 follower)
  function automatic int pick_set(int kind);
    int set;
    do set = $urandom % (1 << FULL_SET_W); while (leader_kind(FULL_SET_W, set) != kind);
    return set;
  endfunction

  task automatic random_op(logic [1:0] mode);
    int kind_draw = $urandom % 10;
    logic [1:0] kind = kind_draw < 3 ? OP_HIT : kind_draw < 7 ? OP_VICTIM : OP_FILL;
    int set_draw = $urandom % 4;
    int set = set_draw == 0 ? pick_set(1) : set_draw == 1 ? pick_set(2) : $urandom;
    logic [WAYS-1:0] cand = ($urandom % 20 == 0) ? '0 : sparse_mask($urandom % 100);
    logic [WAYS-1:0] invalid = ($urandom % 3 == 0) ? sparse_mask(10) : '0;
    do_op(mode, ($urandom % 16) != 0, kind, set, $urandom % WAYS, random_row(), cand, invalid,
          sparse_mask($urandom % 60));
  endtask

  // Misses in leaders of one kind, then a fill in a follower to see the policy
  task automatic push_selector(int leader, int count);
    for (int i = 0; i < count; i++) begin
      do_op(`HYL_REPL_DRRIP, 1, OP_VICTIM, pick_set(leader), 0, random_row(), '1, '0, '0);
      if (i % 8 == 0) begin
        do_op(`HYL_REPL_DRRIP, 1, OP_FILL, pick_set(0), $urandom % WAYS, random_row(), '0, '0, '0);
      end
    end
  endtask

  initial begin
    errors = 0;
    cfg_mode = `HYL_REPL_DRRIP;
    op_valid = 0;
    op = OP_HIT;
    op_set = '0;
    op_way = '0;
    rrpv_in = '0;
    cand_in = '0;
    invalid_in = '0;
    empty_in = '0;
    for (int d = 0; d < DUTS; d++) begin
      model_selector[d] = 512;
      model_fills[d] = 0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 0;

    // Selector to its top and back to its bottom
    push_selector(1, 600);
    push_selector(2, 1100);
    push_selector(1, 200);

    // No candidate moves nothing
    do_op(`HYL_REPL_DRRIP, 1, OP_VICTIM, pick_set(1), 0, random_row(), '0, '1, '1);

    // The unused op code changes neither the row nor the selector
    do_op(`HYL_REPL_DRRIP, 1, 2'd3, pick_set(1), 0, random_row(), '1, '0, '0);
    do_op(`HYL_REPL_SRRIP, 1, 2'd3, pick_set(0), 5, random_row(), '1, '1, '0);

    // Random operations in every mode, changing mode now and then
    for (int i = 0; i < RANDOM_OPS; i++) begin
      random_op(2'(i / 5000 % 3));
    end

    if (seen_invalid_pick == 0 || seen_empty_pick == 0 || seen_no_cand == 0 ||
        seen_selector_max == 0 || seen_selector_min == 0 || seen_bimodal_long == 0 ||
        seen_bimodal_distant == 0 || seen_follower_brrip == 0 || seen_follower_srrip == 0) begin
      $error(
          "coverage hole: invalid %0d empty %0d none %0d max %0d min %0d long %0d distant %0d follower brrip %0d srrip %0d",
          seen_invalid_pick, seen_empty_pick, seen_no_cand, seen_selector_max, seen_selector_min,
          seen_bimodal_long, seen_bimodal_distant, seen_follower_brrip, seen_follower_srrip);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
