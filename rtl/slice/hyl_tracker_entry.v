`include "hyl_defs.vh"

// One tracker entry, or one core's writeback slot (IS_WB). A request joins its
// line's list when it arrives and a slot at its first pass. Either waits for
// its predecessor, then runs its transaction as a series of tag pipeline
// passes. An entry that cannot go on waits in a resource queue, where its
// position only ever counts down, so waiters of one set, of the writeback
// buffer or of the snoop queue are served in the order they first waited.
// A waiter that leaves the head of its set's queue for a writeback buffer
// entry or a snoop queue place keeps its age in the set. It comes back ahead
// of the set's other waiters and, if it must wait for a way again, rejoins
// the queue behind the entries that came back before it.
// A maintenance transaction runs its line like a victim: its snoops and the
// read of a dirty LLC copy fill its writeback buffer entry, a last pass
// writes the tag and commits, and the entry retires once the buffer entry
// has been sent or cancelled.
module hyl_tracker_entry #(
    parameter IS_WB   = 0,
    parameter SET_W   = `HYL_SET_W,
    parameter NUM_IDS = 1 << `HYL_ID_W
) (
    input wire clk,
    input wire rst,

    // Allocation
    input wire                    alloc_valid,
    input wire [ `HYL_LINE_W-1:0] alloc_line,
    input wire [`HYL_AGENT_W-1:0] alloc_agent,
    input wire [ `HYL_TXID_W-1:0] alloc_txid,
    input wire [             2:0] alloc_op,
    input wire [  `HYL_COS_W-1:0] alloc_cos,
    input wire                    alloc_generation,
    input wire                    wb_beat_valid,
    input wire                    wb_beat,

    // Pass issue and line list
    input wire                 arb_take,
    input wire                 arrival_head,
    input wire [`HYL_ID_W-1:0] arrival_pred,
    input wire                 join_valid,
    input wire                 join_head,
    input wire [`HYL_ID_W-1:0] join_pred,
    input wire                 untail,
    input wire [  NUM_IDS-1:0] retire_hot,

    // Pass result
    input wire                   w_take,
    input wire [ `HYL_ACT_W-1:0] w_act,
    input wire [`HYL_WAIT_W-1:0] w_reason,
    input wire                   w_retry,
    input wire [            1:0] w_grant,
    input wire                   w_deliver,
    input wire                   w_comp,
    input wire                   w_commit,
    input wire [ `HYL_WAY_W-1:0] w_way,
    input wire                   w_lock,
    input wire [            3:0] w_snp_count,
    input wire                   w_vict,
    input wire                   w_vict_snoop,
    input wire                   w_vict_dirty,
    input wire                   w_wb_take,
    input wire                   w_wb_drop,
    input wire [  `HYL_WB_W-1:0] w_wb_index,
    input wire                   w_mem_read,
    input wire [ `HYL_POS_W-1:0] join_pos,
    input wire                   w_set_free,
    input wire                   v_take,
    input wire [            3:0] v_snp_count,

    // Resource queues and wake-up
    input wire                   leave_valid,
    input wire [`HYL_WAIT_W-1:0] leave_reason,
    input wire [ `HYL_POS_W-1:0] leave_pos,
    input wire [      SET_W-1:0] leave_set,
    input wire                   set_push,
    input wire                   front_go,
    input wire                   front_keep,
    input wire                   rel_valid,
    input wire [      SET_W-1:0] rel_set,
    input wire                   mask_update,
    input wire                   wb_direct_take,
    input wire                   snpq_avail,

    // Transaction events
    input wire srsp_take,
    input wire srsp_data,
    input wire srsp_dirty,
    input wire srsp_kept,
    input wire sdat_take,
    input wire sdat_beat,
    input wire mem_done,
    input wire mem_err,
    input wire vread_done,
    input wire wb_req_ack,
    input wire arr_beat0,
    input wire ddat_take,
    input wire comp_sent,
    input wire commit_take,
    input wire commit_err,
    input wire comp_ack,
    input wire slot_done,
    input wire io_end_take,
    input wire io_cancel,
    input wire io_retire,

    // State seen by the tracker and the pipeline
    output wire                    valid,
    output wire [ `HYL_LINE_W-1:0] line,
    output wire [`HYL_AGENT_W-1:0] agent,
    output wire [ `HYL_TXID_W-1:0] txid,
    output wire [             2:0] op,
    output wire [  `HYL_COS_W-1:0] cos,
    output wire                    list_tail,
    output wire                    joined,
    output wire                    line_head,
    output wire [   `HYL_ID_W-1:0] pred,
    output wire [             3:0] snoop_count,
    output wire                    holds,
    output wire [  `HYL_WAY_W-1:0] way,
    output wire                    want,
    output wire [ `HYL_PASS_W-1:0] kind,
    output wire [             1:0] pass_class,
    output wire                    generation,
    output wire [ `HYL_DUSE_W-1:0] duse,
    output wire                    member,
    output wire [ `HYL_WAIT_W-1:0] reason,
    output wire [  `HYL_POS_W-1:0] position,
    output wire                    queue_head,
    output wire                    set_front,
    output wire                    victim_phase,
    output wire                    active,
    output wire                    ddat_ready,
    output wire                    comp_pend,
    output wire                    wb_send_req,
    output wire                    wb_cancel_req,
    output wire [   `HYL_WB_W-1:0] wb_index,
    output wire                    wb_reserved,
    output wire                    wb_direct_want,
    output wire                    ack_block,
    output wire                    snp_data,
    output wire                    snp_dirty,
    output wire                    snp_kept,
    output wire                    comp_mode,
    output wire                    fill_err,
    output wire [             1:0] grant,
    output wire                    retire_req,
    output wire                    io_ended,
    output wire                    io_retire_want
);

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_LINE = 3'd1;
  localparam [2:0] ST_READY = 3'd2;
  localparam [2:0] ST_PARKED = 3'd3;
  localparam [2:0] ST_ACTIVE = 3'd4;
  localparam [2:0] ST_HELD = 3'd5;
  // Ready or parked, and older than every waiter of its set that is not a
  // front entry itself
  localparam [2:0] ST_FRONT_READY = 3'd6;
  localparam [2:0] ST_FRONT_PARKED = 3'd7;

  localparam [1:0] PH_SNOOP = 2'd0;
  localparam [1:0] PH_MISS = 2'd1;
  localparam [1:0] PH_GRANTED = 2'd2;

  // Control state
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [1:0] phase_reg;
  reg [1:0] phase_next;
  reg inflight_reg;
  reg inflight_next;
  reg joined_reg;
  reg joined_next;
  reg tail_reg;
  reg tail_next;
  reg [`HYL_ID_W-1:0] pred_reg;
  reg [`HYL_ID_W-1:0] pred_next;
  reg holds_reg;
  reg holds_next;
  reg member_reg;
  reg member_next;
  reg [`HYL_WAIT_W-1:0] reason_reg;
  reg [`HYL_WAIT_W-1:0] reason_next;
  reg [`HYL_POS_W-1:0] pos_reg;
  reg [`HYL_POS_W-1:0] pos_next;
  reg [3:0] snp_count_reg;
  reg [3:0] snp_count_next;
  reg snp_data_reg;
  reg snp_data_next;
  reg snp_dirty_reg;
  reg snp_dirty_next;
  reg snp_kept_reg;
  reg snp_kept_next;
  reg [1:0] beats_reg;
  reg [1:0] beats_next;
  reg comp_mode_reg;
  reg comp_mode_next;
  reg vict_reg;
  reg vict_next;
  reg vict_wait_reg;
  reg vict_wait_next;
  reg vict_dirty_reg;
  reg vict_dirty_next;
  reg vict_read_reg;
  reg vict_read_next;
  reg vict_data_reg;
  reg vict_data_next;
  reg wb_res_reg;
  reg wb_res_next;
  reg mem_wait_reg;
  reg mem_wait_next;
  reg mem_err_reg;
  reg mem_err_next;
  reg ddat_ready_reg;
  reg ddat_ready_next;
  reg comp_pend_reg;
  reg comp_pend_next;
  reg commit_pend_reg;
  reg commit_pend_next;
  reg fix_pend_reg;
  reg fix_pend_next;
  reg io_end_reg;
  reg io_end_next;

  // Transaction fields
  reg [`HYL_LINE_W-1:0] line_reg;
  reg [`HYL_AGENT_W-1:0] agent_reg;
  reg [2:0] op_reg;

  wire [SET_W-1:0] set = line_reg[SET_W-1:0];
  wire busy = state_reg != ST_FREE;
  wire front = (state_reg == ST_FRONT_READY) || (state_reg == ST_FRONT_PARKED);
  wire ready_state = (state_reg == ST_READY) || (state_reg == ST_FRONT_READY);
  wire parked_state = (state_reg == ST_PARKED) || (state_reg == ST_FRONT_PARKED);
  wire is_eviction = (IS_WB != 0);
  wire evict_clean = op_reg[1:0] == `HYL_URSP_EVICT_CLEAN;
  wire slot_data_in = evict_clean || (beats_reg == 2'b11);
  wire pred_retires = retire_hot[pred_reg];
  wire data_in = !snp_data_reg || (beats_reg == 2'b11);
  wire victim_settled = vict_reg && !vict_wait_reg && (snp_count_reg == 4'd0) && data_in;
  wire snoop_dirty_data = snp_dirty_reg && snp_data_reg;

  // A filter victim with a home pass (comp_mode in a miss) has its dirty
  // snoop data written into its own LLC way first. The writeback buffer entry
  // then takes a dirty fill way, read by a VICT pass, or is cancelled.
  wire victim_home = comp_mode_reg && (state_reg == ST_ACTIVE) && (phase_reg == PH_MISS);
  wire victim_out = victim_settled && !victim_home;
  wire vict_send = victim_out && wb_res_reg && (snoop_dirty_data || vict_data_reg);
  wire vict_read_needed = victim_out && vict_dirty_reg && !snoop_dirty_data && !vict_read_reg;
  wire vict_quiet = victim_out && !vict_send && !vict_read_needed && !vict_read_reg;
  wire vict_cancel = vict_quiet && wb_res_reg;

  // Maintenance: the last pass waits for the victim data and goes before the
  // send, because a clean may write the LLC from the writeback buffer slot
  wire is_maint = (IS_WB == 0) && (agent_reg == `HYL_MAINT_AGENT);
  wire maint_clean = op_reg == `HYL_REQ_MAINT_CLEAN;
  wire maint_last_ready = !vict_reg ||
      (victim_settled && !vict_read_needed && (!vict_read_reg || vict_data_reg));
  wire send_phase = is_maint ? (phase_reg == PH_GRANTED) : (phase_reg == PH_MISS);

  wire is_io = !is_eviction && op_reg[2] && !is_maint;
  wire is_io_read = is_io && (op_reg[1:0] == 2'b00);
  wire is_io_write = is_io && (op_reg[1:0] != 2'b00);
  wire is_read_op = (op_reg == `HYL_REQ_READ_SHARED) || (op_reg == `HYL_REQ_READ_UNIQUE) ||
      ((op_reg == `HYL_REQ_UPGRADE) && !comp_mode_reg) || is_io_read ||
      (op_reg == `HYL_REQ_IO_WRITE_PART);
  wire dirty_merge = snp_data_reg && snp_dirty_reg &&
      ((op_reg == `HYL_REQ_READ_SHARED) || is_io_write);

  // An I/O write's line is in once IoCancel, or IoCommit and both its beats,
  // have arrived
  wire io_line_in = comp_mode_reg || (beats_reg == 2'b11);

  // Waiters behind one that leaves the same queue move up
  wire set_member = member_reg && (reason_reg == `HYL_WAIT_SET);
  wire leave_same = member_reg && leave_valid && (leave_reason == reason_reg) &&
      (!set_member || (leave_set == set)) && (pos_reg > leave_pos);
  wire [`HYL_POS_W-1:0] pos_after_leave = leave_same ? pos_reg - 1'b1 : pos_reg;
  // A front entry that parks on the set again goes ahead of this one
  wire pushed = set_member && !front && set_push && (leave_set == set);
  wire head_now = member_reg && (pos_after_leave == {`HYL_POS_W{1'b0}});
  // A front entry that goes on may leave the ways its class held back
  wire set_event = (rel_valid && (rel_set == set)) || mask_update ||
      (front_go && (leave_set == set));
  // The head of the writeback buffer queue wakes holding its entry
  wire wake = (head_now && (((reason_reg == `HYL_WAIT_SET) && (set_event || (leave_same &&
      (pos_reg == 6'd1)))) || ((reason_reg == `HYL_WAIT_SNPQ) && snpq_avail))) || wb_direct_take;

  // Pass request
  reg want_comb;
  reg [`HYL_PASS_W-1:0] kind_comb;
  reg [1:0] class_comb;
  reg [`HYL_DUSE_W-1:0] duse_comb;

  always @(*) begin
    want_comb  = 1'b0;
    kind_comb  = `HYL_PASS_REQ;
    class_comb = 2'd2;
    duse_comb  = `HYL_DUSE_NONE;
    if (!inflight_reg) begin
      if (ready_state) begin
        if (is_eviction) begin
          want_comb  = slot_data_in;
          kind_comb  = `HYL_PASS_EVICT;
          class_comb = 2'd1;
          duse_comb  = evict_clean ? `HYL_DUSE_NONE : `HYL_DUSE_WRITE;
        end else begin
          want_comb = 1'b1;
          duse_comb = is_maint ? `HYL_DUSE_NONE : `HYL_DUSE_READ;
        end
      end else if (state_reg == ST_ACTIVE) begin
        class_comb = 2'd0;
        case (phase_reg)
          PH_SNOOP: begin
            want_comb = (snp_count_reg == 4'd0) && data_in;
            kind_comb = `HYL_PASS_SNPDONE;
            if (dirty_merge) begin
              duse_comb = `HYL_DUSE_WRITE;
            end else if (!snp_data_reg && is_read_op) begin
              duse_comb = `HYL_DUSE_READ;
            end
          end
          PH_MISS: begin
            if (vict_read_needed) begin
              want_comb = 1'b1;
              kind_comb = `HYL_PASS_VICT;
              duse_comb = `HYL_DUSE_READ;
            end else if (is_maint) begin
              want_comb = maint_last_ready;
              kind_comb = `HYL_PASS_FILL;
              duse_comb = (maint_clean && vict_reg && snoop_dirty_data) ? `HYL_DUSE_WRITE :
                  `HYL_DUSE_NONE;
            end else if (victim_home) begin
              want_comb = victim_settled;
              kind_comb = vict_read_reg ? `HYL_PASS_VICT : `HYL_PASS_SNPDONE;
              duse_comb = vict_read_reg ? `HYL_DUSE_READ : snoop_dirty_data ? `HYL_DUSE_WRITE :
                  `HYL_DUSE_NONE;
            end else begin
              want_comb = !mem_wait_reg && !vict_reg;
              kind_comb = `HYL_PASS_FILL;
              duse_comb = (mem_err_reg || is_io_read) ? `HYL_DUSE_NONE : `HYL_DUSE_WRITE;
            end
          end
          default: begin
            // The FIX pass also ends an I/O write, writing its line unless cancelled
            want_comb = fix_pend_reg && !commit_pend_reg && (!is_io_write || io_line_in);
            kind_comb = `HYL_PASS_FIX;
            if (is_io_write && !comp_mode_reg) begin
              duse_comb = `HYL_DUSE_WRITE;
            end
          end
        endcase
      end
    end
  end

  // Next state
  always @(*) begin
    state_next       = state_reg;
    phase_next       = phase_reg;
    inflight_next    = inflight_reg;
    joined_next      = joined_reg;
    tail_next        = tail_reg;
    pred_next        = pred_reg;
    holds_next       = holds_reg;
    member_next      = member_reg;
    reason_next      = reason_reg;
    pos_next         = pushed ? pos_reg + 1'b1 : pos_after_leave;
    snp_count_next   = snp_count_reg;
    snp_data_next    = snp_data_reg;
    snp_dirty_next   = snp_dirty_reg;
    snp_kept_next    = snp_kept_reg;
    beats_next       = beats_reg;
    comp_mode_next   = comp_mode_reg;
    vict_next        = vict_reg;
    vict_wait_next   = vict_wait_reg;
    vict_dirty_next  = vict_dirty_reg;
    vict_read_next   = vict_read_reg;
    vict_data_next   = vict_data_reg;
    wb_res_next      = wb_res_reg;
    mem_wait_next    = mem_wait_reg;
    mem_err_next     = mem_err_reg;
    ddat_ready_next  = ddat_ready_reg;
    comp_pend_next   = comp_pend_reg;
    commit_pend_next = commit_pend_reg;
    fix_pend_next    = fix_pend_reg;
    io_end_next      = io_end_reg;

    // Writeback data lands before or after its header
    if (wb_beat_valid) begin
      beats_next[wb_beat] = 1'b1;
    end

    if (arb_take) begin
      inflight_next = 1'b1;
    end

    // Line list
    if (join_valid) begin
      joined_next = 1'b1;
      tail_next   = 1'b1;
      pred_next   = join_pred;
      if (!join_head) begin
        state_next = ST_LINE;
      end
    end
    if (untail) begin
      tail_next = 1'b0;
    end
    if ((state_reg == ST_LINE) && pred_retires) begin
      state_next = ST_READY;
    end

    // Waiting in a resource queue
    if (wake && parked_state) begin
      state_next = front ? ST_FRONT_READY : ST_READY;
    end
    if (wake && (state_reg == ST_HELD)) begin
      state_next = ST_ACTIVE;
    end

    // Pass result
    if (w_take) begin
      inflight_next = 1'b0;
      if (w_act != `HYL_ACT_PARK) begin
        member_next = 1'b0;
      end
      if (front || front_keep) begin
        state_next = front_keep ? ST_FRONT_READY : ST_READY;
      end
      case (w_act)
        `HYL_ACT_PARK: begin
          // A completion pass held for a writeback buffer entry or a snoop
          // queue place comes back as the same pass. As a request pass it
          // would decide again from a filter state that the hold left unwritten.
          // A request pass held while no waiter of its set is ahead of it
          // becomes a front entry, and stays one until it goes on.
          if ((state_reg == ST_ACTIVE) && (w_reason != `HYL_WAIT_SET)) begin
            state_next = ST_HELD;
          end else if (front || ((w_reason != `HYL_WAIT_SET) &&
                       ((set_member && (pos_reg == {`HYL_POS_W{1'b0}})) || w_set_free))) begin
            state_next = w_retry ? ST_FRONT_READY : ST_FRONT_PARKED;
          end else begin
            state_next = w_retry ? ST_READY : ST_PARKED;
          end
          member_next = 1'b1;
          reason_next = w_reason;
          if (!member_reg || (reason_reg != w_reason)) begin
            pos_next = join_pos;
          end
        end
        `HYL_ACT_GRANT: begin
          state_next       = ST_ACTIVE;
          phase_next       = PH_GRANTED;
          ddat_ready_next  = w_deliver;
          comp_pend_next   = w_comp;
          commit_pend_next = w_commit;
          fix_pend_next    = 1'b0;
          if (w_lock) begin
            holds_next = 1'b1;
          end
          // The slot takes the I/O write's own line next
          if (is_io_write) begin
            beats_next = 2'b00;
          end
        end
        `HYL_ACT_SNOOP: begin
          state_next     = ST_ACTIVE;
          phase_next     = PH_SNOOP;
          snp_count_next = w_snp_count;
          snp_data_next  = 1'b0;
          snp_dirty_next = 1'b0;
          snp_kept_next  = 1'b0;
          beats_next     = 2'b00;
          comp_mode_next = w_comp;
          holds_next     = w_lock;
        end
        `HYL_ACT_MISS: begin
          // The VICT pass after a home pass enters MISS again with its data
          // read launched and the memory read possibly still out
          state_next      = ST_ACTIVE;
          phase_next      = PH_MISS;
          holds_next      = w_lock;
          snp_count_next  = is_maint ? w_snp_count : 4'd0;
          snp_data_next   = 1'b0;
          snp_dirty_next  = 1'b0;
          beats_next      = 2'b00;
          vict_next       = w_vict;
          vict_wait_next  = w_vict_snoop;
          vict_dirty_next = w_vict_dirty;
          vict_read_next  = victim_home;
          vict_data_next  = 1'b0;
          wb_res_next     = w_wb_take || wb_res_reg;
          mem_wait_next   = w_mem_read || (victim_home && mem_wait_reg);
          mem_err_next    = victim_home && mem_err_reg;
          comp_mode_next  = w_comp;
        end
        `HYL_ACT_DONE: begin
          if (victim_home) begin
            comp_mode_next = vict_dirty_reg;
            vict_read_next = vict_dirty_reg;
            snp_data_next  = 1'b0;
            snp_dirty_next = 1'b0;
          end else if (phase_reg == PH_MISS) begin
            vict_read_next = 1'b1;
          end else begin
            fix_pend_next = 1'b0;
          end
        end
        default: begin
        end
      endcase
    end

    // Writeback buffer entry taken while waiting, used by the next pass or
    // given back
    if (wb_direct_take) begin
      wb_res_next = 1'b1;
      member_next = 1'b0;
    end
    if (w_take && w_wb_drop) begin
      wb_res_next = 1'b0;
    end

    // Victim entry read back
    if (v_take) begin
      vict_wait_next = 1'b0;
      snp_count_next = v_snp_count;
    end

    // Snoop responses and snoop data
    if (srsp_take) begin
      snp_count_next = snp_count_next - 1'b1;
      if (srsp_data) begin
        snp_data_next = 1'b1;
      end
      if (srsp_dirty) begin
        snp_dirty_next = 1'b1;
      end
      if (srsp_kept) begin
        snp_kept_next = 1'b1;
      end
    end
    if (sdat_take) begin
      beats_next[sdat_beat] = 1'b1;
    end

    // Memory read
    if (mem_done) begin
      mem_wait_next = 1'b0;
      mem_err_next  = mem_err;
    end

    // Victim data in the writeback buffer, or nothing to write
    if (vread_done) begin
      vict_data_next = 1'b1;
    end
    if ((wb_req_ack && (vict_send || vict_cancel)) || (vict_quiet && !wb_res_reg)) begin
      vict_next      = 1'b0;
      vict_read_next = 1'b0;
      vict_data_next = 1'b0;
      wb_res_next    = 1'b0;
    end

    // Delivery
    if (arr_beat0) begin
      ddat_ready_next = 1'b1;
    end
    if (ddat_take) begin
      ddat_ready_next = 1'b0;
    end
    if (comp_sent) begin
      comp_pend_next = 1'b0;
    end
    if (commit_take) begin
      commit_pend_next = 1'b0;
      if (commit_err && !is_io) begin
        fix_pend_next = 1'b1;
      end
    end

    // IoCommit or IoCancel
    if (io_end_take) begin
      io_end_next    = 1'b1;
      fix_pend_next  = 1'b1;
      comp_mode_next = io_cancel;
    end

    // Retirement
    if (comp_ack || slot_done || io_retire) begin
      state_next       = ST_FREE;
      joined_next      = 1'b0;
      tail_next        = 1'b0;
      holds_next       = 1'b0;
      member_next      = 1'b0;
      inflight_next    = 1'b0;
      ddat_ready_next  = 1'b0;
      comp_pend_next   = 1'b0;
      commit_pend_next = 1'b0;
      fix_pend_next    = 1'b0;
      io_end_next      = 1'b0;
      vict_next        = 1'b0;
      wb_res_next      = 1'b0;
      beats_next       = 2'b00;
    end

    // Writeback slots keep only their list, queue and commit state
    if (is_eviction) begin
      phase_next      = PH_GRANTED;
      holds_next      = 1'b0;
      snp_count_next  = 4'd0;
      snp_data_next   = 1'b0;
      snp_dirty_next  = 1'b0;
      snp_kept_next   = 1'b0;
      comp_mode_next  = 1'b0;
      vict_next       = 1'b0;
      vict_wait_next  = 1'b0;
      vict_dirty_next = 1'b0;
      vict_read_next  = 1'b0;
      vict_data_next  = 1'b0;
      wb_res_next     = 1'b0;
      mem_wait_next   = 1'b0;
      mem_err_next    = 1'b0;
      ddat_ready_next = 1'b0;
      comp_pend_next  = 1'b0;
      fix_pend_next   = 1'b0;
      io_end_next     = 1'b0;
    end

    if (alloc_valid) begin
      state_next       = ST_READY;
      inflight_next    = 1'b0;
      joined_next      = 1'b0;
      tail_next        = 1'b0;
      holds_next       = 1'b0;
      member_next      = 1'b0;
      ddat_ready_next  = 1'b0;
      comp_pend_next   = 1'b0;
      commit_pend_next = 1'b0;
      fix_pend_next    = 1'b0;
      io_end_next      = 1'b0;
      vict_next        = 1'b0;
      wb_res_next      = 1'b0;
      mem_wait_next    = 1'b0;
      comp_mode_next   = 1'b0;
      if (!is_eviction) begin
        beats_next  = 2'b00;
        joined_next = 1'b1;
        tail_next   = 1'b1;
        pred_next   = arrival_pred;
        if (!arrival_head) begin
          state_next = ST_LINE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_FREE;
      phase_reg       <= PH_GRANTED;
      inflight_reg    <= 1'b0;
      joined_reg      <= 1'b0;
      tail_reg        <= 1'b0;
      pred_reg        <= {`HYL_ID_W{1'b0}};
      holds_reg       <= 1'b0;
      member_reg      <= 1'b0;
      reason_reg      <= `HYL_WAIT_SET;
      pos_reg         <= {`HYL_POS_W{1'b0}};
      snp_count_reg   <= 4'd0;
      snp_data_reg    <= 1'b0;
      snp_dirty_reg   <= 1'b0;
      snp_kept_reg    <= 1'b0;
      beats_reg       <= 2'b00;
      comp_mode_reg   <= 1'b0;
      vict_reg        <= 1'b0;
      vict_wait_reg   <= 1'b0;
      vict_dirty_reg  <= 1'b0;
      vict_read_reg   <= 1'b0;
      vict_data_reg   <= 1'b0;
      wb_res_reg      <= 1'b0;
      mem_wait_reg    <= 1'b0;
      mem_err_reg     <= 1'b0;
      ddat_ready_reg  <= 1'b0;
      comp_pend_reg   <= 1'b0;
      commit_pend_reg <= 1'b0;
      fix_pend_reg    <= 1'b0;
      io_end_reg      <= 1'b0;
    end else begin
      state_reg       <= state_next;
      phase_reg       <= phase_next;
      inflight_reg    <= inflight_next;
      joined_reg      <= joined_next;
      tail_reg        <= tail_next;
      pred_reg        <= pred_next;
      holds_reg       <= holds_next;
      member_reg      <= member_next;
      reason_reg      <= reason_next;
      pos_reg         <= pos_next;
      snp_count_reg   <= snp_count_next;
      snp_data_reg    <= snp_data_next;
      snp_dirty_reg   <= snp_dirty_next;
      snp_kept_reg    <= snp_kept_next;
      beats_reg       <= beats_next;
      comp_mode_reg   <= comp_mode_next;
      vict_reg        <= vict_next;
      vict_wait_reg   <= vict_wait_next;
      vict_dirty_reg  <= vict_dirty_next;
      vict_read_reg   <= vict_read_next;
      vict_data_reg   <= vict_data_next;
      wb_res_reg      <= wb_res_next;
      mem_wait_reg    <= mem_wait_next;
      mem_err_reg     <= mem_err_next;
      ddat_ready_reg  <= ddat_ready_next;
      comp_pend_reg   <= comp_pend_next;
      commit_pend_reg <= commit_pend_next;
      fix_pend_reg    <= fix_pend_next;
      io_end_reg      <= io_end_next;
    end
  end

  // Transaction fields
  always @(posedge clk) begin
    if (alloc_valid) begin
      line_reg  <= alloc_line;
      agent_reg <= alloc_agent;
      op_reg    <= alloc_op;
    end
  end

  generate
    if (IS_WB == 0) begin : g_request_fields
      reg [`HYL_TXID_W-1:0] txid_reg;
      reg [`HYL_COS_W-1:0] cos_reg;
      reg [`HYL_WAY_W-1:0] way_reg;
      reg [1:0] grant_reg;
      reg [`HYL_WB_W-1:0] wb_index_reg;
      reg generation_reg;

      always @(posedge clk) begin
        if (alloc_valid) begin
          txid_reg       <= alloc_txid;
          cos_reg        <= alloc_cos;
          generation_reg <= alloc_generation;
        end
        if (w_take && (w_act == `HYL_ACT_GRANT)) begin
          grant_reg <= w_grant;
        end
        if (w_take && w_lock) begin
          way_reg <= w_way;
        end
        if ((w_take && w_wb_take) || wb_direct_take) begin
          wb_index_reg <= w_wb_index;
        end
      end

      assign txid       = txid_reg;
      assign cos        = cos_reg;
      assign way        = way_reg;
      assign grant      = grant_reg;
      assign wb_index   = wb_index_reg;
      assign generation = generation_reg;
    end else begin : g_slot_fields
      // A writeback slot's core is its index, and it holds no way
      assign txid       = {`HYL_TXID_W{1'b0}};
      assign cos        = {`HYL_COS_W{1'b0}};
      assign way        = {`HYL_WAY_W{1'b0}};
      assign grant      = `HYL_GRANT_NONE;
      assign wb_index   = {`HYL_WB_W{1'b0}};
      assign generation = 1'b0;
      wire unused_fields = &{
        1'b0, alloc_txid, alloc_cos, alloc_generation, w_grant, w_way, w_wb_index
      };
    end
  endgenerate

  assign valid = busy;
  assign line = line_reg;
  assign agent = agent_reg;
  assign op = op_reg;
  assign list_tail = joined_reg && tail_reg;
  assign joined = joined_reg;
  assign line_head = joined_reg && (state_reg != ST_LINE) && (state_reg != ST_FREE);
  assign pred = pred_reg;
  assign snoop_count = snp_count_reg;
  assign holds = holds_reg;
  assign want = want_comb;
  assign kind = kind_comb;
  assign pass_class = class_comb;
  assign duse = duse_comb;
  assign member = member_reg;
  assign reason = reason_reg;
  assign position = pos_reg;
  assign queue_head = member_reg && (pos_reg == {`HYL_POS_W{1'b0}});
  assign set_front = front;
  assign victim_phase = (state_reg == ST_ACTIVE) && (phase_reg == PH_MISS);
  assign active = state_reg == ST_ACTIVE;
  assign ddat_ready = ddat_ready_reg;
  // Comp leaves only after its commit, which trails the write stage
  assign comp_pend = comp_pend_reg && !commit_pend_reg;
  assign wb_send_req = (state_reg == ST_ACTIVE) && send_phase && vict_send;
  assign wb_cancel_req = (state_reg == ST_ACTIVE) && send_phase && vict_cancel;
  assign wb_reserved = wb_res_reg;
  assign wb_direct_want = (parked_state || (state_reg == ST_HELD)) && member_reg &&
      (reason_reg == `HYL_WAIT_WB) && (pos_reg == {`HYL_POS_W{1'b0}});
  assign ack_block = commit_pend_reg || fix_pend_reg || inflight_reg;
  assign snp_data = snp_data_reg;
  assign snp_dirty = snp_dirty_reg;
  assign snp_kept = snp_kept_reg;
  assign comp_mode = comp_mode_reg;
  assign fill_err = mem_err_reg;
  assign retire_req = is_maint && (state_reg == ST_ACTIVE) && (phase_reg == PH_GRANTED) &&
      !commit_pend_reg && !vict_reg && !wb_res_reg && !inflight_reg;
  assign io_ended = io_end_reg;
  // Retires once IoDone has left
  assign io_retire_want = io_end_reg && !fix_pend_reg && !comp_pend_reg && !commit_pend_reg &&
      !inflight_reg && (state_reg == ST_ACTIVE);

endmodule
