// Bound checker for hyl_tracker
`include "hyl_defs.vh"

module hyl_tracker_chk #(
    parameter int NUM_ENT = `HYL_ENTRIES,
    parameter int NUM_ALL = `HYL_ENTRIES + `HYL_NUM_CORES,
    parameter int NUM_IDS = 1 << `HYL_ID_W,
    parameter int SET_W   = `HYL_SET_W
) (
    input logic                                clk,
    input logic                                rst,
    input logic [                 NUM_IDS-1:0] e_valid,
    input logic [             `HYL_LINE_W-1:0] e_line         [NUM_IDS],
    input logic [                 NUM_IDS-1:0] e_joined,
    input logic [                 NUM_ALL-1:0] e_tail,
    input logic [                 NUM_ALL-1:0] e_line_head,
    input logic [                         5:0] e_pred         [NUM_ALL],
    input logic [                         3:0] e_snp_count    [NUM_ALL],
    input logic                                s_req_valid,
    input logic                                s_req_ready,
    input logic                                alloc_valid,
    input logic [                         5:0] alloc_entry,
    input logic                                req_alloc,
    input logic [            `HYL_ENTRY_W-1:0] free_index,
    input logic                                ursp_alloc,
    input logic [                         5:0] ursp_slot,
    input logic [          `HYL_NUM_CORES-1:0] alloc_late_reg,
    input logic [          `HYL_NUM_CORES-1:0] free_late_reg,
    input logic [                 NUM_ALL-1:0] req_want,
    input logic                                pool_take,
    input logic                                direct_take,
    input logic [                         1:0] pool_count_reg,
    input logic                                wb_waiters,
    input logic                                w_wb_drop,
    input logic                                retire_valid,
    input logic [                         5:0] retire_entry,
    input logic                                snp_resp_take,
    input logic [            `HYL_ENTRY_W-1:0] srsp_entry,
    input logic                                out_rd_valid,
    input logic                                out_rd_ready,
    input logic                                m_drsp_valid,
    input logic                                m_drsp_ready,
    input logic [`HYL_AGENT_W+`HYL_DRSP_W-1:0] m_drsp_flit,
    input logic                                rd_valid,
    input logic                                rd_ready,
    input logic [            `HYL_ENTRY_W-1:0] rd_entry,
    input logic                                read_push,
    input logic                                read_fifo_ready,
    input logic [                         2:0] e_op           [NUM_IDS],
    input logic [                 NUM_IDS-1:0] e_io_ended,
    input logic                                io_end_take,
    input logic [            `HYL_ENTRY_W-1:0] io_end_entry,
    input logic                                comp_ack_take,
    input logic                                slot_retire,
    input logic                                io_retire,
    input logic [                 NUM_ENT-1:0] retire_want,
    input logic [                 NUM_ENT-1:0] pick_retire,
    input logic                                pick_valid_reg,
    input logic [            `HYL_ENTRY_W-1:0] pick_entry_reg,
    input logic                                io_aged_reg,
    input logic                                w_home_write,
    input logic [               `HYL_ID_W-1:0] w_id,
    input logic [                 NUM_IDS-1:0] e_wb_reserved,
    input logic [                 NUM_IDS-1:0] e_comp_mode,
    input logic [                 NUM_IDS-1:0] e_victim_phase,
    input logic [                 NUM_ALL-1:0] e_send_req,
    input logic [                 NUM_IDS-1:0] e_member,
    input logic [             `HYL_WAIT_W-1:0] e_reason       [NUM_IDS],
    input logic [                 NUM_ALL-1:0] e_direct_want,
    input logic [              `HYL_POS_W-1:0] wb_count_reg,
    input logic [              `HYL_POS_W-1:0] snpq_count_reg,
    input logic [              `HYL_POS_W-1:0] set_count_reg,
    input logic                                w_parked,
    input logic [             `HYL_WAIT_W-1:0] w_final_reason,
    input logic [                   SET_W-1:0] w_set,
    input logic                                w_valid,
    input logic                                w_member,
    input logic [             `HYL_WAIT_W-1:0] w_old_reason,
    input logic                                w_held,
    input logic                                w_head,
    input logic                                w_front,
    input logic [                 NUM_IDS-1:0] e_queue_head,
    input logic [                 NUM_IDS-1:0] e_front,
    input logic [              `HYL_POS_W-1:0] e_pos          [NUM_IDS],
    input logic                                front_go,
    input logic                                front_keep,
    input logic [              `HYL_ACT_W-1:0] w_final_act,
    input logic                                w_go,
    input logic                                w_need_wb,
    input logic                                leave_valid,
    input logic [             `HYL_WAIT_W-1:0] leave_reason,
    input logic [              `HYL_POS_W-1:0] leave_pos
);

  // Line lists
  logic two_active;
  logic two_tails;
  logic bad_pred;
  logic shared_pred;

  always_comb begin
    two_active  = 1'b0;
    two_tails   = 1'b0;
    bad_pred    = 1'b0;
    shared_pred = 1'b0;
    for (int i = 0; i < NUM_ALL; i++) begin
      if (e_joined[i] && !e_line_head[i]) begin
        if ((int'(e_pred[i]) >= NUM_ALL) || (int'(e_pred[i]) == i) || !e_joined[e_pred[i]] ||
            (e_line[e_pred[i]] != e_line[i])) begin
          bad_pred = 1'b1;
        end
      end
      for (int j = i + 1; j < NUM_ALL; j++) begin
        if (e_line_head[i] && e_line_head[j] && (e_line[i] == e_line[j])) begin
          two_active = 1'b1;
        end
        if (e_tail[i] && e_tail[j] && (e_line[i] == e_line[j])) begin
          two_tails = 1'b1;
        end
        if (e_joined[i] && !e_line_head[i] && e_joined[j] && !e_line_head[j] &&
            (e_pred[i] == e_pred[j])) begin
          shared_pred = 1'b1;
        end
      end
    end
  end

  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (rst) !two_active)
  else $error("hyl_tracker: two active transactions on one line");

  a_one_tail_per_line :
  assert property (@(posedge clk) disable iff (rst) !two_tails)
  else $error("hyl_tracker: a line list has two tails");

  a_pred_consistent :
  assert property (@(posedge clk) disable iff (rst) !bad_pred)
  else $error("hyl_tracker: a waiting entry's predecessor is not on its line");

  a_one_successor :
  assert property (@(posedge clk) disable iff (rst) !shared_pred)
  else $error("hyl_tracker: two entries wait for the same predecessor");

  // Allocation and retirement
  a_ready_needs_free :
  assert property (@(posedge clk) disable iff (rst) s_req_ready |-> !(&e_valid[NUM_ENT-1:0]))
  else $error("hyl_tracker: request ready with every entry taken");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst)
      !(req_alloc && e_valid[{1'b0, free_index}]) && !(ursp_alloc && e_valid[ursp_slot]))
  else $error("hyl_tracker: an entry or slot allocated while in use");

  a_alloc_report :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid && !(req_alloc && (alloc_entry == {1'b0, free_index})) &&
      !(ursp_alloc && (alloc_entry == ursp_slot)) |-> alloc_entry[5] && alloc_late_reg[alloc_entry[2:0]])
  else $error("hyl_tracker: allocation reported for slot %0d that was not taken", alloc_entry);

  // Writeback buffer entries held ahead of need go to waiters in age order
  a_pool_one_take :
  assert property (@(posedge clk) disable iff (rst) !(pool_take && direct_take))
  else $error("hyl_tracker: two writeback buffer entries taken in one cycle");

  a_pool_not_empty :
  assert property (@(posedge clk) disable iff (rst)
      (pool_take || direct_take) |-> (pool_count_reg != 2'd0))
  else $error("hyl_tracker: writeback buffer entry taken from an empty pool");

  a_pool_age_order :
  assert property (@(posedge clk) disable iff (rst) pool_take |-> !wb_waiters)
  else $error("hyl_tracker: a pass took a writeback buffer entry ahead of a waiter");

  a_drop_not_taken :
  assert property (@(posedge clk) disable iff (rst) w_wb_drop |-> !pool_take)
  else $error("hyl_tracker: a pass gave back one writeback buffer entry and took another");

  // Queue sizes and positions
  localparam int POS_SLOTS = 1 << `HYL_POS_W;

  logic [NUM_ALL-1:0] set_waiter;
  logic [NUM_ALL-1:0] front_outside;
  logic [`HYL_POS_W-1:0] wb_members;
  logic [`HYL_POS_W-1:0] snpq_members;
  logic [POS_SLOTS-1:0] wb_pos_seen;
  logic [POS_SLOTS-1:0] snpq_pos_seen;
  logic wb_pos_twice;
  logic snpq_pos_twice;
  logic [`HYL_POS_W-1:0] w_set_members;
  logic w_set_queued;

  always_comb begin
    wb_members     = '0;
    snpq_members   = '0;
    wb_pos_seen    = '0;
    snpq_pos_seen  = '0;
    wb_pos_twice   = 1'b0;
    snpq_pos_twice = 1'b0;
    w_set_members  = '0;
    w_set_queued   = 1'b0;
    for (int i = 0; i < NUM_ALL; i++) begin
      set_waiter[i]    = e_member[i] && (e_reason[i] == `HYL_WAIT_SET);
      front_outside[i] = e_front[i] && !set_waiter[i];
      if (e_member[i] && (e_reason[i] == `HYL_WAIT_WB)) begin
        wb_members++;
        if (wb_pos_seen[e_pos[i]]) wb_pos_twice = 1'b1;
        wb_pos_seen[e_pos[i]] = 1'b1;
      end
      if (e_member[i] && (e_reason[i] == `HYL_WAIT_SNPQ)) begin
        snpq_members++;
        if (snpq_pos_seen[e_pos[i]]) snpq_pos_twice = 1'b1;
        snpq_pos_seen[e_pos[i]] = 1'b1;
      end
      if (set_waiter[i] && (e_front[i] || !w_front) && (e_line[i][SET_W-1:0] == w_set)) begin
        w_set_members++;
        if (set_waiter[i]) w_set_queued = 1'b1;
      end
    end
  end

  a_wb_count :
  assert property (@(posedge clk) disable iff (rst) wb_count_reg == wb_members)
  else
    $error(
        "hyl_tracker: writeback queue count %0d, %0d waiters",
        $sampled(wb_count_reg),
        $sampled(wb_members)
    );

  a_snpq_count :
  assert property (@(posedge clk) disable iff (rst) snpq_count_reg == snpq_members)
  else
    $error(
        "hyl_tracker: snoop queue count %0d, %0d waiters",
        $sampled(snpq_count_reg),
        $sampled(snpq_members)
    );

  a_wb_pos :
  assert property (@(posedge clk) disable iff (rst)
      !wb_pos_twice && (wb_pos_seen == (POS_SLOTS'(1) << wb_count_reg) - 1'b1))
  else
    $error(
        "hyl_tracker: writeback queue positions %h with count %0d",
        $sampled(wb_pos_seen),
        $sampled(wb_count_reg)
    );

  a_snpq_pos :
  assert property (@(posedge clk) disable iff (rst)
      !snpq_pos_twice && (snpq_pos_seen == (POS_SLOTS'(1) << snpq_count_reg) - 1'b1))
  else
    $error(
        "hyl_tracker: snoop queue positions %h with count %0d",
        $sampled(snpq_pos_seen),
        $sampled(snpq_count_reg)
    );

  // For a front entry's pass only the set's front entries on the set count
  a_set_count :
  assert property (@(posedge clk) disable iff (rst)
      w_parked && (w_final_reason == `HYL_WAIT_SET) |-> set_count_reg == w_set_members)
  else
    $error(
        "hyl_tracker: set queue count %0d taken in decide, %0d waiters",
        $sampled(set_count_reg),
        $sampled(w_set_members)
    );

  // Only the head of the writeback queue takes a buffer entry directly
  a_one_direct_want :
  assert property (@(posedge clk) disable iff (rst) $onehot0(e_direct_want))
  else $error("hyl_tracker: two entries want a writeback buffer entry directly");

  // Home pass of a filter victim
  a_home_from_reserved :
  assert property (@(posedge clk) disable iff (rst) w_home_write |-> e_wb_reserved[w_id])
  else $error("hyl_tracker: home pass of entry %0d without a writeback buffer entry", w_id);

  a_home_not_sent :
  assert property (@(posedge clk) disable iff (rst)
      (e_send_req[NUM_ENT-1:0] & e_comp_mode[NUM_ENT-1:0] & e_victim_phase[NUM_ENT-1:0]) == '0)
  else $error("hyl_tracker: a victim's writeback buffer entry sent before its home pass");

  // Wait state registered in decide equals the entry's own at the write stage
  a_w_member_live :
  assert property (@(posedge clk) disable iff (rst) w_valid |-> w_member == e_member[w_id])
  else $error("hyl_tracker: queue membership of entry %0d changed after decide", w_id);

  a_w_reason_live :
  assert property (@(posedge clk) disable iff (rst)
      w_valid && w_member |-> w_old_reason == e_reason[w_id])
  else $error("hyl_tracker: wait reason of entry %0d changed after decide", w_id);

  a_w_held_live :
  assert property (@(posedge clk) disable iff (rst)
      w_valid |-> w_held == (e_wb_reserved[w_id] && !e_victim_phase[w_id]))
  else $error("hyl_tracker: held writeback buffer entry of entry %0d changed after decide", w_id);

  a_w_head_live :
  assert property (@(posedge clk) disable iff (rst) w_valid |-> w_head == e_queue_head[w_id])
  else $error("hyl_tracker: queue head bit of entry %0d changed after decide", w_id);

  a_w_front_live :
  assert property (@(posedge clk) disable iff (rst) w_valid |-> w_front == e_front[w_id])
  else $error("hyl_tracker: front place of entry %0d changed after decide", w_id);

  // Set queues. We gather the set waiters and front entries first and compare
  // only those among themselves, because a compare of every pair of ids costs
  // too much in the top-level runs.
  logic [`HYL_ID_W-1:0] set_list[NUM_ALL];
  int set_list_size;
  logic fronts_shared;
  logic front_off_head;
  logic set_pos_twice;
  logic set_pos_out;
  logic [`HYL_ID_W-1:0] set_bad_id;
  logic [SET_W-1:0] set_bad_set;
  logic [`HYL_POS_W-1:0] set_bad_pos;
  logic [`HYL_POS_W-1:0] set_bad_waiters;
  logic set_bad_outside;
  logic [`HYL_ID_W-1:0] front_first_id;
  logic [`HYL_ID_W-1:0] front_second_id;
  logic [`HYL_ID_W-1:0] front_behind_id;

  always_comb begin
    set_list_size = 0;
    for (int i = 0; i < NUM_ALL; i++) begin
      set_list[i] = '0;
      if (set_waiter[i] || e_front[i]) begin
        set_list[set_list_size] = `HYL_ID_W'(i);
        set_list_size++;
      end
    end
  end

  always_comb begin
    fronts_shared   = 1'b0;
    front_off_head  = 1'b0;
    set_pos_twice   = 1'b0;
    set_pos_out     = 1'b0;
    set_bad_id      = '0;
    set_bad_set     = '0;
    set_bad_pos     = '0;
    set_bad_waiters = '0;
    set_bad_outside = 1'b0;
    front_first_id  = '0;
    front_second_id = '0;
    front_behind_id = '0;
    for (int a = 0; a < set_list_size; a++) begin
      automatic logic [`HYL_ID_W-1:0] id = set_list[a];
      automatic logic [SET_W-1:0] entry_set = e_line[id][SET_W-1:0];
      automatic logic [`HYL_POS_W-1:0] waiters = '0;
      automatic logic outside = 1'b0;
      automatic logic twice = 1'b0;
      automatic logic out;

      for (int b = 0; b < set_list_size; b++) begin
        automatic logic [`HYL_ID_W-1:0] other = set_list[b];
        if ((b != a) && (e_line[other][SET_W-1:0] == entry_set)) begin
          if (e_front[id] && e_front[other] && !fronts_shared) begin
            fronts_shared   = 1'b1;
            front_first_id  = id;
            front_second_id = other;
          end
          if (set_waiter[id] && set_waiter[other] && (e_pos[other] == e_pos[id])) twice = 1'b1;
        end
        if (e_line[other][SET_W-1:0] == entry_set) begin
          if (set_waiter[other]) waiters++;
          if (front_outside[other]) outside = 1'b1;
        end
      end

      out = e_pos[id] >= waiters;
      if (set_waiter[id] && e_front[id] && (e_pos[id] != '0) && !front_off_head) begin
        front_off_head  = 1'b1;
        front_behind_id = id;
      end
      if (set_waiter[id] && (twice || out) && !set_pos_twice && !set_pos_out) begin
        set_bad_id      = id;
        set_bad_set     = entry_set;
        set_bad_pos     = e_pos[id];
        set_bad_waiters = waiters;
        set_bad_outside = outside;
      end
      if (set_waiter[id] && twice) set_pos_twice = 1'b1;
      if (set_waiter[id] && out) set_pos_out = 1'b1;
    end
  end

  a_one_front_per_set :
  assert property (@(posedge clk) disable iff (rst) !fronts_shared)
  else
    $error(
        "hyl_tracker: entries %0d and %0d are both front entries of set %h",
        $sampled(front_first_id),
        $sampled(front_second_id),
        $sampled(e_line[front_first_id][SET_W-1:0])
    );

  a_front_first :
  assert property (@(posedge clk) disable iff (rst) !front_off_head)
  else
    $error(
        "hyl_tracker: front entry %0d waits on its set at position %0d",
        $sampled(front_behind_id),
        $sampled(e_pos[front_behind_id])
    );

  // Exactly 0 to n-1, whether or not a front entry waits outside the queue
  a_set_pos_unique :
  assert property (@(posedge clk) disable iff (rst) !set_pos_twice)
  else
    $error(
        "hyl_tracker: entry %0d shares position %0d with another waiter of set %h",
        $sampled(set_bad_id),
        $sampled(set_bad_pos),
        $sampled(set_bad_set)
    );

  a_set_pos_span :
  assert property (@(posedge clk) disable iff (rst) !set_pos_out)
  else
    $error(
        "hyl_tracker: entry %0d at position %0d of set %h, with %0d waiters and front outside %0d",
        $sampled(set_bad_id),
        $sampled(set_bad_pos),
        $sampled(set_bad_set),
        $sampled(set_bad_waiters),
        $sampled(set_bad_outside)
    );

  // Departures
  logic w_set_member;
  assign w_set_member = w_member && (w_old_reason == `HYL_WAIT_SET);

  // A slot stays the front entry through its claim of the victim writer and
  // the passes that write nothing until it takes its way
  a_front_keep :
  assert property (@(posedge clk) disable iff (rst)
      front_keep == (w_valid && w_id[`HYL_ID_W-1] && (w_final_act == `HYL_ACT_NOP) &&
      (w_front || (w_go && w_need_wb))))
  else $error("hyl_tracker: front kept %0d for entry %0d", $sampled(front_keep), $sampled(w_id));

  a_front_go :
  assert property (@(posedge clk) disable iff (rst)
      front_go == (w_valid && w_front && !w_set_member && !w_parked && !front_keep))
  else $error("hyl_tracker: set departure %0d for entry %0d", $sampled(front_go), $sampled(w_id));

  c_slot_front_claim :
  cover property (@(posedge clk) disable iff (rst) front_keep && !w_front);

  // A leave names the leaver's own queue and place
  a_leave_pos :
  assert property (@(posedge clk) disable iff (rst)
      leave_valid |-> (direct_take ? ((leave_reason == `HYL_WAIT_WB) && (leave_pos == '0)) :
      ((leave_reason == e_reason[w_id]) && (leave_pos == e_pos[w_id]))))
  else
    $error(
        "hyl_tracker: leave of queue %0d at position %0d for entry %0d",
        $sampled(leave_reason),
        $sampled(leave_pos),
        $sampled(w_id)
    );

  c_front_rejoins_set :
  cover property (@(posedge clk) disable iff (rst)
      w_valid && w_front && !w_set_member && w_parked && (w_final_reason == `HYL_WAIT_SET));

  c_front_goes_before_waiters :
  cover property (@(posedge clk) disable iff (rst) front_go && w_set_queued);

  c_leave_behind_head :
  cover property (@(posedge clk) disable iff (rst) leave_valid && (leave_pos != '0));

  // A slot taken beside a request asks for no pass before its report

  a_no_pass_before_report :
  assert property (@(posedge clk) disable iff (rst)
      (req_want[NUM_ALL-1:NUM_ENT] & alloc_late_reg) == '0)
  else $error("hyl_tracker: a slot asked for a pass before its allocation was reported");

  a_entry_count :
  assert property (@(posedge clk) disable iff (rst) $countones(e_valid[NUM_ENT-1:0]) <= NUM_ENT)
  else $error("hyl_tracker: more than %0d entries in use", NUM_ENT);

  // IoCommit and IoCancel come once, to an I/O write in flight
  a_io_end_entry :
  assert property (@(posedge clk) disable iff (rst)
      io_end_take |-> e_valid[{1'b0, io_end_entry}] && !e_io_ended[{1'b0, io_end_entry}] &&
      ((e_op[{1'b0, io_end_entry}] == `HYL_REQ_IO_WRITE_PART) ||
       (e_op[{1'b0, io_end_entry}] == `HYL_REQ_IO_WRITE_FULL)))
  else
    $error("hyl_tracker: IoCommit or IoCancel for entry %0d, which has no I/O write", io_end_entry);

  a_one_retirement :
  assert property (@(posedge clk) disable iff (rst) $countones(
      {comp_ack_take, slot_retire, io_retire}
  ) <= 1)
  else $error("hyl_tracker: two retirements in one cycle");

  a_retire_valid :
  assert property (@(posedge clk) disable iff (rst) retire_valid |-> e_valid[retire_entry])
  else $error("hyl_tracker: entry %0d retired while free", retire_entry);

  // I/O and maintenance retirement through the registered pick
  logic pick_one;
  logic pick_wanted;
  assign pick_one = $onehot0(pick_retire) && (io_retire == (|pick_retire));
  assign pick_wanted = retire_want[pick_entry_reg];

  logic [`HYL_ENTRY_W-1:0] last_retired;

  always_ff @(posedge clk) begin
    last_retired <= pick_entry_reg;
  end

  a_pick_retire_one :
  assert property (@(posedge clk) disable iff (rst) pick_one)
  else $error("hyl_tracker: pick retirement vector %h with io_retire %0d", pick_retire, io_retire);

  a_pick_retire_wants :
  assert property (@(posedge clk) disable iff (rst)
      io_retire |-> pick_wanted && ((pick_retire & ~retire_want) == '0))
  else $error("hyl_tracker: entry %0d retired through the pick without wanting to", pick_entry_reg);

  a_pick_not_free :
  assert property (@(posedge clk) disable iff (rst) io_retire |-> e_valid[{1'b0, pick_entry_reg}])
  else $error("hyl_tracker: the pick retired free entry %0d", pick_entry_reg);

  // A held pick never goes stale, and the entry it retired wants nothing in
  // the next cycle, so the next pick has no older entry to skip
  a_pick_live :
  assert property (@(posedge clk) disable iff (rst) pick_valid_reg |-> pick_wanted)
  else $error("hyl_tracker: the pick holds entry %0d, which wants nothing", pick_entry_reg);

  a_retired_wants_nothing :
  assert property (@(posedge clk) disable iff (rst) io_retire |=> !retire_want[last_retired])
  else $error("hyl_tracker: entry %0d still wants to retire after it retired", last_retired);

  a_pick_patience :
  assert property (@(posedge clk) disable iff (rst) io_aged_reg |-> io_retire)
  else $error("hyl_tracker: the pick of entry %0d waited a second cycle", pick_entry_reg);

  // Each pick retires within two cycles and the picks go round-robin, so an
  // entry waits for at most NUM_ENT - 1 others and the cycle of its own load
  localparam int RETIRE_BOUND = 2 * NUM_ENT + 1;
  logic [7:0] retire_wait[NUM_ENT];
  logic retire_late;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_ENT; i++) begin
      if (rst || !retire_want[i] || pick_retire[i]) retire_wait[i] <= '0;
      else if (retire_wait[i] != '1) retire_wait[i] <= retire_wait[i] + 1'b1;
    end
  end

  always_comb begin
    retire_late = 1'b0;
    for (int i = 0; i < NUM_ENT; i++) begin
      if (retire_want[i] && (int'(retire_wait[i]) > RETIRE_BOUND)) retire_late = 1'b1;
    end
  end

  a_retire_bound :
  assert property (@(posedge clk) disable iff (rst) !retire_late)
  else $error("hyl_tracker: an entry waited more than %0d cycles to retire", RETIRE_BOUND);

  c_pick_waits :
  cover property (@(posedge clk) disable iff (rst) io_aged_reg);

  // Snoop responses
  a_snoop_count :
  assert property (@(posedge clk) disable iff (rst)
      snp_resp_take |-> (e_snp_count[{1'b0, srsp_entry}] != 4'd0))
  else $error("hyl_tracker: snoop response count of entry %0d underflows", srsp_entry);

  // Buffer reads for read data are never refused
  a_out_rd_taken :
  assert property (@(posedge clk) disable iff (rst) out_rd_valid |-> out_rd_ready)
  else $error("hyl_tracker: read-data buffer read refused");

  // Handshakes
  a_drsp_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_drsp_valid && !m_drsp_ready |=> m_drsp_valid && $stable(
      m_drsp_flit
  ))
  else $error("hyl_tracker: response flit changed before it was taken");

  a_read_stable :
  assert property (@(posedge clk) disable iff (rst) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_entry
  ))
  else $error("hyl_tracker: memory read changed before it was taken");

  a_read_queue_room :
  assert property (@(posedge clk) disable iff (rst) read_push |-> read_fifo_ready)
  else $error("hyl_tracker: memory read queue overflow");

  c_request_waits :
  cover property (@(posedge clk) disable iff (rst) s_req_valid && !s_req_ready);

endmodule

bind hyl_tracker hyl_tracker_chk #(
    .SET_W(SET_W)
) u_hyl_tracker_chk (
    .clk            (clk),
    .rst            (rst),
    .e_valid        (e_valid),
    .e_line         (e_line),
    .e_joined       (e_joined),
    .e_tail         (e_tail),
    .e_line_head    (e_line_head),
    .e_pred         (e_pred),
    .e_snp_count    (e_snp_count),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .alloc_valid    (alloc_valid),
    .alloc_entry    (alloc_entry),
    .req_alloc      (entry_alloc),
    .free_index     (free_index),
    .ursp_alloc     (ursp_alloc),
    .ursp_slot      (ursp_slot),
    .alloc_late_reg (alloc_late_reg),
    .free_late_reg  (free_late_reg),
    .req_want       (req_want),
    .pool_take      (pool_take),
    .direct_take    (direct_take),
    .pool_count_reg (pool_count_reg),
    .wb_waiters     (wb_waiters),
    .w_wb_drop      (w_wb_drop),
    .retire_valid   (retire_valid),
    .retire_entry   (retire_entry),
    .snp_resp_take  (snp_resp_take),
    .srsp_entry     (srsp_entry),
    .out_rd_valid   (out_rd_valid),
    .out_rd_ready   (out_rd_ready),
    .m_drsp_valid   (m_drsp_valid),
    .m_drsp_ready   (m_drsp_ready),
    .m_drsp_flit    (m_drsp_flit),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_entry       (rd_entry),
    .read_push      (read_push),
    .read_fifo_ready(read_fifo_ready),
    .e_op           (e_op),
    .e_io_ended     (e_io_ended),
    .io_end_take    (io_end_take),
    .io_end_entry   (io_end_entry),
    .comp_ack_take  (comp_ack_take),
    .slot_retire    (slot_retire),
    .io_retire      (io_retire),
    .retire_want    (late_retire_want),
    .pick_retire    (pick_retire),
    .pick_valid_reg (pick_valid_reg),
    .pick_entry_reg (pick_entry_reg),
    .io_aged_reg    (io_aged_reg),
    .w_home_write   (w_home_write),
    .w_id           (w_id),
    .e_wb_reserved  (e_wb_reserved),
    .e_comp_mode    (e_comp_mode),
    .e_victim_phase (e_victim_phase),
    .e_send_req     (e_send_req),
    .e_member       (e_member),
    .e_reason       (e_reason),
    .e_direct_want  (e_direct_want),
    .wb_count_reg   (wb_count),
    .snpq_count_reg (snpq_count),
    .set_count_reg  (set_count),
    .w_parked       (w_parked),
    .w_final_reason (w_final_reason),
    .w_set          (w_set),
    .w_valid        (w_valid),
    .w_member       (w_member_reg),
    .w_old_reason   (w_old_reason_reg),
    .w_held         (w_held_reg),
    .w_head         (w_head_reg),
    .w_front        (w_front_reg),
    .e_queue_head   (e_queue_head),
    .e_front        (e_front),
    .e_pos          (e_pos),
    .front_go       (front_go),
    .front_keep     (front_keep),
    .w_final_act    (w_final_act),
    .w_go           (w_go),
    .w_need_wb      (w_need_wb),
    .leave_valid    (leave_valid),
    .leave_reason   (leave_reason),
    .leave_pos      (leave_pos)
);
