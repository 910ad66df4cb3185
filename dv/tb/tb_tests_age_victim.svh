// A WriteBack's way while its dirty victim goes to memory, included inside tb_top

  localparam int VICTIM_ROUNDS = 4;
  localparam int VICTIM_ACK_DELAY = 1500;

  // WbAcks to core 5 and CompAcks of core 2, by slice
  longint victim_wback_at [int];
  longint victim_compack_at [int];

  always @(posedge clk) begin
    if (!rst) begin
      bit [`HYL_DRSP_W-1:0] response;
      bit [`HYL_SRSP_W-1:0] answer;
      response = core_drsp_flit[5*`HYL_DRSP_W+:`HYL_DRSP_W];
      answer   = core_srsp_flit[2*`HYL_SRSP_W+:`HYL_SRSP_W];
      if (core_drsp_valid[5] && response[`HYL_DRSP_OP] == `HYL_DRSP_WB_ACK &&
          !victim_wback_at.exists(int'(response[`HYL_DRSP_SLICE])))
        victim_wback_at[int'(response[`HYL_DRSP_SLICE])] = cycle;
      if (core_srsp_valid[2] && answer[`HYL_SRSP_KIND] == `HYL_SRSP_COMP_ACK &&
          !victim_compack_at.exists(int'(answer[`HYL_SRSP_SLICE])))
        victim_compack_at[int'(answer[`HYL_SRSP_SLICE])] = cycle;
    end
  end

  function automatic longint victim_write_at(longint line, int first);
    int at;
    at = order_position(order_writes, line, first);
    return (at < 0) ? -1 : order_write_cycles[at];
  endfunction

  // Set S of one slice. D is dirty in way 0, the only way of class 0. Core 5
  // holds L in M after core 6's fill of M took L's way 3, so only the filter
  // keeps L. Twelve dirty lines in way 2 of other sets become victims of
  // core 7's reads while AWREADY is low, so every writeback buffer entry is
  // held and two reads wait for one. L's WriteBack misses, its victim D needs
  // an entry, and it parks for one. Z of class 1 (way 0 only) then parks on
  // S. AWREADY goes high and core 2 holds Z's CompAck for 1,500 cycles after
  // its data. The WriteBack parked first and keeps its age in S, so it must
  // write L into way 0 and send its WbAck before Z reads memory, and its
  // WbAck must not wait for Z's CompAck.
  task automatic victim_round(int slice);
    longint dirty[$];
    longint fills[$];
    longint lines[$];
    longint seen[$];
    string  labels[$];
    string  what;
    longint granted;
    longint parks;
    longint d;
    longint l;
    longint m;
    longint z;
    longint sent_at;
    longint z_sent_at;
    longint released_at;
    longint z_data_at;
    longint z_read;
    longint wback;
    longint compack;
    bit     used[int];
    int     set;
    int     other;
    int     first;
    int     first_read;
    int     first_write;

    set  = $urandom_range((1 << `HYL_SET_W) - 1);
    what = $sformatf("slice %0d set %0d", slice, set);
    $display("%s", what);
    d = fresh_line(slice, set);
    l = fresh_line(slice, set);
    m = fresh_line(slice, set);
    z = fresh_line(slice, set);

    // D dirty in way 0, twelve dirty lines in way 2 of other sets
    order_mask(0, 16'h0001);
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

    // L held M by core 5 and kept by the filter only
    order_mask(3, 16'h0008);
    l2_cfg[5].cos = 3;
    push(5, make_op(OP_STORE, l));
    wait_idle(5000);
    l2_cfg[6].cos = 3;
    push(6, make_op(OP_LOAD, m, AFTER_DROP));
    wait_idle(5000);
    l2_cfg[5].cos = 0;
    l2_cfg[6].cos = 0;
    order_mask(1, 16'h0001);

    // Every writeback buffer entry held behind a low AWREADY
    first       = commit_log.size();
    first_read  = order_reads.size();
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

    // L's WriteBack parks for an entry, then Z on S
    victim_wback_at.delete(slice);
    victim_compack_at.delete(slice);
    order_parks_baseline();
    sent_at = cycle;
    push(5, make_op(OP_EVICT, l));
    order_park_step("WriteBack of L on a writeback buffer entry", 1);
    granted = l2_stat[2].grants;
    l2_cfg[2].cos = 1;
    l2_cfg[2].hold_compacks = 1'b1;
    z_sent_at = cycle;
    push(2, make_op(OP_LOAD, z, AFTER_DROP));
    order_park_step("Z on its set", 1);

    // Entries come free, and Z's CompAck leaves long after its data
    released_at = cycle;
    fixes_hold_awready(1'b0);
    wait_grants(2, granted + 1, {what, ": Z"}, 5000);
    z_data_at = cycle;
    wait_cycles(VICTIM_ACK_DELAY);
    l2_cfg[2].hold_compacks = 1'b0;
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    z_read  = order_read_at(z, first_read);
    wback   = victim_wback_at.exists(slice) ? victim_wback_at[slice] : -1;
    compack = victim_compack_at.exists(slice) ? victim_compack_at[slice] : -1;
    $display("%s: WriteBack sent at %0d, Z sent at %0d, AWREADY high at %0d", what, sent_at,
             z_sent_at, released_at);
    $display("%s: D written at %0d, Z read memory at %0d, Z's data at %0d, Z's CompAck at %0d",
             what, victim_write_at(d, first_write), z_read, z_data_at, compack);
    $display("%s: L's WbAck at %0d, commits WriteBack %0d Z %0d, L written at %0d", what, wback,
             order_commit_at(l, first), order_commit_at(z, first), victim_write_at(l, first_write));

    if (wback < 0 || z_read < 0 || compack < 0) begin
      tb_error($sformatf("%s: missing events, L's WbAck %0d, Z's memory read %0d, Z's CompAck %0d",
                         what, wback, z_read, compack));
    end else begin
      if (z_read < wback)
        tb_error($sformatf("%s: Z read memory at %0d, before L's WbAck at %0d, %s", what, z_read,
                           wback, "so Z took a way of S ahead of the older WriteBack"));
      if (compack < wback)
        tb_error($sformatf("%s: L's WbAck at %0d came after Z's CompAck at %0d", what, wback,
                           compack));
    end
    labels = '{"WB", "Z"};
    lines  = '{l, z};
    order_committed(lines, first, seen);
    order_expect({what, ": commits"}, lines, seen, lines, labels);
    foreach (dirty[k])
      if (victim_write_at(dirty[k], first_write) < 0)
        tb_error($sformatf("%s: dirty victim %0h of core 7's read %0h never reached memory", what,
                           dirty[k], fills[k]));
  endtask

  task automatic t_order_wb_victim_way();
    int slice;

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    if (INCLUSIVE) begin
      tb_error({"an inclusive WriteBack always hits its own way, ",
                "so this test needs the non-inclusive build"});
      return;
    end
    queue_watch_begin();
    slice = $urandom_range(7);
    for (int r = 0; r < VICTIM_ROUNDS; r++) victim_round((slice + r) % `HYL_NUM_SLICES);
    queue_watch_on = 1'b0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
    print_stats();
    final_sweep();
  endtask
