`include "hyl_defs.vh"

// Transaction tracker: 32 request entries and eight writeback slots (one per
// core). Requests enter a free entry straight from the fabric and join their
// line's ordered list on arrival, and evictions join it at their first pass.
// The tracker also owns the memory read queue, the writeback buffer
// reservations, the victim lines, and the read-data and response senders
// toward the fabric. The slice's maintenance walker is a second source of
// requests, which takes turns with the fabric's.
module hyl_tracker #(
    parameter SLICE_ID = 0,
    parameter SET_W = `HYL_SET_W
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    // Fabric side, upstream
    input  wire                                s_req_valid,
    output wire                                s_req_ready,
    input  wire [ `HYL_AGENT_W+`HYL_REQ_W-1:0] s_req_flit,
    input  wire                                s_ursp_valid,
    output wire                                s_ursp_ready,
    input  wire [`HYL_AGENT_W+`HYL_URSP_W-1:0] s_ursp_flit,
    input  wire                                s_srsp_valid,
    output wire                                s_srsp_ready,
    input  wire [`HYL_AGENT_W+`HYL_SRSP_W-1:0] s_srsp_flit,
    input  wire                                s_udat_valid,
    output wire                                s_udat_ready,
    input  wire [`HYL_AGENT_W+`HYL_UDAT_W-1:0] s_udat_flit,

    // Maintenance transactions
    input  wire                   s_maint_valid,
    output wire                   s_maint_ready,
    input  wire [`HYL_LINE_W-1:0] s_maint_line,
    input  wire                   s_maint_flush,
    output wire                   m_maint_retire,

    // Fabric side, downstream
    output wire                                m_drsp_valid,
    input  wire                                m_drsp_ready,
    output wire [`HYL_AGENT_W+`HYL_DRSP_W-1:0] m_drsp_flit,
    output wire [         `HYL_NUM_AGENTS-1:0] m_ddat_req,
    input  wire                                m_ddat_go,
    input  wire [            `HYL_AGENT_W-1:0] m_ddat_go_agent,
    output wire                                m_ddat_valid,
    output wire [             `HYL_DDAT_W-1:0] m_ddat_flit,

    // Data buffer
    output wire                   core_wr_valid,
    input  wire                   core_wr_ready,
    output wire [`HYL_SLOT_W-1:0] core_wr_slot,
    output wire                   core_wr_beat,
    output wire [`HYL_BEAT_W-1:0] core_wr_data,
    output wire                   out_rd_valid,
    input  wire                   out_rd_ready,
    output wire [`HYL_SLOT_W-1:0] out_rd_slot,
    output wire                   out_rd_beat,
    input  wire                   out_rd_data_valid,
    input  wire [`HYL_BEAT_W-1:0] out_rd_data,
    input  wire                   out_rd_err,

    // Data array events
    input wire                   arr_wr_valid,
    input wire                   arr_wr_beat,
    input wire [`HYL_SLOT_W-1:0] arr_wr_slot,
    input wire                   da_done_valid,
    input wire [`HYL_SLOT_W-1:0] da_done_slot,
    input wire                   write_in_3,

    // Memory handler
    output wire                    rd_valid,
    input  wire                    rd_ready,
    output wire [`HYL_ENTRY_W-1:0] rd_entry,
    output wire [ `HYL_LINE_W-1:0] rd_line,
    input  wire                    rd_done_valid,
    input  wire [`HYL_ENTRY_W-1:0] rd_done_entry,
    input  wire                    rd_done_err,
    input  wire                    wb_alloc_ready,
    input  wire [   `HYL_WB_W-1:0] wb_alloc_index,
    output wire                    wb_alloc_valid,
    output wire                    wb_send_valid,
    output wire [   `HYL_WB_W-1:0] wb_send_index,
    output wire [ `HYL_LINE_W-1:0] wb_send_line,
    output wire                    wb_cancel_valid,
    output wire [   `HYL_WB_W-1:0] wb_cancel_index,

    // Victim writer of the non-inclusive build
    output wire                    vw_reserve_valid,
    output wire [ `HYL_CORE_W-1:0] vw_reserve_slot,
    output wire [   `HYL_WB_W-1:0] vw_wb_index,
    input  wire                    vw_idle,
    input  wire                    vw_reserved,
    input  wire [ `HYL_CORE_W-1:0] vw_slot,
    input  wire [   `HYL_WB_W-1:0] vw_index,

    // Tag pipeline
    output wire [              `HYL_ENTRIES+`HYL_NUM_CORES-1:0] req_want,
    input  wire [              `HYL_ENTRIES+`HYL_NUM_CORES-1:0] arb_grant,
    output wire [          2*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_class,
    output wire [`HYL_DUSE_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_duse,
    output wire [`HYL_PASS_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_kind,
    output wire [`HYL_LINE_W*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_line,
    output wire [              `HYL_ENTRIES+`HYL_NUM_CORES-1:0] req_set_member,
    output wire [            5*(`HYL_ENTRIES+`HYL_NUM_CORES)-1:0] req_front_class,
    output wire [                               `HYL_ENTRIES-1:0] req_front_filter,
    output wire [                             `HYL_ENTRIES-1:0] ent_holds,
    output wire [                  `HYL_WAY_W*`HYL_ENTRIES-1:0] ent_way,

    input wire [    SET_W-1:0] d_set,
    input wire [`HYL_ID_W-1:0] d_id,

    input  wire                    s1_valid,
    input  wire [   `HYL_ID_W-1:0] s1_id,
    input  wire [ `HYL_LINE_W-1:0] s1_line,
    output wire                    s1_head,
    output wire [`HYL_AGENT_W-1:0] s1_agent,
    output wire [             2:0] s1_op,
    output wire [  `HYL_COS_W-1:0] s1_cos,
    output wire [  `HYL_WAY_W-1:0] s1_way,
    output wire [   `HYL_WB_W-1:0] s1_wb_index,
    output wire                    s1_snp_data,
    output wire                    s1_snp_dirty,
    output wire                    s1_snp_kept,
    output wire                    s1_comp_mode,
    output wire                    s1_fill_err,
    output wire                    s1_set_head,

    input  wire                   w_valid,
    input  wire [  `HYL_ID_W-1:0] w_id,
    input  wire [      SET_W-1:0] w_set,
    input  wire [ `HYL_ACT_W-1:0] w_act,
    input  wire [`HYL_WAIT_W-1:0] w_reason,
    input  wire                   w_retry,
    input  wire [            1:0] w_grant,
    input  wire                   w_deliver,
    input  wire                   w_comp,
    input  wire                   w_commit,
    input  wire [ `HYL_WAY_W-1:0] w_way,
    input  wire                   w_lock,
    input  wire [            3:0] w_snp_count,
    input  wire                   w_vict,
    input  wire                   w_vict_snoop,
    input  wire                   w_vict_dirty,
    input  wire                   w_need_wb,
    input  wire                   w_need_snpq,
    input  wire                   w_mem_read,
    output wire                   w_hold,
    output wire                   w_parked,
    output wire                   w_home_write,
    output wire [`HYL_SLOT_W-1:0] w_home_slot,

    input wire                   v_valid,
    input wire [  `HYL_ID_W-1:0] v_id,
    input wire [            3:0] v_snp_count,
    input wire [`HYL_LINE_W-1:0] v_line,

    // Wake events and snoop queue room
    output wire             rel_valid,
    output wire [SET_W-1:0] rel_set,
    input  wire             mask_update,
    output wire             snpq_take,
    input  wire             snpq_avail,

    // Commit
    input  wire                      commit_valid,
    input  wire [     `HYL_ID_W-1:0] commit_id,
    input  wire                      commit_read_err,
    input  wire [`HYL_NUM_CORES-1:0] commit_presence_in,
    output wire [   `HYL_LINE_W-1:0] commit_line,
    output wire [    `HYL_TXN_W-1:0] commit_txn,
    output wire [  `HYL_AGENT_W-1:0] commit_agent,
    output wire [`HYL_NUM_CORES-1:0] commit_presence,

    // Verification hooks
    output wire                 alloc_valid,
    output wire [`HYL_ID_W-1:0] alloc_entry,
    output wire                 retire_valid,
    output wire [`HYL_ID_W-1:0] retire_entry
);

  localparam NUM_ENT = `HYL_ENTRIES;
  localparam NUM_ALL = `HYL_ENTRIES + `HYL_NUM_CORES;
  localparam NUM_IDS = 1 << `HYL_ID_W;
  localparam CORE_PAD = `HYL_ENTRIES - `HYL_NUM_CORES;

  integer i;
  genvar g;

  `include "hyl_onehot.vh"

  // Per entry and slot state
  wire [NUM_IDS-1:0] e_valid;
  wire [`HYL_LINE_W-1:0] e_line[0:NUM_IDS-1];
  wire [`HYL_AGENT_W-1:0] e_agent[0:NUM_IDS-1];
  wire [`HYL_TXID_W-1:0] e_txid[0:NUM_IDS-1];
  wire [2:0] e_op[0:NUM_IDS-1];
  wire [`HYL_COS_W-1:0] e_cos[0:NUM_IDS-1];
  wire [NUM_ALL-1:0] e_tail;
  wire [NUM_IDS-1:0] e_holds;
  wire [`HYL_WAY_W-1:0] e_way[0:NUM_IDS-1];
  wire [NUM_IDS-1:0] e_member;
  wire [`HYL_WAIT_W-1:0] e_reason[0:NUM_IDS-1];
  wire [`HYL_POS_W-1:0] e_pos[0:NUM_IDS-1];
  wire [NUM_IDS-1:0] e_queue_head;
  wire [NUM_IDS-1:0] e_front;
  wire [NUM_IDS-1:0] e_victim_phase;
  wire [NUM_IDS-1:0] e_active;
  wire [NUM_ALL-1:0] e_ddat_ready;
  wire [NUM_ALL-1:0] e_comp_pend;
  wire [NUM_ALL-1:0] e_send_req;
  wire [NUM_ALL-1:0] e_cancel_req;
  wire [`HYL_WB_W-1:0] e_wb_index[0:NUM_IDS-1];
  wire [NUM_IDS-1:0] e_wb_reserved;
  wire [NUM_ALL-1:0] e_direct_want;
  wire [NUM_IDS-1:0] e_ack_block;
  reg io_aged_reg;
  wire [NUM_IDS-1:0] e_snp_data;
  wire [NUM_IDS-1:0] e_snp_dirty;
  wire [NUM_IDS-1:0] e_snp_kept;
  wire [NUM_IDS-1:0] e_comp_mode;
  wire [NUM_IDS-1:0] e_fill_err;
  wire [1:0] e_grant[0:NUM_ALL-1];
  wire [NUM_ALL-1:0] e_retire_req;
  wire [NUM_IDS-1:0] e_io_ended;
  wire [NUM_ALL-1:0] e_io_retire_want;
  wire [NUM_IDS-1:0] e_joined;
  // List heads and predecessors are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_ALL-1:0] e_line_head;
  wire [`HYL_ID_W-1:0] e_pred[0:NUM_ALL-1];
  wire [3:0] e_snp_count[0:NUM_ALL-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Flit fields
  wire [`HYL_AGENT_W-1:0] req_src = s_req_flit[`HYL_AGENT_W+`HYL_REQ_W-1-:`HYL_AGENT_W];
  wire [`HYL_REQ_W-1:0] req_body = s_req_flit[`HYL_REQ_W-1:0];
  wire [`HYL_AGENT_W-1:0] ursp_src = s_ursp_flit[`HYL_AGENT_W+`HYL_URSP_W-1-:`HYL_AGENT_W];
  wire [`HYL_URSP_W-1:0] ursp_body = s_ursp_flit[`HYL_URSP_W-1:0];
  wire [`HYL_AGENT_W-1:0] srsp_src = s_srsp_flit[`HYL_AGENT_W+`HYL_SRSP_W-1-:`HYL_AGENT_W];
  wire [`HYL_SRSP_W-1:0] srsp_body = s_srsp_flit[`HYL_SRSP_W-1:0];
  wire [`HYL_AGENT_W-1:0] udat_src = s_udat_flit[`HYL_AGENT_W+`HYL_UDAT_W-1-:`HYL_AGENT_W];
  wire [`HYL_UDAT_W-1:0] udat_body = s_udat_flit[`HYL_UDAT_W-1:0];

  // Fields that name this slice, and the sources of snoop responses, are not needed
  wire unused_fields = &{
    1'b0, ursp_body[`HYL_URSP_SLICE], srsp_src, srsp_body[`HYL_SRSP_SLICE],
    udat_src[`HYL_AGENT_W-1], udat_body[`HYL_UDAT_SLICE]
  };

  // Request allocation. The lowest free entry is also kept one-hot, so the
  // late request valid meets a single gate in front of each entry.
  wire [NUM_ENT-1:0] free_first = lowest_of(~e_valid[NUM_ENT-1:0]);
  wire [`HYL_ENTRY_W-1:0] free_index = entry_of(free_first);
  wire free_any = !(&e_valid[NUM_ENT-1:0]);

  // Evictions take their core's slot, in the same cycle as a request if need
  // be. The hook reports one allocation per cycle, so a slot taken beside a
  // request is reported in a later cycle, and it asks for no pass before that.
  wire [1:0] ursp_op = ursp_body[`HYL_URSP_OP];
  wire ursp_is_evict = (ursp_op == `HYL_URSP_WRITE_BACK) || (ursp_op == `HYL_URSP_EVICT_CLEAN);
  wire [`HYL_CORE_W-1:0] ursp_core = ursp_src[`HYL_CORE_W-1:0];
  wire [`HYL_ID_W-1:0] ursp_slot = {1'b1, 2'b00, ursp_core};
  wire ursp_slot_free = !e_valid[ursp_slot];
  assign s_ursp_ready = init_done && (!ursp_is_evict || ursp_slot_free);
  wire ursp_alloc = s_ursp_valid && s_ursp_ready && ursp_is_evict;

  // IoCommit and IoCancel name their entry
  wire io_end_take = s_ursp_valid && s_ursp_ready && !ursp_is_evict;
  wire [`HYL_ENTRY_W-1:0] io_end_entry = ursp_body[`HYL_URSP_ENTRY];
  wire io_end_cancel = ursp_op == `HYL_URSP_IO_CANCEL;

  // Slot picks run on the entry-wide one-hot helpers. The core number is
  // zero-extended, so the encoded index is also the low bits of the slot id.
  reg [`HYL_NUM_CORES-1:0] alloc_late_reg;
  reg [`HYL_NUM_CORES-1:0] alloc_late_next;
  wire [NUM_ENT-1:0] alloc_late_first = lowest_of({{CORE_PAD{1'b0}}, alloc_late_reg});
  wire [`HYL_ENTRY_W-1:0] alloc_late_index = entry_of(alloc_late_first);
  wire alloc_late_any = |alloc_late_reg;

  // Requests go first, but not past a report that has already waited a cycle.
  // A waiting maintenance transaction holds a reservation: it takes the next
  // free entry ahead of the fabric, whose ready stays low in that cycle. The
  // walker keeps at most four entries, so the fabric is never shut out.
  // Set while a report has been pending for two cycles
  reg  alloc_aged_reg;
  wire alloc_open = init_done && free_any && !alloc_aged_reg;
  assign s_req_ready   = alloc_open && !s_maint_valid;
  assign s_maint_ready = alloc_open;
  wire req_alloc = s_req_valid && s_req_ready;
  wire maint_alloc = s_maint_valid && s_maint_ready;
  wire entry_alloc = req_alloc || maint_alloc;
  wire late_report = alloc_late_any && !entry_alloc;
  wire slot_report_now = ursp_alloc && !entry_alloc && !alloc_late_any;

  // Fields of the new entry
  wire [`HYL_LINE_W-1:0] new_line = maint_alloc ? s_maint_line : req_body[`HYL_REQ_LINE];
  wire [`HYL_AGENT_W-1:0] new_agent = maint_alloc ? `HYL_MAINT_AGENT : req_src;
  wire [2:0] new_op = !maint_alloc ? req_body[`HYL_REQ_OP] :
      s_maint_flush ? `HYL_REQ_MAINT_FLUSH : `HYL_REQ_MAINT_CLEAN;
  wire [`HYL_TXID_W-1:0] new_txid = maint_alloc ? {`HYL_TXID_W{1'b0}} : req_body[`HYL_REQ_TXID];
  wire [`HYL_COS_W-1:0] new_cos = maint_alloc ? {`HYL_COS_W{1'b0}} : req_body[`HYL_REQ_COS];

  always @(*) begin
    alloc_late_next = alloc_late_reg;
    if (late_report) begin
      alloc_late_next[alloc_late_index[`HYL_CORE_W-1:0]] = 1'b0;
    end
    if (ursp_alloc && !slot_report_now) begin
      alloc_late_next[ursp_core] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      alloc_late_reg <= {`HYL_NUM_CORES{1'b0}};
      alloc_aged_reg <= 1'b0;
    end else begin
      alloc_late_reg <= alloc_late_next;
      alloc_aged_reg <= |(alloc_late_reg & alloc_late_next);
    end
  end

  assign alloc_valid = entry_alloc || alloc_late_any || ursp_alloc;
  assign alloc_entry = entry_alloc ? {1'b0, free_index} :
      alloc_late_any ? {1'b1, alloc_late_index} : ursp_slot;

  // Snoop responses and CompAck. A slot is freed when the hook reports its
  // retirement, which waits for a cycle without a CompAck, and a slot that
  // has waited goes before the next CompAck.
  wire srsp_comp_ack = srsp_body[`HYL_SRSP_KIND] == `HYL_SRSP_COMP_ACK;
  wire [`HYL_ENTRY_W-1:0] srsp_entry = srsp_body[`HYL_SRSP_ENTRY];
  wire slot_commit = commit_valid && commit_id[`HYL_ID_W-1];
  wire [`HYL_ID_W-1:0] srsp_id = {1'b0, srsp_entry};

  reg [`HYL_NUM_CORES-1:0] free_late_reg;
  reg [`HYL_NUM_CORES-1:0] free_late_next;
  wire [NUM_ENT-1:0] free_late_first = lowest_of({{CORE_PAD{1'b0}}, free_late_reg});
  wire [`HYL_ENTRY_W-1:0] free_late_index = entry_of(free_late_first);
  wire free_late_any = |free_late_reg;

  reg  free_aged_reg;
  wire ack_ok = !e_ack_block[srsp_id] && !free_aged_reg && !io_aged_reg;
  assign s_srsp_ready = !srsp_comp_ack || ack_ok;
  wire srsp_accept = s_srsp_valid && s_srsp_ready;
  wire comp_ack_take = srsp_accept && srsp_comp_ack;
  wire snp_resp_take = srsp_accept && !srsp_comp_ack;

  // A retirement pick that has waited also goes ahead of the slots, whose
  // release then waits in free_late_reg. Without this a run of slot commits
  // could hold the pick back for as long as it lasts.
  wire late_free = free_late_any && !comp_ack_take && !io_aged_reg;
  wire slot_release_now = slot_commit && !comp_ack_take && !free_late_any && !io_aged_reg;
  wire slot_retire = late_free || slot_release_now;
  wire [`HYL_ID_W-1:0] slot_retire_id = late_free ? {1'b1, free_late_index} : commit_id;

  always @(*) begin
    free_late_next = free_late_reg;
    if (late_free) begin
      free_late_next[free_late_index[`HYL_CORE_W-1:0]] = 1'b0;
    end
    if (slot_commit && !slot_release_now) begin
      free_late_next[commit_id[`HYL_CORE_W-1:0]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_late_reg <= {`HYL_NUM_CORES{1'b0}};
      free_aged_reg <= 1'b0;
    end else begin
      free_late_reg <= free_late_next;
      free_aged_reg <= |(free_late_reg & free_late_next);
    end
  end

  // I/O and maintenance retirement. An I/O write retires after its IoDone and
  // a maintenance entry after its commit, in a cycle without a CompAck or a
  // slot retirement. We pick the entry a cycle ahead into pick_entry_reg,
  // round-robin from the entries' own state, so the retirement and its wake
  // event come from a decode of that register.
  wire [NUM_ENT-1:0] late_retire_want = e_io_retire_want[NUM_ENT-1:0] | e_retire_req[NUM_ENT-1:0];
  wire unused_slot_retire = &{
    1'b0, e_io_retire_want[NUM_ALL-1:NUM_ENT], e_retire_req[NUM_ALL-1:NUM_ENT]
  };
  reg pick_valid_reg;
  reg [`HYL_ENTRY_W-1:0] pick_entry_reg;
  wire [`HYL_ID_W-1:0] pick_id = {1'b0, pick_entry_reg};
  wire [NUM_ENT-1:0] pick_hot = {{(NUM_ENT - 1) {1'b0}}, pick_valid_reg} << pick_entry_reg;

  // The register may name an entry whose state has moved on, so the entry
  // retires only while it still wants to. The check is made once through the
  // mux and again by each entry on its own want.
  wire pick_wants = pick_valid_reg && late_retire_want[pick_entry_reg];
  wire io_retire = pick_wants && !comp_ack_take && !slot_retire;
  wire [NUM_ENT-1:0] pick_retire = pick_hot & late_retire_want & {NUM_ENT{io_retire}};
  assign m_maint_retire = |(pick_retire & e_retire_req[NUM_ENT-1:0]);

  // Next pick. The held entry is left out, because it either retires in this
  // cycle or stays held, and a free entry wants nothing, so the register
  // never names an entry in the cycle after it retired. A held pick that
  // stopped wanting is dropped rather than held.
  wire pick_keep = pick_wants && !io_retire;
  wire [NUM_ENT-1:0] next_want = late_retire_want & ~pick_hot;
  wire [NUM_ENT-1:0] next_hot = first_after(next_want, pick_entry_reg);

  // A pick that has waited a cycle retires in the next, ahead of CompAck and
  // the slots
  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
      pick_entry_reg <= {`HYL_ENTRY_W{1'b0}};
      io_aged_reg    <= 1'b0;
    end else begin
      pick_valid_reg <= pick_keep || (|next_want);
      if (!pick_keep && (|next_want)) begin
        pick_entry_reg <= entry_of(next_hot);
      end
      io_aged_reg <= pick_keep;
    end
  end

  assign retire_valid = comp_ack_take || slot_retire || io_retire;
  assign retire_entry = slot_retire ? slot_retire_id : io_retire ? pick_id : srsp_id;

  // Retirements of this cycle, one bit per id
  reg [NUM_IDS-1:0] retire_hot;
  always @(*) begin
    retire_hot = {NUM_IDS{1'b0}};
    for (i = 0; i < NUM_ENT; i = i + 1) begin
      retire_hot[i] = (comp_ack_take && (srsp_entry == i[`HYL_ENTRY_W-1:0])) || pick_retire[i];
    end
    for (i = 0; i < `HYL_NUM_CORES; i = i + 1) begin
      retire_hot[NUM_ENT+i] = late_free ? free_late_first[i] :
          (slot_release_now && (commit_id[`HYL_CORE_W-1:0] == i[`HYL_CORE_W-1:0]));
    end
  end
  wire unused_late_high = &{
    1'b0, free_late_first[NUM_ENT-1:`HYL_NUM_CORES], alloc_late_first[NUM_ENT-1:`HYL_NUM_CORES]
  };

  // Wake event of a retiring way holder
  assign rel_valid = (comp_ack_take && e_holds[srsp_id]) || (io_retire && e_holds[pick_id]);
  assign rel_set   = io_retire ? e_line[pick_id][SET_W-1:0] : e_line[srsp_id][SET_W-1:0];

  // Upstream data: writebacks into the core's incoming slot, snoop data into
  // the entry's slot, or into its writeback buffer entry for a victim
  wire [1:0] udat_kind = udat_body[`HYL_UDAT_KIND];
  wire [`HYL_ENTRY_W-1:0] udat_entry = udat_body[`HYL_UDAT_ENTRY];
  wire udat_beat = udat_body[`HYL_UDAT_BEAT];
  wire udat_is_wb = udat_kind == `HYL_UDAT_WRITE_BACK;
  wire [`HYL_ID_W-1:0] udat_id = {1'b0, udat_entry};
  wire udat_victim = e_victim_phase[udat_id];
  wire udat_drop = !udat_is_wb && udat_victim && !e_wb_reserved[udat_id];
  assign core_wr_valid = s_udat_valid && !udat_drop;
  assign core_wr_slot = udat_is_wb ? (`HYL_SLOT_WB_IN + {3'b000, udat_src[`HYL_CORE_W-1:0]}) :
      udat_victim ? (`HYL_SLOT_WB_OUT + {3'b000, e_wb_index[udat_id]}) : {1'b0, udat_entry};
  assign core_wr_beat = udat_beat;
  assign core_wr_data = udat_body[`HYL_UDAT_DATA];
  assign s_udat_ready = udat_drop || core_wr_ready;
  wire udat_accept = s_udat_valid && s_udat_ready;

  // Line lists. A request joins its line's list when it arrives and an
  // eviction at its first pass. When both join one line in the same cycle,
  // the eviction goes first.
  wire s1_first = s1_valid && !e_joined[s1_id];
  wire [NUM_ALL-1:0] tail_match;
  wire [`HYL_ID_W-1:0] tail_id;
  wire tail_found;
  wire tail_retires;
  wire [NUM_ALL-1:0] arrival_match;
  wire arrival_behind_s1;
  wire [`HYL_ID_W-1:0] arrival_pred;
  wire arrival_head;
  wire arrival_untail;
  wire join_head = !tail_found || tail_retires;
  assign s1_head = !s1_first || join_head;

  // Entry state for the list and sender units
  wire [`HYL_LINE_W*NUM_ALL-1:0] all_line;
  wire [`HYL_AGENT_W*NUM_ENT-1:0] ent_agent;
  wire [`HYL_TXID_W*NUM_ENT-1:0] ent_txid;
  wire [2*NUM_ENT-1:0] ent_grant;
  wire [`HYL_WB_W*NUM_ENT-1:0] ent_wb_index;
  wire [NUM_ENT-1:0] ent_io;

  // Set waiters counted in decide, and front entries outside their set's queue
  wire [NUM_ALL-1:0] e_set_counted;
  wire [NUM_ALL-1:0] e_front_out;
  wire d_front_out;

  // Queue sizes
  wire [`HYL_POS_W-1:0] wb_count;
  wire [`HYL_POS_W-1:0] snpq_count;
  wire [`HYL_POS_W-1:0] set_count;
  wire wb_join;
  wire wb_leave;
  wire snpq_join;
  wire snpq_leave;

  hyl_tracker_lists #(
      .SET_W  (SET_W),
      .NUM_ALL(NUM_ALL)
  ) u_lists (
      .clk              (clk),
      .rst              (rst),
      .ent_tail         (e_tail),
      .ent_line         (all_line),
      .ent_set_counted  (e_set_counted),
      .ent_front_out    (e_front_out),
      .retire_hot       (retire_hot[NUM_ALL-1:0]),
      .s1_first         (s1_first),
      .s1_id            (s1_id),
      .s1_line          (s1_line),
      .tail_match       (tail_match),
      .tail_id          (tail_id),
      .tail_found       (tail_found),
      .tail_retires     (tail_retires),
      .fabric_line      (req_body[`HYL_REQ_LINE]),
      .walker_line      (s_maint_line),
      .maint_alloc      (maint_alloc),
      .entry_alloc      (entry_alloc),
      .arrival_match    (arrival_match),
      .arrival_behind_s1(arrival_behind_s1),
      .arrival_pred     (arrival_pred),
      .arrival_head     (arrival_head),
      .arrival_untail   (arrival_untail),
      .d_set            (d_set),
      .wb_join          (wb_join),
      .wb_leave         (wb_leave),
      .snpq_join        (snpq_join),
      .snpq_leave       (snpq_leave),
      .wb_count         (wb_count),
      .snpq_count       (snpq_count),
      .set_count        (set_count),
      .set_front_out    (d_front_out)
  );

  // Pass information in S1
  assign s1_agent = e_agent[s1_id];
  assign s1_op = e_op[s1_id];
  assign s1_cos = e_cos[s1_id];
  assign s1_way = e_way[s1_id];
  assign s1_wb_index = e_wb_index[s1_id];
  assign s1_snp_data = e_snp_data[s1_id];
  assign s1_snp_dirty = e_snp_dirty[s1_id];
  assign s1_snp_kept = e_snp_kept[s1_id];
  assign s1_comp_mode = e_comp_mode[s1_id];
  assign s1_fill_err = e_fill_err[s1_id];

  // Set heads for the set-wait check. A front entry outside its set's queue
  // left the queue as its head or found it empty, so every waiter of the set
  // is younger and it chooses its way first. An entry that holds a writeback
  // buffer entry outside a victim phase is a front entry, or its pass is not
  // held back by the set's waiters anyway.
  wire [NUM_IDS-1:0] e_held = e_wb_reserved & ~e_victim_phase;
  reg [NUM_IDS-1:0] e_set_member;
  reg [NUM_IDS-1:0] e_set_first;
  always @(*) begin
    for (i = 0; i < NUM_IDS; i = i + 1) begin
      e_set_member[i] = e_member[i] && (e_reason[i] == `HYL_WAIT_SET);
      e_set_first[i] = (e_set_member[i] && e_queue_head[i]) || e_held[i] ||
          (e_front[i] && !e_set_member[i]);
    end
  end
  assign s1_set_head = e_set_first[s1_id];

  // Writeback buffer entries reserved ahead of need
  reg [1:0] pool_count_reg;
  reg [1:0] pool_count_next;
  reg [`HYL_WB_W-1:0] pool_index_reg[0:1];
  reg [`HYL_WB_W-1:0] pool_index_next[0:1];

  // Wait state of the pass, looked up in decide. The write stage's id reaches
  // every entry's queue position through the hold decision, so we read the
  // pass's own entry a cycle early by the decide stage's id. An entry does
  // not change its wait state while its pass is in flight. A waiter of the
  // writeback buffer or snoop queue passes only once it has been woken as
  // the head, and the same-set rule keeps the other passes of its set out,
  // so its queue position does not move either.
  reg [`HYL_WAIT_W-1:0] w_old_reason_reg;
  reg w_member_reg;
  reg w_held_reg;
  reg w_head_reg;
  reg w_front_reg;
  reg w_front_out_reg;
  wire d_front = e_front[d_id];

  always @(posedge clk) begin
    if (rst) begin
      w_old_reason_reg <= `HYL_WAIT_SET;
      w_member_reg     <= 1'b0;
      w_held_reg       <= 1'b0;
      w_head_reg       <= 1'b0;
      w_front_reg      <= 1'b0;
      w_front_out_reg  <= 1'b0;
    end else begin
      w_old_reason_reg <= e_reason[d_id];
      w_member_reg     <= e_member[d_id];
      w_held_reg       <= e_held[d_id];
      w_head_reg       <= e_queue_head[d_id];
      w_front_reg      <= d_front;
      w_front_out_reg  <= d_front_out && !e_active[d_id];
    end
  end

  // Write-stage checks against the writeback buffer and the snoop queue
  wire wb_waiters = wb_count != {`HYL_POS_W{1'b0}};
  wire snpq_waiters = snpq_count != {`HYL_POS_W{1'b0}};
  // Writeback buffer entries go to waiters strictly in age order. The head
  // waiter takes its entry while parked and passes again holding it, so the
  // queue drains as fast as entries come free. A pass that ends up not
  // needing the entry it holds gives it back at once.
  wire w_snpq_head = w_member_reg && (w_old_reason_reg == `HYL_WAIT_SNPQ) && w_head_reg;
  // A writeback slot's claim also needs the victim writer, which serves one
  // victim at a time
  wire wb_ok = w_held_reg ||
      ((pool_count_reg != 2'd0) && !wb_waiters && (vw_idle || !w_id[`HYL_ID_W-1]));
  wire snpq_ok = snpq_avail && (!snpq_waiters || w_snpq_head);
  // A slot that claims the writer becomes its set's front entry, so it
  // waits while the set has another one
  wire w_slot = w_id[`HYL_ID_W-1];
  wire slot_second_front = w_slot && w_front_out_reg && !w_front_reg;
  wire hold_wb = w_need_wb && (!wb_ok || slot_second_front);
  wire hold_snpq = w_need_snpq && !snpq_ok;
  assign w_hold = w_valid && (hold_wb || hold_snpq);

  // A held pass leaves its set's queue, or becomes the set's front entry,
  // only as the set's head and while no front entry of the set waits
  // elsewhere. Otherwise it parks on the set and keeps its place there, so a
  // set has at most one front entry.
  wire w_set_member = w_member_reg && (w_old_reason_reg == `HYL_WAIT_SET);
  wire w_stay_set = !w_front_reg && ((w_set_member && !w_head_reg) || w_front_out_reg);
  wire [`HYL_ACT_W-1:0] w_final_act = w_hold ? `HYL_ACT_PARK : w_act;
  wire [`HYL_WAIT_W-1:0] w_final_reason = !w_hold ? w_reason : w_stay_set ? `HYL_WAIT_SET :
      hold_wb ? `HYL_WAIT_WB : `HYL_WAIT_SNPQ;
  wire w_final_retry = !w_hold && w_retry;
  wire w_go = w_valid && !w_hold;
  wire pool_take = w_go && w_need_wb && !w_held_reg;
  wire w_wb_drop = w_valid && w_held_reg && !(w_go && w_need_wb);
  assign snpq_take = w_go && w_need_snpq;
  assign w_parked = w_valid && (w_final_act == `HYL_ACT_PARK);

  // A filter victim's home pass writes the data array from the writeback
  // buffer entry. It is the only pass of a miss with comp_mode set that
  // writes the array.
  assign w_home_write = w_valid && !w_id[`HYL_ID_W-1] && e_comp_mode[w_id] && e_victim_phase[w_id];
  assign w_home_slot = `HYL_SLOT_WB_OUT + {3'b000, e_wb_index[w_id]};

  // The parked head of the writeback buffer queue takes an entry, except in a
  // cycle in which a pass leaves a queue. A slot at the head waits until the
  // victim writer is free, and the writer keeps the entry for the slot.
  wire w_leave = w_valid && w_member_reg &&
      ((w_final_act != `HYL_ACT_PARK) || (w_final_reason != w_old_reason_reg));
  wire slot_direct_want = |e_direct_want[NUM_ALL-1:NUM_ENT];
  wire direct_take = ((|e_direct_want[NUM_ENT-1:0]) || (slot_direct_want && vw_idle)) &&
      (pool_count_reg != 2'd0) && !pool_take && !w_leave;

  // A front entry that parks on its set again joins at the head of the set's
  // queue, and every waiter of the set moves back by one. One that goes on
  // wakes its set's head.
  // A slot stays the front entry of its set from its claim of the victim
  // writer until the pass that takes its way, since it holds no way meanwhile
  wire front_keep = w_valid && w_slot && (w_final_act == `HYL_ACT_NOP) &&
      (w_front_reg || (w_go && w_need_wb));
  wire front_go = w_valid && w_front_reg && !w_set_member && !w_parked && !front_keep;
  wire set_push = w_valid && w_front_reg && !w_set_member && w_parked &&
      (w_final_reason == `HYL_WAIT_SET);

  // Queue sizes. The writeback buffer and snoop queue counts follow every
  // join and leave. The count of set waiters is taken in decide for the
  // decide stage's set, which is exact at the write stage because no other
  // pass on that set can be in the pipeline meanwhile, and the wait states
  // change only by passes. For a front entry only the set's front entries
  // are counted. The pass's own entry needs no exclusion, since it is counted
  // only when it stays in that queue and keeps its position.
  wire w_joins = w_parked && (!w_member_reg || (w_final_reason != w_old_reason_reg));
  assign wb_join = w_joins && (w_final_reason == `HYL_WAIT_WB);
  assign wb_leave = (w_leave && (w_old_reason_reg == `HYL_WAIT_WB)) || direct_take;
  assign snpq_join = w_joins && (w_final_reason == `HYL_WAIT_SNPQ);
  assign snpq_leave = w_leave && (w_old_reason_reg == `HYL_WAIT_SNPQ);

  // The entry that takes a writeback buffer entry directly is the head of
  // the writeback queue and leaves it in this cycle
  wire [`HYL_POS_W-1:0] wb_stay_count = wb_count - 1'b1;
  wire [`HYL_POS_W-1:0] own_count = (w_reason == `HYL_WAIT_SET) ? set_count :
      (w_reason == `HYL_WAIT_SNPQ) ? snpq_count : wb_count;

  wire hold_stays = w_hold && w_stay_set;
  wire join_wb = !hold_stays && (hold_wb || (!hold_snpq && (w_reason == `HYL_WAIT_WB)));
  wire join_snpq = !hold_stays && hold_snpq;
  wire [`HYL_POS_W-1:0] join_pos = join_wb ? (direct_take ? wb_stay_count : wb_count) :
      join_snpq ? snpq_count : hold_stays ? set_count : own_count;
  wire leave_valid = w_leave || direct_take;
  wire [`HYL_WAIT_W-1:0] leave_reason = direct_take ? `HYL_WAIT_WB : w_old_reason_reg;
  wire [`HYL_POS_W-1:0] leave_pos = direct_take ? {`HYL_POS_W{1'b0}} : e_pos[w_id];

  always @(*) begin
    pool_count_next    = pool_count_reg;
    pool_index_next[0] = pool_index_reg[0];
    pool_index_next[1] = pool_index_reg[1];
    if (pool_take || direct_take) begin
      pool_index_next[0] = pool_index_reg[1];
      pool_count_next    = pool_count_next - 1'b1;
    end
    if (wb_alloc_valid) begin
      pool_index_next[pool_count_next[0]] = wb_alloc_index;
      pool_count_next = pool_count_next + 1'b1;
    end
  end

  assign wb_alloc_valid = wb_alloc_ready && (pool_count_reg != 2'd2);

  // Entry for the victim writer, at a slot's claim or its direct take
  reg [`HYL_CORE_W-1:0] reserve_slot;
  always @(*) begin
    reserve_slot = {`HYL_CORE_W{1'b0}};
    for (i = 0; i < `HYL_NUM_CORES; i = i + 1) begin
      if (e_direct_want[NUM_ENT+i]) begin
        reserve_slot = reserve_slot | i[`HYL_CORE_W-1:0];
      end
    end
  end

  assign vw_reserve_valid = direct_take && slot_direct_want;
  assign vw_reserve_slot  = reserve_slot;
  assign vw_wb_index      = pool_index_reg[0];

  always @(posedge clk) begin
    if (rst) begin
      pool_count_reg <= 2'd0;
    end else begin
      pool_count_reg <= pool_count_next;
    end
    pool_index_reg[0] <= pool_index_next[0];
    pool_index_reg[1] <= pool_index_next[1];
  end

  // Senders toward the fabric and the memory handler
  wire read_push = w_go && w_mem_read;
  // The queue never overflows, since an entry has at most one read queued
  wire read_fifo_ready;
  // Read by the bound checker only
  wire unused_checker_only = &{1'b0, read_fifo_ready, e_io_ended[NUM_IDS-1:NUM_ENT]};
  wire go_take;
  wire [NUM_ENT-1:0] go_first;
  wire [NUM_ENT-1:0] comp_sent;
  wire [NUM_ENT-1:0] wb_req_ack;
  wire arr_beat0 = arr_wr_valid && !arr_wr_beat && !arr_wr_slot[`HYL_SLOT_W-1];
  wire [`HYL_ENTRY_W-1:0] arr_entry = arr_wr_slot[`HYL_ENTRY_W-1:0];
  // Writeback slots send nothing and answer with WbAck alone
  wire unused_slot_send = &{
    1'b0,
    e_send_req[NUM_ALL-1:NUM_ENT],
    e_cancel_req[NUM_ALL-1:NUM_ENT],
    e_comp_pend[NUM_ALL-1:NUM_ENT],
    e_ddat_ready[NUM_ALL-1:NUM_ENT]
  };

  // Entry whose read data the last write stage made ready. The victim stage
  // holds the write stage's ID of the cycle before, so it needs one flop.
  reg deliver_last_reg;
  always @(posedge clk) begin
    if (rst) begin
      deliver_last_reg <= 1'b0;
    end else begin
      deliver_last_reg <= w_valid && w_deliver && !w_id[`HYL_ID_W-1];
    end
  end

  hyl_tracker_send #(
      .SLICE_ID(SLICE_ID),
      .SET_W   (SET_W),
      .NUM_ENT (NUM_ENT)
  ) u_send (
      .clk              (clk),
      .rst              (rst),
      .ent_ddat_ready   (e_ddat_ready[NUM_ENT-1:0]),
      .ent_comp_pend    (e_comp_pend[NUM_ENT-1:0]),
      .ent_send_req     (e_send_req[NUM_ENT-1:0]),
      .ent_cancel_req   (e_cancel_req[NUM_ENT-1:0]),
      .ent_io           (ent_io),
      .ent_io_ended     (e_io_ended[NUM_ENT-1:0]),
      .ent_line         (all_line[`HYL_LINE_W*NUM_ENT-1:0]),
      .ent_agent        (ent_agent),
      .ent_txid         (ent_txid),
      .ent_grant        (ent_grant),
      .ent_wb_index     (ent_wb_index),
      .arr_beat0        (arr_beat0),
      .arr_entry        (arr_entry),
      .write_in_3       (write_in_3),
      .deliver_last     (deliver_last_reg),
      .deliver_entry    (v_id[`HYL_ENTRY_W-1:0]),
      .m_ddat_req       (m_ddat_req),
      .m_ddat_go        (m_ddat_go),
      .m_ddat_go_agent  (m_ddat_go_agent),
      .m_ddat_valid     (m_ddat_valid),
      .m_ddat_flit      (m_ddat_flit),
      .out_rd_valid     (out_rd_valid),
      .out_rd_ready     (out_rd_ready),
      .out_rd_slot      (out_rd_slot),
      .out_rd_beat      (out_rd_beat),
      .out_rd_data_valid(out_rd_data_valid),
      .out_rd_data      (out_rd_data),
      .out_rd_err       (out_rd_err),
      .go_take          (go_take),
      .go_first         (go_first),
      .slot_commit      (slot_commit),
      .slot_commit_core (commit_id[`HYL_CORE_W-1:0]),
      .m_drsp_valid     (m_drsp_valid),
      .m_drsp_ready     (m_drsp_ready),
      .m_drsp_flit      (m_drsp_flit),
      .comp_sent        (comp_sent),
      .victim_valid     (v_valid && e_wb_reserved[v_id]),
      .victim_index     (e_wb_index[v_id]),
      .victim_line      (v_line),
      .w_wb_drop        (w_wb_drop),
      .w_wb_index       (w_id[`HYL_ID_W-1] ? vw_index : e_wb_index[w_id]),
      .wb_send_valid    (wb_send_valid),
      .wb_send_index    (wb_send_index),
      .wb_send_line     (wb_send_line),
      .wb_cancel_valid  (wb_cancel_valid),
      .wb_cancel_index  (wb_cancel_index),
      .wb_req_ack       (wb_req_ack),
      .read_push        (read_push),
      .read_entry       (w_id[`HYL_ENTRY_W-1:0]),
      .read_room        (read_fifo_ready),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_entry         (rd_entry),
      .rd_line          (rd_line)
  );

  // Commit report
  wire [`HYL_AGENT_W-1:0] commit_requester = e_agent[commit_id];
  wire [`HYL_NUM_CORES-1:0] commit_req_bit = commit_requester[`HYL_AGENT_W-1] ?
      {`HYL_NUM_CORES{1'b0}} :
      ({{(`HYL_NUM_CORES - 1) {1'b0}}, 1'b1} << commit_requester[`HYL_CORE_W-1:0]);
  wire [2:0] commit_op = e_op[commit_id];
  assign commit_line = e_line[commit_id];
  assign commit_agent = commit_requester;
  assign commit_txn = commit_id[`HYL_ID_W-1] ?
      ((commit_op[1:0] == `HYL_URSP_WRITE_BACK) ? `HYL_TXN_WRITE_BACK : `HYL_TXN_EVICT_CLEAN) :
      (commit_requester == `HYL_MAINT_AGENT) ?
      ((commit_op == `HYL_REQ_MAINT_FLUSH) ? `HYL_TXN_MAINT_FLUSH : `HYL_TXN_MAINT_CLEAN) :
      {1'b0, commit_op};
  assign commit_presence = commit_read_err ? (commit_presence_in & ~commit_req_bit) :
      commit_presence_in;

  // Entries and slots
  wire [NUM_ALL-1:0] slot_hold = {alloc_late_reg, {NUM_ENT{1'b0}}};
  wire [NUM_ALL-1:0] entry_want;
  wire [2*NUM_ALL-1:0] entry_class;
  wire [NUM_ALL-1:0] e_generation;

  // Request generations. New passes of entries that arrived before the last
  // turn of the generation bit go first (class 3 to the arbiter), and the bit
  // turns whenever no such pass is waiting, so no request waits behind
  // younger ones for more than one generation.
  reg generation_reg;
  reg [NUM_ALL-1:0] senior;
  always @(*) begin
    for (i = 0; i < NUM_ALL; i = i + 1) begin
      senior[i] = (i < NUM_ENT) && entry_want[i] && (entry_class[2*i+:2] == 2'd2) &&
          (e_generation[i] != generation_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      generation_reg <= 1'b0;
    end else if (!(|senior)) begin
      generation_reg <= !generation_reg;
    end
  end

  // Ids 40 to 63 name no entry. The arrays that pipeline ids index are padded
  // with zeros up to 64, so no read can pass their end.
  generate
    for (g = NUM_ALL; g < NUM_IDS; g = g + 1) begin : g_no_entry
      assign e_valid[g] = 1'b0;
      assign e_ack_block[g] = 1'b0;
      assign e_io_ended[g] = 1'b0;
      assign e_joined[g] = 1'b0;
      assign e_snp_data[g] = 1'b0;
      assign e_snp_dirty[g] = 1'b0;
      assign e_snp_kept[g] = 1'b0;
      assign e_comp_mode[g] = 1'b0;
      assign e_fill_err[g] = 1'b0;
      assign e_member[g] = 1'b0;
      assign e_queue_head[g] = 1'b0;
      assign e_pos[g] = {`HYL_POS_W{1'b0}};
      assign e_front[g] = 1'b0;
      assign e_wb_reserved[g] = 1'b0;
      assign e_victim_phase[g] = 1'b0;
      assign e_active[g] = 1'b0;
      assign e_holds[g] = 1'b0;
      assign e_agent[g] = {`HYL_AGENT_W{1'b0}};
      assign e_txid[g] = {`HYL_TXID_W{1'b0}};
      assign e_op[g] = 3'd0;
      assign e_cos[g] = {`HYL_COS_W{1'b0}};
      assign e_way[g] = {`HYL_WAY_W{1'b0}};
      assign e_wb_index[g] = {`HYL_WB_W{1'b0}};
      assign e_reason[g] = {`HYL_WAIT_W{1'b0}};
      assign e_line[g] = {`HYL_LINE_W{1'b0}};
    end
  endgenerate

  generate
    for (g = 0; g < NUM_ALL; g = g + 1) begin : g_entry
      localparam IS_WB = (g >= NUM_ENT) ? 1 : 0;
      localparam [`HYL_ID_W-1:0] ID = g;
      localparam [`HYL_CORE_W-1:0] CORE = ID[`HYL_CORE_W-1:0];

      wire alloc_here = IS_WB ? (ursp_alloc && (ursp_core == CORE)) :
          (entry_alloc && free_first[ID[`HYL_ENTRY_W-1:0]]);
      wire [`HYL_LINE_W-1:0] alloc_line = IS_WB ? ursp_body[`HYL_URSP_LINE] : new_line;
      wire [`HYL_AGENT_W-1:0] alloc_agent = IS_WB ? ursp_src : new_agent;
      wire [2:0] alloc_op = IS_WB ? {1'b0, ursp_op} : new_op;
      wire wb_beat_here = (IS_WB != 0) && udat_accept && udat_is_wb &&
          (udat_src[`HYL_CORE_W-1:0] == CORE);
      wire mine_srsp = !IS_WB && (srsp_entry == ID[`HYL_ENTRY_W-1:0]);
      wire mine_udat = !IS_WB && !udat_is_wb && (udat_entry == ID[`HYL_ENTRY_W-1:0]);
      // The entry's own blocking bit stands in for the indexed one
      wire comp_ack_mine = s_srsp_valid && srsp_comp_ack && mine_srsp && !e_ack_block[g] &&
          !free_aged_reg && !io_aged_reg;
      wire entry_wb_reserved;
      wire vread_here = !IS_WB && da_done_valid && (da_done_slot[`HYL_SLOT_W-1-:3] == 3'b101) &&
          e_wb_reserved[g] && (e_wb_index[g] == da_done_slot[`HYL_WB_W-1:0]) && e_victim_phase[g];

      hyl_tracker_entry #(
          .IS_WB  (IS_WB),
          .SET_W  (SET_W),
          .NUM_IDS(NUM_IDS)
      ) u_entry (
          .clk(clk),
          .rst(rst),
          .alloc_valid(alloc_here),
          .alloc_line(alloc_line),
          .alloc_agent(alloc_agent),
          .alloc_txid(new_txid),
          .alloc_op(alloc_op),
          .alloc_cos(new_cos),
          .alloc_generation(generation_reg),
          .wb_beat_valid(wb_beat_here),
          .wb_beat(udat_beat),
          .arb_take(arb_grant[g]),
          .arrival_head(arrival_head),
          .arrival_pred(arrival_pred),
          .join_valid(s1_first && (s1_id == ID)),
          .join_head(join_head),
          .join_pred(tail_id),
          .untail((s1_first && tail_found && !tail_retires && tail_match[g]) ||
              (arrival_untail && arrival_match[g]) ||
              (entry_alloc && arrival_behind_s1 && (s1_id == ID))),
          .retire_hot(retire_hot),
          .w_take(w_valid && (w_id == ID)),
          .w_act(w_final_act),
          .w_reason(w_final_reason),
          .w_retry(w_final_retry),
          .w_grant(w_grant),
          .w_deliver(w_deliver),
          .w_comp(w_comp),
          .w_commit(w_commit),
          .w_way(w_way),
          .w_lock(w_lock),
          .w_snp_count(w_snp_count),
          .w_vict(w_vict),
          .w_vict_snoop(w_vict_snoop),
          .w_vict_dirty(w_vict_dirty),
          .w_wb_take(pool_take),
          .w_wb_drop(w_wb_drop),
          .w_wb_index(pool_index_reg[0]),
          .w_mem_read(w_mem_read),
          .join_pos(join_pos),
          .w_set_free((set_count == {`HYL_POS_W{1'b0}}) && !w_front_out_reg),
          .v_take(v_valid && (v_id == ID)),
          .v_snp_count(v_snp_count),
          .leave_valid(leave_valid),
          .leave_reason(leave_reason),
          .leave_pos(leave_pos),
          .leave_set(w_set),
          .set_push(set_push),
          .front_go(front_go),
          .front_keep(front_keep),
          .rel_valid(rel_valid),
          .rel_set(rel_set),
          .mask_update(mask_update),
          .wb_direct_take(direct_take && e_direct_want[g]),
          .snpq_avail(snpq_avail),
          .srsp_take(snp_resp_take && mine_srsp),
          .srsp_data(srsp_body[`HYL_SRSP_DATA]),
          .srsp_dirty(srsp_body[`HYL_SRSP_DIRTY]),
          .srsp_kept(srsp_body[`HYL_SRSP_FINAL] != `HYL_FINAL_I),
          .sdat_take(udat_accept && mine_udat),
          .sdat_beat(udat_beat),
          .mem_done(rd_done_valid && !IS_WB && (rd_done_entry == ID[`HYL_ENTRY_W-1:0])),
          .mem_err(rd_done_err),
          .vread_done(vread_here),
          .wb_req_ack(!IS_WB && wb_req_ack[g%NUM_ENT]),
          .arr_beat0(!IS_WB && arr_beat0 && (arr_entry == ID[`HYL_ENTRY_W-1:0])),
          .ddat_take(!IS_WB && go_take && go_first[g%NUM_ENT]),
          .comp_sent(!IS_WB && comp_sent[g%NUM_ENT]),
          .commit_take(commit_valid && (commit_id == ID)),
          .commit_err(commit_read_err),
          .comp_ack(comp_ack_mine),
          .slot_done(IS_WB && retire_hot[g]),
          .io_end_take(!IS_WB && io_end_take && (io_end_entry == ID[`HYL_ENTRY_W-1:0])),
          .io_cancel(io_end_cancel),
          .io_retire(!IS_WB && pick_retire[g%NUM_ENT]),
          .valid(e_valid[g]),
          .line(e_line[g]),
          .agent(e_agent[g]),
          .txid(e_txid[g]),
          .op(e_op[g]),
          .cos(e_cos[g]),
          .list_tail(e_tail[g]),
          .joined(e_joined[g]),
          .line_head(e_line_head[g]),
          .pred(e_pred[g]),
          .snoop_count(e_snp_count[g]),
          .holds(e_holds[g]),
          .way(e_way[g]),
          .want(entry_want[g]),
          .kind(req_kind[g*`HYL_PASS_W+:`HYL_PASS_W]),
          .pass_class(entry_class[g*2+:2]),
          .generation(e_generation[g]),
          .duse(req_duse[g*`HYL_DUSE_W+:`HYL_DUSE_W]),
          .member(e_member[g]),
          .reason(e_reason[g]),
          .position(e_pos[g]),
          .queue_head(e_queue_head[g]),
          .set_front(e_front[g]),
          .victim_phase(e_victim_phase[g]),
          .active(e_active[g]),
          .ddat_ready(e_ddat_ready[g]),
          .comp_pend(e_comp_pend[g]),
          .wb_send_req(e_send_req[g]),
          .wb_cancel_req(e_cancel_req[g]),
          .wb_index(e_wb_index[g]),
          .wb_reserved(entry_wb_reserved),
          .wb_direct_want(e_direct_want[g]),
          .ack_block(e_ack_block[g]),
          .snp_data(e_snp_data[g]),
          .snp_dirty(e_snp_dirty[g]),
          .snp_kept(e_snp_kept[g]),
          .comp_mode(e_comp_mode[g]),
          .fill_err(e_fill_err[g]),
          .grant(e_grant[g]),
          .retire_req(e_retire_req[g]),
          .io_ended(e_io_ended[g]),
          .io_retire_want(e_io_retire_want[g])
      );

      assign req_want[g] = entry_want[g] && !slot_hold[g];
      assign req_class[g*2+:2] = senior[g] ? 2'd3 : entry_class[g*2+:2];
      assign req_line[g*`HYL_LINE_W+:`HYL_LINE_W] = e_line[g];
      assign e_set_counted[g] = e_set_member[g] && (e_front[g] || !d_front);
      assign req_set_member[g] = e_set_member[g];
      // Class mask that a front entry outside its set's queue holds back
      assign e_front_out[g] = e_front[g] && !e_set_member[g];
      assign req_front_class[g*5+:5] = !e_front_out[g] ? 5'd0 :
          (e_op[g][2] && (e_op[g][1:0] != 2'b00)) ? 5'b10000 :
          (5'b00001 << e_cos[g]);
      assign all_line[g*`HYL_LINE_W+:`HYL_LINE_W] = e_line[g];
      if (g < NUM_ENT) begin : g_lock
        // A core's request may also take any free filter way of its set
        assign req_front_filter[g] = e_front_out[g] && !e_op[g][2] && (e_op[g][1:0] != 2'b11);
        assign ent_holds[g] = e_holds[g];
        assign ent_way[g*`HYL_WAY_W+:`HYL_WAY_W] = e_way[g];
        assign ent_agent[g*`HYL_AGENT_W+:`HYL_AGENT_W] = e_agent[g];
        assign ent_txid[g*`HYL_TXID_W+:`HYL_TXID_W] = e_txid[g];
        assign ent_grant[g*2+:2] = e_grant[g];
        assign ent_wb_index[g*`HYL_WB_W+:`HYL_WB_W] = e_wb_index[g];
        assign ent_io[g] = e_op[g][2];
        assign e_wb_reserved[g] = entry_wb_reserved;
      end else begin : g_slot
        // A slot holds its entry in the victim writer
        assign e_wb_reserved[g] = vw_reserved && (vw_slot == CORE);
        wire unused_slot_reserved = &{1'b0, entry_wb_reserved};
      end
    end
  endgenerate

endmodule
