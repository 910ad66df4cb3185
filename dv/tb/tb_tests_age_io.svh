// An I/O write that meets the woken oldest waiter of its set, included inside tb_top

  localparam int IO_AGE_SETS = 4;
  localparam int IO_AGE_ROUNDS = 10;
  localparam int IO_AGE_HOLD = 200;
  localparam int IO_AGE_LEAD = 16;
  localparam int IO_AGE_NEAR = 8;

  longint io_age_b_at [int];
  int     io_age_reached;

  always @(posedge clk) begin
    if (!rst && io_bvalid && io_bready) io_age_b_at[int'(io_bid)] = cycle;
  end

  // Set S in each of four slices. In the non-inclusive build core 6 holds X
  // (in M, or shared with core 5) after core 7's fill of M has pushed X out
  // of the LLC, so only the filter keeps it. The inclusive build cannot
  // hold a line outside the LLC, so there nobody holds X. Way v is the only
  // way of class 0 and of IO_MASK. A holds v behind its CompAck and Y parks
  // on S. The I/O write W of X leaves at a different offset from the
  // release of A's CompAck in every set, from 16 cycles before it to 23
  // after, so some writes reach the pipeline between A's retirement and
  // Y's pass. Y must take v first, so W commits only after Y retires. Y
  // holds v behind its own CompAck for a while to make the order plain.
  task automatic io_age_round(int round, int way, int holder_way);
    longint a[IO_AGE_SETS];
    longint x[IO_AGE_SETS];
    longint m[IO_AGE_SETS];
    longint y[IO_AGE_SETS];
    int     slice[IO_AGE_SETS];
    int     offset[IO_AGE_SETS];
    bit     full[IO_AGE_SETS];
    bit     owned[IO_AGE_SETS];
    longint grants[CORES];
    longint lines[$];
    longint seen[$];
    string  labels[$];
    string  what;
    longint released_at;
    longint a_retired;
    longint y_read;
    longint y_retired;
    longint w_arrived;
    longint w_commit;
    longint w_b;
    int     set;
    int     elapsed;
    int     first;
    int     first_read;

    for (int k = 0; k < IO_AGE_SETS; k++) begin
      slice[k]  = (2 * round + k) % `HYL_NUM_SLICES;
      offset[k] = round + k * IO_AGE_ROUNDS - IO_AGE_LEAD;
      full[k]   = (round + k) % 2 == 0;
      owned[k]  = (round / 2 + k) % 2 == 0;
      set       = $urandom_range((1 << `HYL_SET_W) - 1);
      a[k]      = fresh_line(slice[k], set);
      x[k]      = fresh_line(slice[k], set);
      m[k]      = fresh_line(slice[k], set);
      y[k]      = fresh_line(slice[k], set);
    end

    // X held by cores, outside the LLC
    if (!INCLUSIVE) begin
      order_mask(3, 16'(1 << holder_way));
      for (int c = 5; c < CORES; c++) l2_cfg[c].cos = 3;
      for (int k = 0; k < IO_AGE_SETS; k++)
        push(6, make_op(owned[k] ? OP_STORE : OP_LOAD, x[k]));
      wait_idle(5000);
      for (int k = 0; k < IO_AGE_SETS; k++) if (!owned[k]) push(5, make_op(OP_LOAD, x[k]));
      wait_idle(5000);
      for (int k = 0; k < IO_AGE_SETS; k++) push(7, make_op(OP_LOAD, m[k], AFTER_DROP));
      wait_idle(5000);
      for (int c = 5; c < CORES; c++) l2_cfg[c].cos = 0;
    end

    // A holds way v, Y parks behind it
    order_mask(0, 16'(1 << way));
    apb_write(REG_IO_MASK, 32'(1 << way));
    first      = commit_log.size();
    first_read = order_reads.size();
    io_age_b_at.delete();
    order_grants(grants);
    order_hold_acks(0, IO_AGE_SETS, 1'b1);
    for (int k = 0; k < IO_AGE_SETS; k++) push(k, make_op(OP_LOAD, a[k], AFTER_DROP));
    order_wait_grants(0, IO_AGE_SETS, grants, "A");
    l2_cfg[4].hold_compacks = 1'b1;
    order_parks_baseline();
    for (int k = 0; k < IO_AGE_SETS; k++) push(4, make_op(OP_LOAD, y[k], AFTER_DROP));
    order_park_step("Y on its set", IO_AGE_SETS);

    // W of set k leaves offset[k] cycles after the release, which may be before it
    fork
      begin
        wait_cycles(IO_AGE_LEAD);
        released_at = cycle;
        order_hold_acks(0, IO_AGE_SETS, 1'b0);
      end
      begin
        elapsed = 0;
        for (int k = 0; k < IO_AGE_SETS; k++) begin
          wait_cycles(offset[k] + IO_AGE_LEAD - elapsed);
          elapsed = offset[k] + IO_AGE_LEAD;
          u_io.write(k, addr_of(x[k]), full[k] ? 1 : 0, 5);
        end
      end
    join

    wait_grants(4, grants[4] + IO_AGE_SETS, "Y", 5000);
    wait_cycles(IO_AGE_HOLD);
    l2_cfg[4].hold_compacks = 1'b0;
    wait_io($sformatf("round %0d: I/O writes", round), 20000);
    wait_idle(20000);

    labels = '{"Y", "W"};
    for (int k = 0; k < IO_AGE_SETS; k++) begin
      what = $sformatf("round %0d, slice %0d set %0d, %s write of X %s, W sent %0d cycles %s the release at %0d",
                       round, slice[k], int'(a[k][`HYL_SET_W-1:0]), full[k] ? "full" : "partial",
                       INCLUSIVE ? "held by nobody" : (owned[k] ? "held M" : "shared"),
                       (offset[k] < 0) ? -offset[k] : offset[k],
                       (offset[k] < 0) ? "before" : "after", released_at);
      a_retired = fixes_retired_at(a[k], first);
      y_read    = order_read_at(y[k], first_read);
      y_retired = fixes_retired_at(y[k], first);
      w_arrived = order_taken_at(x[k], first);
      w_commit  = order_commit_at(x[k], first);
      w_b       = io_age_b_at.exists(k) ? io_age_b_at[k] : -1;
      $display("%s: A retired at %0d, W arrived at %0d (%0d from A's retirement), Y read memory at %0d (%0d), Y retired at %0d, W committed at %0d, B at %0d",
               what, a_retired, w_arrived, w_arrived - a_retired, y_read, y_read - a_retired,
               y_retired, w_commit, w_b);
      // A write that arrives a few cycles before A retires may still pass after Y is woken
      if (y_read >= 0 && w_arrived >= a_retired - IO_AGE_NEAR && w_arrived <= y_read)
        io_age_reached++;

      if (y_read < 0 || y_retired < 0 || w_commit < 0 || w_b < 0) begin
        tb_error($sformatf("%s: missing events, Y read %0d retired %0d, W committed %0d, B %0d",
                           what, y_read, y_retired, w_commit, w_b));
        continue;
      end
      if (w_commit < y_read)
        tb_error($sformatf("%s: W committed at %0d, before Y's memory read at %0d, so W took way %0d ahead of the older Y",
                           what, w_commit, y_read, way));
      else if (w_commit < y_retired)
        tb_error($sformatf("%s: W committed at %0d while Y held way %0d until its retirement at %0d",
                           what, w_commit, way, y_retired));
      if (w_b < y_retired)
        tb_error($sformatf("%s: W's B at %0d came before Y's retirement at %0d", what, w_b,
                           y_retired));
      lines = '{y[k], x[k]};
      order_committed(lines, first, seen);
      order_expect({what, ": commits"}, lines, seen, lines, labels);
    end
  endtask

  task automatic t_order_io_write_set();
    int way;
    int holder_way;

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    way = $urandom_range(15);
    holder_way = (way + 1 + $urandom_range(14)) % 16;
    $display("way v %0d, X filled into way %0d", way, holder_way);
    io_age_reached = 0;
    for (int round = 0; round < IO_AGE_ROUNDS; round++) io_age_round(round, way, holder_way);
    $display("%0d of %0d I/O writes arrived from %0d cycles before A's retirement to Y's memory read",
             io_age_reached, IO_AGE_ROUNDS * IO_AGE_SETS, IO_AGE_NEAR);
    if (io_age_reached == 0)
      tb_error($sformatf("no I/O write arrived from %0d cycles before A's retirement to Y's memory read",
                         IO_AGE_NEAR));

    queue_watch_on = 1'b0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
    apb_write(REG_IO_MASK, 32'h0003);
    u_io.print_stats();
    print_stats();
  endtask
