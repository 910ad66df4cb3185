// Unit test of hyl_maint_walker against behavioural models of the tag pipeline, tracker and fence
`include "hyl_defs.vh"

module tb_maint_walker;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic inc_finished;
  logic noninc_finished;
  int   inc_errors;
  int   noninc_errors;

  always #5 clk = ~clk;

  // One environment per build, with small caches so that whole walks stay short
  maint_walker_env #(
      .INCLUSIVE(1),
      .SET_W    (5),
      .SLICE_ID (3),
      .NAME     ("inclusive")
  ) u_inc (
      .clk     (clk),
      .rst_in  (rst),
      .finished(inc_finished),
      .errors  (inc_errors)
  );

  maint_walker_env #(
      .INCLUSIVE(0),
      .SET_W    (4),
      .SLICE_ID (6),
      .NAME     ("non-inclusive")
  ) u_noninc (
      .clk     (clk),
      .rst_in  (rst),
      .finished(noninc_finished),
      .errors  (noninc_errors)
  );

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    wait (inc_finished && noninc_finished);
    repeat (2) @(posedge clk);
    if (inc_errors + noninc_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", inc_errors + noninc_errors);
    $finish;
  end

endmodule

module maint_walker_env #(
    parameter INCLUSIVE = 1,
    parameter SET_W = 5,
    parameter SLICE_ID = 0,
    parameter string NAME = "walker"
) (
    input  logic clk,
    input  logic rst_in,
    output logic finished,
    output int   errors
);

  localparam int SETS = 1 << SET_W;
  localparam int LLC_WAYS = `HYL_WAYS;
  localparam int WAY_W = `HYL_WAY_W;
  localparam int FILTER_WAYS = 12;
  localparam int ARRAY_WAYS = LLC_WAYS + FILTER_WAYS;
  localparam int POSITIONS = SETS * ARRAY_WAYS;
  localparam int MAX_TXNS = 4;
  localparam int MAX_SCANS = 7;
  // Ranges of fewer lines than this go by address
  localparam longint PLACES = longint'(SETS) * LLC_WAYS;
  localparam logic [`HYL_LINE_W-1:0] LINE_TOP = '1;
  localparam int OPS = 40;
  localparam int RESET_OP = 7;
  localparam int OP_CYCLE_LIMIT = 200000;
  localparam logic [`HYL_LINE_W-1:0] LINE_BASE = 42'h2_1234_5000;

  // Stimulus and DUT ports
  logic rst_local;
  logic rst;
  logic init_done;
  logic maint_start;
  logic maint_flush;
  logic maint_range;
  logic [SET_W-1:0] maint_first_set;
  logic [SET_W-1:0] maint_last_set;
  logic [`HYL_WAYS-1:0] maint_llc_ways;
  logic [FILTER_WAYS-1:0] maint_filter_ways;
  logic [`HYL_LINE_W-1:0] maint_first_line;
  logic [`HYL_LINE_W-1:0] maint_last_line;
  logic maint_done;
  logic m_scan_valid;
  logic m_scan_ready;
  logic [SET_W-1:0] m_scan_set;
  logic [`HYL_WAY_W-1:0] m_scan_way;
  logic m_scan_filter;
  logic s_scan_rsp_valid;
  logic [SET_W-1:0] s_scan_rsp_set;
  logic [`HYL_WAY_W-1:0] s_scan_rsp_way;
  logic s_scan_rsp_filter;
  logic s_scan_rsp_hit;
  logic s_scan_rsp_locked;
  logic [`HYL_LINE_W-1:0] s_scan_rsp_line;
  logic m_maint_valid;
  logic m_maint_ready;
  logic [`HYL_LINE_W-1:0] m_maint_line;
  logic m_maint_flush;
  logic s_maint_retire;
  logic m_fence_start;
  logic s_fence_done;

  assign rst = rst_in || rst_local;

  hyl_maint_walker #(
      .SLICE_ID   (SLICE_ID),
      .INCLUSIVE  (INCLUSIVE),
      .SET_W      (SET_W),
      .FILTER_WAYS(FILTER_WAYS),
      .MAX_TXNS   (MAX_TXNS),
      .MAX_SCANS  (MAX_SCANS)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .maint_start      (maint_start),
      .maint_flush      (maint_flush),
      .maint_range      (maint_range),
      .maint_first_set  (maint_first_set),
      .maint_last_set   (maint_last_set),
      .maint_llc_ways   (maint_llc_ways),
      .maint_filter_ways(maint_filter_ways),
      .maint_first_line (maint_first_line),
      .maint_last_line  (maint_last_line),
      .maint_done       (maint_done),
      .m_scan_valid     (m_scan_valid),
      .m_scan_ready     (m_scan_ready),
      .m_scan_set       (m_scan_set),
      .m_scan_way       (m_scan_way),
      .m_scan_filter    (m_scan_filter),
      .s_scan_rsp_valid (s_scan_rsp_valid),
      .s_scan_rsp_set   (s_scan_rsp_set),
      .s_scan_rsp_way   (s_scan_rsp_way),
      .s_scan_rsp_filter(s_scan_rsp_filter),
      .s_scan_rsp_hit   (s_scan_rsp_hit),
      .s_scan_rsp_locked(s_scan_rsp_locked),
      .s_scan_rsp_line  (s_scan_rsp_line),
      .m_maint_valid    (m_maint_valid),
      .m_maint_ready    (m_maint_ready),
      .m_maint_line     (m_maint_line),
      .m_maint_flush    (m_maint_flush),
      .s_maint_retire   (s_maint_retire),
      .m_fence_start    (m_fence_start),
      .s_fence_done     (s_fence_done)
  );

  // Array contents, one slot per position: filter ways first, then LLC ways
  bit valid_at[POSITIONS];
  logic [`HYL_LINE_W-1:0] line_at[POSITIONS];
  longint locked_until[POSITIONS];

  // Per operation bookkeeping
  bit by_address;
  logic [`HYL_LINE_W-1:0] address_order[$];
  int address_index;
  int walk_order[$];
  int visit_index;
  bit expect_line[logic [`HYL_LINE_W-1:0]];
  int issued_line[logic [`HYL_LINE_W-1:0]];
  int rollbacks;
  int locked_waits;
  bit op_running;
  bit fence_seen;
  longint fence_done_cycle;
  bit done_seen;

  // Model state of the pipeline, tracker and fence
  typedef struct {
    int position;
    longint due;
  } scan_t;
  scan_t scans[$];
  longint last_due;
  longint retire_due[$];
  int in_flight;
  int in_flight_max;
  longint fence_due;
  bit fence_pending;
  longint cycle;

  int scan_ready_pct;
  int maint_ready_pct;
  int retire_max;

  function automatic int position_of(bit filter, int way, int set);
    return filter ? set * ARRAY_WAYS + way : set * ARRAY_WAYS + FILTER_WAYS + way;
  endfunction

  function automatic int percent(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic error(string text);
    errors++;
    $display("ERROR %s %0t: %s", NAME, $time, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Contents: unique lines, spread so that ranges pick a scattered subset
  task automatic fill_arrays(int valid_pct, int locked_pct, int lock_max);
    for (int p = 0; p < POSITIONS; p++) begin
      bit filter_slot = (p % ARRAY_WAYS) < FILTER_WAYS;
      valid_at[p] = (!filter_slot || INCLUSIVE == 0) && ($urandom % 100 < valid_pct);
      line_at[p] = LINE_BASE + 42'(((p * 7919) % POSITIONS) * 4 + int'($urandom % 4));
      locked_until[p] = ($urandom % 100 < locked_pct) ? cycle + percent(1, lock_max) : 0;
    end
  endtask

  // Expected visits in walk order and the lines they select
  task automatic plan_walk();
    int first_set = maint_range ? 0 : maint_first_set;
    int last_set = maint_range ? SETS - 1 : maint_last_set;
    walk_order.delete();
    expect_line.delete();
    issued_line.delete();
    address_order.delete();
    address_index = 0;
    by_address = maint_range && (maint_last_line - maint_first_line < PLACES - 1);
    if (by_address) begin
      // Every line of the range that hashes to this slice, in address order
      for (logic [`HYL_LINE_W-1:0] l = maint_first_line;; l++) begin
        if (`HYL_SLICE_OF(l) == SLICE_ID) begin
          address_order.push_back(l);
          expect_line[l] = 1'b1;
        end
        if (l == maint_last_line) break;
      end
      visit_index = 0;
      return;
    end
    for (int w = 0; w < FILTER_WAYS; w++) begin
      if (INCLUSIVE == 0 && (maint_range || maint_filter_ways[w])) begin
        for (int s = first_set; s <= last_set; s++) walk_order.push_back(position_of(1, w, s));
      end
    end
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (maint_range || maint_llc_ways[w]) begin
        for (int s = first_set; s <= last_set; s++) walk_order.push_back(position_of(0, w, s));
      end
    end
    foreach (walk_order[k]) begin
      int p = walk_order[k];
      if (valid_at[p] && (!maint_range || (line_at[p] >= maint_first_line &&
                                           line_at[p] <= maint_last_line))) begin
        expect_line[line_at[p]] = 1'b1;
      end
    end
    visit_index = 0;
  endtask

  // Tag pipeline model: grants at random, answers in order within eight cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
    s_scan_rsp_valid <= 1'b0;
    if (rst) begin
      scans.delete();
      last_due <= 0;
    end else begin
      if (m_scan_valid && m_scan_ready) begin
        scan_t scan;
        automatic longint due = cycle + percent(2, 7);
        if (due <= last_due) due = last_due + 1;
        scan.position = position_of(m_scan_filter, int'(m_scan_way), int'(m_scan_set));
        scan.due = due;
        scans.push_back(scan);
        last_due <= due;
        if (scans.size() > MAX_SCANS) error("more scans in flight than the walker allows");
        if (m_scan_filter && INCLUSIVE != 0) error("filter scan in the inclusive build");
        if (by_address && op_running) error("scan pass in a walk by address");
      end
      if (scans.size() > 0 && scans[0].due <= cycle) begin
        automatic int p = scans[0].position;
        scans.pop_front();
        s_scan_rsp_valid <= 1'b1;
        s_scan_rsp_filter <= (p % ARRAY_WAYS) < FILTER_WAYS;
        s_scan_rsp_way <= WAY_W'((p % ARRAY_WAYS) < FILTER_WAYS ? p % ARRAY_WAYS :
                                 p % ARRAY_WAYS - FILTER_WAYS);
        s_scan_rsp_set <= SET_W'(p / ARRAY_WAYS);
        s_scan_rsp_hit <= valid_at[p];
        s_scan_rsp_locked <= locked_until[p] > cycle;
        s_scan_rsp_line <= valid_at[p] ? line_at[p] : {$urandom, $urandom};
      end
    end
    m_scan_ready <= ($urandom % 100) < scan_ready_pct;
  end

  // Reservation: no visit starts while a transaction waits for the tracker
  int reservation_waits;
  always @(posedge clk) begin
    if (!rst && m_maint_valid && !m_maint_ready) reservation_waits++;
    if (!rst && m_maint_valid && m_scan_valid) error("visit requested while a transaction waits");
  end

  // Completed visits must follow the walk order, each on an unlocked way
  always @(posedge clk) begin
    if (!rst && u_dut.s_scan_rsp_valid && u_dut.discard_reg == 0 && u_dut.rollback) begin
      rollbacks++;
      if (s_scan_rsp_locked) locked_waits++;
    end
    if (!rst && u_dut.visit_valid) begin
      automatic int p = position_of(s_scan_rsp_filter, int'(s_scan_rsp_way), int'(s_scan_rsp_set));
      if (!op_running) error("visit outside an operation");
      else if (visit_index >= walk_order.size()) error($sformatf("extra visit of position %0d", p));
      else if (walk_order[visit_index] != p)
        error($sformatf(
              "visit %0d is position %0d, expected %0d", visit_index, p, walk_order[visit_index]));
      if (locked_until[p] > cycle - 1) error($sformatf("position %0d used while locked", p));
      visit_index++;
    end
  end

  // Tracker model: random acceptance, retirement after a random time, one per cycle
  always @(posedge clk) begin
    s_maint_retire <= 1'b0;
    if (rst) begin
      retire_due.delete();
      in_flight <= 0;
    end else begin
      automatic int count = in_flight;
      if (m_maint_valid && m_maint_ready) begin
        if (m_maint_flush != maint_flush) error("transaction with the wrong operation");
        if (!expect_line.exists(m_maint_line))
          error($sformatf("line %h issued but not selected", m_maint_line));
        if (issued_line.exists(m_maint_line))
          error($sformatf("line %h issued twice", m_maint_line));
        issued_line[m_maint_line] = 1;
        if (by_address) begin
          if (address_index >= address_order.size() || address_order[address_index] != m_maint_line)
            error($sformatf("address walk issued line %h out of order", m_maint_line));
          address_index++;
        end
        if (fence_seen) error("transaction after the fence started");
        retire_due.push_back(cycle + percent(1, retire_max));
        count++;
      end
      if (retire_due.size() > 0) begin
        retire_due.sort();
        if (retire_due[0] <= cycle) begin
          retire_due.pop_front();
          s_maint_retire <= 1'b1;
          count--;
        end
      end
      if (count > MAX_TXNS) error($sformatf("%0d transactions in flight", count));
      if (count > in_flight_max) in_flight_max = count;
      in_flight <= count;
    end
    m_maint_ready <= ($urandom % 100) < maint_ready_pct;
  end

  // Fence model: the walk must be quiet when the fence starts, done follows the fence
  always @(posedge clk) begin
    s_fence_done <= 1'b0;
    if (rst) begin
      fence_pending <= 1'b0;
    end else begin
      if (m_fence_start) begin
        if (fence_seen) error("second fence in one operation");
        if (in_flight != 0 || retire_due.size() != 0 || m_maint_valid || scans.size() != 0)
          error("fence started with work in flight");
        if (visit_index != walk_order.size())
          error($sformatf("fence after %0d of %0d visits", visit_index, walk_order.size()));
        fence_seen = 1'b1;
        fence_pending <= 1'b1;
        fence_due <= cycle + percent(1, 30);
      end
      if (fence_pending && cycle >= fence_due) begin
        s_fence_done  <= 1'b1;
        fence_pending <= 1'b0;
        fence_done_cycle = cycle;
      end
      if (m_scan_valid && m_scan_ready && fence_seen) error("scan after the fence started");
      if (maint_done) begin
        if (!op_running) error("done outside an operation");
        if (!fence_seen || fence_pending || cycle != fence_done_cycle + 2)
          error("done not in the cycle after the fence finished");
        done_seen = 1'b1;
      end
    end
  end

  // Operations
  task automatic run_op(int number);
    longint start_cycle;
    bit reset_now = (number == RESET_OP);
    maint_flush <= $urandom % 2;
    maint_range <= ($urandom % 3 == 0) || (number % 10 inside {1, 3, 6, 8});
    @(posedge clk);
    if (maint_range) begin
      int a = int'($urandom % (POSITIONS * 4));
      int b = int'($urandom % (POSITIONS * 4));
      logic [`HYL_LINE_W-1:0] base = LINE_BASE;
      if (number % 5 == 0) begin
        a = 0;
        b = POSITIONS * 4;
      end
      if (a > b) {a, b} = {b, a};
      // Small ranges, the two sides of the threshold, and the top of the space
      case (number % 10)
        1: b = a + int'($urandom % 64);
        3: b = a + int'(PLACES) - 2;
        6: b = a + int'(PLACES) - 1;
        8: begin
          base = LINE_TOP - 42'(POSITIONS * 4);
          b = POSITIONS * 4;
          a = b - int'($urandom % 200);
        end
        default: ;
      endcase
      maint_first_line <= base + 42'(a);
      maint_last_line  <= base + 42'(b);
      maint_first_set  <= SET_W'($urandom);
      maint_last_set   <= SET_W'($urandom);
      maint_llc_ways   <= LLC_WAYS'($urandom);
    end else begin
      int a = int'($urandom % SETS);
      int b = int'($urandom % SETS);
      if (a > b) {a, b} = {b, a};
      if (number % 4 == 1) b = a;
      maint_first_set <= SET_W'(a);
      maint_last_set <= SET_W'(b);
      maint_llc_ways <= (number % 9 == 3) ? '0 : LLC_WAYS'($urandom);
      maint_filter_ways <= (INCLUSIVE != 0 || number % 6 == 2) ? '0 : FILTER_WAYS'($urandom);
      maint_first_line <= LINE_BASE + 42'($urandom % 100);
      maint_last_line <= LINE_BASE;
    end
    scan_ready_pct  = percent(30, 100);
    maint_ready_pct = percent(20, 100);
    retire_max      = (number % 3 == 0) ? 400 : 40;
    fill_arrays(percent(10, 90), (number % 2 == 0) ? 4 : 0, 300);
    @(posedge clk);
    plan_walk();
    fence_seen = 1'b0;
    done_seen = 1'b0;
    rollbacks = 0;
    locked_waits = 0;
    in_flight_max = 0;
    op_running = 1'b1;
    maint_start <= 1'b1;
    @(posedge clk);
    maint_start <= 1'b0;
    start_cycle = cycle;

    if (reset_now) begin
      // A reset in mid-walk drops the operation and every model's state with it
      repeat (percent(20, 200)) @(posedge clk);
      rst_local <= 1'b1;
      repeat (2) @(posedge clk);
      rst_local <= 1'b0;
      op_running = 1'b0;
      @(posedge clk);
      if (m_scan_valid || m_maint_valid || u_dut.state_reg != 0) error("walker busy after reset");
      $display("%s op %0d: reset in mid-walk after %0d of %0d visits", NAME, number, visit_index,
               walk_order.size());
      return;
    end

    while (!done_seen) begin
      @(posedge clk);
      if (cycle - start_cycle > OP_CYCLE_LIMIT) begin
        error($sformatf(
              "op %0d did not finish, %0d of %0d visits", number, visit_index, walk_order.size()));
        op_running = 1'b0;
        return;
      end
    end
    op_running = 1'b0;

    if (visit_index != walk_order.size())
      error($sformatf("op %0d visited %0d of %0d positions", number, visit_index, walk_order.size()
            ));
    if (by_address) begin
      address_ops++;
      if (maint_last_line == LINE_TOP) top_ops++;
      if (address_index != address_order.size())
        error(
            $sformatf(
            "op %0d issued %0d of %0d lines by address", number, address_index, address_order.size()
            ));
    end
    foreach (expect_line[l]) begin
      if (!issued_line.exists(l)) error($sformatf("op %0d never issued line %h", number, l));
    end
    $display(
        "%s op %0d: %s %s, %0d visits, %0d lines, %0d rollbacks (%0d locked), %0d in flight at most, %0d cycles",
        NAME, number, maint_flush ? "flush" : "clean",
        by_address ? "range by address" : maint_range ? "range by sets" : "set-way",
        walk_order.size(), expect_line.size(), rollbacks, locked_waits, in_flight_max,
        cycle - start_cycle);
  endtask

  int total_locked;
  int total_full_flight;
  int address_ops;
  int top_ops;

  initial begin
    errors = 0;
    finished = 1'b0;
    cycle = 0;
    rst_local = 1'b0;
    init_done = 1'b0;
    maint_start = 1'b0;
    maint_flush = 1'b0;
    maint_range = 1'b0;
    maint_first_set = '0;
    maint_last_set = '0;
    maint_llc_ways = '0;
    maint_filter_ways = '0;
    maint_first_line = '0;
    maint_last_line = '0;
    scan_ready_pct = 100;
    maint_ready_pct = 100;
    retire_max = 10;
    total_locked = 0;
    total_full_flight = 0;
    address_ops = 0;
    top_ops = 0;
    reservation_waits = 0;
    wait (!rst_in);
    repeat (3) @(posedge clk);

    // The first operation starts before initialization has finished
    fork
      begin
        repeat (50) @(posedge clk);
        init_done <= 1'b1;
      end
    join_none

    for (int n = 0; n < OPS; n++) begin
      run_op(n);
      total_locked += locked_waits;
      if (in_flight_max == MAX_TXNS) total_full_flight++;
      repeat (percent(1, 5)) @(posedge clk);
    end
    if (total_locked == 0) error("no locked way was ever waited for");
    if (total_full_flight == 0) error("the transaction limit was never reached");
    if (address_ops == 0) error("no range was walked by address");
    if (top_ops == 0) error("no range reached the top of the address space");
    if (reservation_waits == 0) error("no transaction ever waited for the tracker");
    finished = 1'b1;
  end

endmodule
