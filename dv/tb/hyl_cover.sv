`include "hyl_defs.vh"

// Cover points of the test plan, bound into every hyl_slice
module hyl_cover (
    input logic clk,
    input logic rst,

    input logic                                s_req_valid,
    input logic                                s_req_ready,
    input logic [ `HYL_AGENT_W+`HYL_REQ_W-1:0] s_req_flit,
    input logic                                s_srsp_valid,
    input logic                                s_srsp_ready,
    input logic [`HYL_AGENT_W+`HYL_SRSP_W-1:0] s_srsp_flit,
    input logic                                m_snp_valid,
    input logic                                m_snp_ready,
    input logic [  `HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit,
    input logic                                m_drsp_valid,
    input logic                                m_drsp_ready,
    input logic [`HYL_AGENT_W+`HYL_DRSP_W-1:0] m_drsp_flit,

    input logic                       m_mem_rd_valid,
    input logic                       m_mem_rd_ready,
    input logic [    `HYL_LINE_W-1:0] m_mem_rd_line,
    input logic                       s_mem_rdata_valid,
    input logic                       s_mem_rdata_ready,
    input logic [   `HYL_ENTRY_W-1:0] s_mem_rdata_id,
    input logic                       s_mem_rdata_err,
    input logic                       m_mem_wr_valid,
    input logic                       m_mem_wr_ready,
    input logic [                4:0] m_mem_wr_id,
    input logic [    `HYL_LINE_W-1:0] m_mem_wr_line,
    input logic                       s_mem_wresp_valid,
    input logic [                4:0] s_mem_wresp_id,

    input logic cfg_mask_update,
    input logic [`HYL_EVT_W-1:0] evt,
    input logic ecc_err_valid,

    input logic                      commit_valid,
    input logic [   `HYL_SLOT_W-1:0] commit_entry,
    input logic [   `HYL_LINE_W-1:0] commit_line,
    input logic [    `HYL_TXN_W-1:0] commit_txn,
    input logic [  `HYL_AGENT_W-1:0] commit_agent,
    input logic [               1:0] commit_grant,
    input logic [`HYL_NUM_CORES-1:0] commit_presence,
    input logic                      commit_excl,
    input logic                      alloc_valid,
    input logic [   `HYL_SLOT_W-1:0] alloc_entry,
    input logic                      retire_valid,
    input logic [   `HYL_SLOT_W-1:0] retire_entry,

    // White-box taps: the hooks show neither park reasons nor the writeback buffer
    input logic                         pass_parked,
    input logic                         pass_retry,
    input logic [    `HYL_WAIT_W-1:0]   pass_reason,
    input logic [      `HYL_ID_W-1:0]   pass_id,
    input logic [                39:0]  set_waiters,
    input logic [       `HYL_WAYS-1:0]  decide_candidates,
    input logic                         wake_update,
    input logic [`HYL_WB_ENTRIES-1:0]   wb_free
);

  localparam int NUM_SLOTS = `HYL_ENTRIES + `HYL_NUM_CORES;

  // Transaction table rows
  localparam int ROW_RS_NONE_E = 0;
  localparam int ROW_RS_OWNER_F = 1;
  localparam int ROW_RS_OWNER_E = 2;
  localparam int ROW_RS_FORWARDER_F = 3;
  localparam int ROW_RS_NO_FORWARDER_F = 4;
  localparam int ROW_RU_NONE_E = 5;
  localparam int ROW_RU_OWNER_M = 6;
  localparam int ROW_RU_OWNER_E = 7;
  localparam int ROW_RU_SHARERS_E = 8;
  localparam int ROW_UPGRADE_SET_COMP = 9;
  localparam int ROW_UPGRADE_CLEAR_E = 10;
  localparam int ROW_UPGRADE_CLEAR_M = 11;
  localparam int ROW_WB_OWNER = 12;
  localparam int ROW_WB_NOT_OWNER = 13;
  localparam int ROW_EVICT_CLEAN = 14;
  localparam int ROW_RS_ERR = 15;
  localparam int ROW_RU_ERR = 16;
  localparam int NUM_ROWS = 17;

  // Snoop response classes
  localparam int RSP_NO_DATA = 0;
  localparam int RSP_CLEAN = 1;
  localparam int RSP_DIRTY = 2;

  wire [`HYL_AGENT_W-1:0] req_agent = s_req_flit[`HYL_AGENT_W+`HYL_REQ_W-1-:`HYL_AGENT_W];
  wire [`HYL_LINE_W-1:0] req_line = s_req_flit[`HYL_REQ_LINE];
  wire [`HYL_REQ_OP_W-1:0] req_op = s_req_flit[`HYL_REQ_OP];
  wire [`HYL_CORE_W-1:0] srsp_core = s_srsp_flit[`HYL_AGENT_W+`HYL_SRSP_W-2-:`HYL_CORE_W];
  wire [`HYL_CORE_W-1:0] snp_core = m_snp_flit[`HYL_CORE_W+`HYL_SNP_W-1-:`HYL_CORE_W];
  wire [`HYL_ENTRY_W-1:0] snp_entry = m_snp_flit[`HYL_SNP_ENTRY];
  wire [`HYL_ENTRY_W-1:0] srsp_entry = s_srsp_flit[`HYL_SRSP_ENTRY];
  wire [`HYL_ENTRY_W-1:0] drsp_entry = m_drsp_flit[`HYL_DRSP_ENTRY];

  // Presence left by the last commit of each line: {excl, vector}
  logic [`HYL_NUM_CORES:0] line_state[logic [`HYL_LINE_W-1:0]];

  // Per-entry record, cleared at alloc
  logic [1:0] snp_op[`HYL_ENTRIES][`HYL_NUM_CORES];
  logic [`HYL_LINE_W-1:0] snp_line[`HYL_ENTRIES][`HYL_NUM_CORES];
  logic [`HYL_NUM_CORES-1:0] snp_sent[`HYL_ENTRIES];
  logic [`HYL_NUM_CORES-1:0] snp_dirty[`HYL_ENTRIES];
  logic [`HYL_ENTRIES-1:0] got_comp;
  logic [`HYL_ENTRIES-1:0] got_read_err;
  logic [NUM_SLOTS-1:0] committed;
  logic [`HYL_TXN_W-1:0] c_txn[NUM_SLOTS];
  logic [`HYL_LINE_W-1:0] c_line[NUM_SLOTS];
  logic [`HYL_AGENT_W-1:0] c_agent[NUM_SLOTS];
  logic [1:0] c_grant[NUM_SLOTS];
  logic [`HYL_NUM_CORES:0] c_before[NUM_SLOTS];

  // Occupancy of tracker, memory reads and pending writes
  int tracker_count;
  int reads_open;
  logic [`HYL_PEND_WRITES-1:0] write_open;
  logic [`HYL_LINE_W-1:0] write_line[`HYL_PEND_WRITES];
  logic hazard_seen[logic [`HYL_LINE_W-1:0]];
  logic hazard_cleared[logic [`HYL_LINE_W-1:0]];

  // A pass sees wake events from S1 to its write stage, four cycles in all
  localparam int FLIGHT = 3;
  logic [FLIGHT-1:0] mask_flight;
  logic [FLIGHT-1:0] wake_flight;
  logic decide_blocked;
  logic [39:0] parked_blocked;
  logic parked;

  // Working values of the clocked block
  int slot;
  int row;
  int answer;
  logic [1:0] answered_op;
  logic [`HYL_LINE_W-1:0] answered_line;
  logic [`HYL_NUM_CORES:0] cleared_state;

  // One-cycle pulses read by the cover statements
  logic [NUM_ROWS-1:0] row_hit;
  logic [3:0][2:0][2:0] snoop_hit;
  logic backinv_dirty_hit;
  logic read_err_victim_hit;
  logic hazard_wait_hit;

  assign parked = pass_parked && !pass_retry;

  // Table row of a retiring transaction
  function automatic int row_of(input int slot);
    logic own_snoop;
    logic excl_before;
    logic [`HYL_NUM_CORES-1:0] vector_before;
    logic [`HYL_CORE_W-1:0] writer;
    own_snoop = 1'b0;
    row_of = -1;
    if (slot < `HYL_ENTRIES)
      for (int c = 0; c < `HYL_NUM_CORES; c++)
        if (snp_sent[slot][c] && snp_line[slot][c] == c_line[slot]) own_snoop = 1'b1;
    excl_before = c_before[slot][`HYL_NUM_CORES];
    vector_before = c_before[slot][`HYL_NUM_CORES-1:0];
    writer = c_agent[slot][`HYL_CORE_W-1:0];
    row_of = -1;
    case (c_txn[slot])
      `HYL_TXN_READ_SHARED:
      if (c_grant[slot] == `HYL_GRANT_NONE) row_of = ROW_RS_ERR;
      else if (!own_snoop) row_of = (c_grant[slot] == `HYL_GRANT_E) ? ROW_RS_NONE_E : ROW_RS_NO_FORWARDER_F;
      else if (c_grant[slot] == `HYL_GRANT_E) row_of = ROW_RS_OWNER_E;
      else row_of = excl_before ? ROW_RS_OWNER_F : ROW_RS_FORWARDER_F;
      `HYL_TXN_READ_UNIQUE:
      if (c_grant[slot] == `HYL_GRANT_NONE) row_of = ROW_RU_ERR;
      else if (!own_snoop) row_of = ROW_RU_NONE_E;
      else if (!excl_before) row_of = ROW_RU_SHARERS_E;
      else row_of = (c_grant[slot] == `HYL_GRANT_M) ? ROW_RU_OWNER_M : ROW_RU_OWNER_E;
      `HYL_TXN_UPGRADE:
      if (got_comp[slot]) row_of = ROW_UPGRADE_SET_COMP;
      else if (c_grant[slot] == `HYL_GRANT_M) row_of = ROW_UPGRADE_CLEAR_M;
      else if (c_grant[slot] == `HYL_GRANT_E) row_of = ROW_UPGRADE_CLEAR_E;
      `HYL_TXN_WRITE_BACK:
      row_of = (excl_before && vector_before == (1 << writer)) ? ROW_WB_OWNER : ROW_WB_NOT_OWNER;
      `HYL_TXN_EVICT_CLEAN: row_of = ROW_EVICT_CLEAN;
      default: row_of = -1;
    endcase
  endfunction

  always @(posedge clk) begin
    row_hit <= '0;
    snoop_hit <= '0;
    backinv_dirty_hit <= 1'b0;
    read_err_victim_hit <= 1'b0;
    hazard_wait_hit <= 1'b0;

    if (rst) begin
      line_state.delete();
      hazard_seen.delete();
      hazard_cleared.delete();
      committed = '0;
      got_comp = '0;
      got_read_err = '0;
      tracker_count <= 0;
      reads_open <= 0;
      write_open <= '0;
      mask_flight <= '0;
      wake_flight <= '0;
      decide_blocked <= 1'b0;
      parked_blocked <= '0;
      for (int e = 0; e < `HYL_ENTRIES; e++) begin
        snp_sent[e] = '0;
        snp_dirty[e] = '0;
      end
    end else begin
      // Occupancy
      tracker_count <= tracker_count
          + ((alloc_valid && alloc_entry < `HYL_ENTRIES) ? 1 : 0)
          - ((retire_valid && retire_entry < `HYL_ENTRIES) ? 1 : 0);
      reads_open <= reads_open + ((m_mem_rd_valid && m_mem_rd_ready) ? 1 : 0)
          - ((s_mem_rdata_valid && s_mem_rdata_ready) ? 1 : 0);

      // Wake events in flight and set waiters with every allowed way locked
      mask_flight <= {mask_flight[FLIGHT-2:0], cfg_mask_update};
      wake_flight <= {wake_flight[FLIGHT-2:0], wake_update};
      decide_blocked <= decide_candidates == '0;
      if (parked && pass_reason == `HYL_WAIT_SET)
        parked_blocked <= (parked_blocked & set_waiters) | (40'(decide_blocked) << pass_id);
      else
        parked_blocked <= parked_blocked & set_waiters;

      // Per-entry records are only read here, so they are written at once and a
      // commit and retirement in the same cycle still meet
      if (alloc_valid && alloc_entry < `HYL_ENTRIES) begin
        snp_sent[alloc_entry[`HYL_ENTRY_W-1:0]] = '0;
        snp_dirty[alloc_entry[`HYL_ENTRY_W-1:0]] = '0;
        got_comp[alloc_entry[`HYL_ENTRY_W-1:0]] = 1'b0;
        got_read_err[alloc_entry[`HYL_ENTRY_W-1:0]] = 1'b0;
      end
      if (alloc_valid && alloc_entry < NUM_SLOTS) committed[alloc_entry] = 1'b0;

      // Snoops and their answers
      if (m_snp_valid && m_snp_ready) begin
        snp_op[snp_entry][snp_core] = m_snp_flit[`HYL_SNP_OP];
        snp_line[snp_entry][snp_core] = m_snp_flit[`HYL_SNP_LINE];
        snp_sent[snp_entry][snp_core] = 1'b1;
      end
      if (s_srsp_valid && s_srsp_ready && s_srsp_flit[`HYL_SRSP_KIND] == `HYL_SRSP_SNP_RESP
          && snp_sent[srsp_entry][srsp_core]) begin
        answered_op = snp_op[srsp_entry][srsp_core];
        answered_line = snp_line[srsp_entry][srsp_core];
        if (!s_srsp_flit[`HYL_SRSP_DATA]) answer = RSP_NO_DATA;
        else if (s_srsp_flit[`HYL_SRSP_DIRTY]) answer = RSP_DIRTY;
        else answer = RSP_CLEAN;
        if (s_srsp_flit[`HYL_SRSP_FINAL] <= `HYL_FINAL_KEEP)
          snoop_hit[answered_op][answer][s_srsp_flit[`HYL_SRSP_FINAL]] <= 1'b1;
        if (answer == RSP_DIRTY) snp_dirty[srsp_entry][srsp_core] = 1'b1;
        // A back-invalidation leaves no commit, so clear the holder here
        if (answered_op == `HYL_SNP_INV && line_state.exists(answered_line)) begin
          cleared_state = line_state[answered_line];
          cleared_state[srsp_core] = 1'b0;
          if (cleared_state[`HYL_NUM_CORES-1:0] == '0) line_state.delete(answered_line);
          else line_state[answered_line] = cleared_state;
        end
      end
      if (m_drsp_valid && m_drsp_ready && m_drsp_flit[`HYL_DRSP_OP] == `HYL_DRSP_COMP)
        got_comp[drsp_entry] = 1'b1;
      if (s_mem_rdata_valid && s_mem_rdata_ready && s_mem_rdata_err)
        got_read_err[s_mem_rdata_id] = 1'b1;

      // Commit
      if (commit_valid && commit_entry < NUM_SLOTS) begin
        committed[commit_entry] = 1'b1;
        c_txn[commit_entry] = commit_txn;
        c_line[commit_entry] = commit_line;
        c_agent[commit_entry] = commit_agent;
        c_grant[commit_entry] = commit_grant;
        c_before[commit_entry] = line_state.exists(commit_line) ? line_state[commit_line] : '0;
        if (commit_presence == '0) line_state.delete(commit_line);
        else line_state[commit_line] = {commit_excl, commit_presence};
      end

      // Retirement: classify the whole transaction
      if (retire_valid && retire_entry < NUM_SLOTS && committed[retire_entry]) begin
        slot = int'(retire_entry);
        row = row_of(slot);
        if (row >= 0) row_hit[row] <= 1'b1;
        if (slot < `HYL_ENTRIES)
          for (int c = 0; c < `HYL_NUM_CORES; c++)
            if (snp_sent[slot][c] && snp_line[slot][c] != c_line[slot]) begin
              if (snp_dirty[slot][c]) backinv_dirty_hit <= 1'b1;
              if (got_read_err[slot]) read_err_victim_hit <= 1'b1;
            end
        committed[retire_entry] = 1'b0;
      end

      // Memory writes and a read waiting behind one
      if (m_mem_wr_valid && m_mem_wr_ready && m_mem_wr_id < `HYL_PEND_WRITES) begin
        write_open[m_mem_wr_id] <= 1'b1;
        write_line[m_mem_wr_id] <= m_mem_wr_line;
      end
      if (s_mem_wresp_valid && s_mem_wresp_id < `HYL_PEND_WRITES) begin
        write_open[s_mem_wresp_id] <= 1'b0;
        if (hazard_seen.exists(write_line[s_mem_wresp_id]))
          hazard_cleared[write_line[s_mem_wresp_id]] = 1'b1;
      end
      if (s_req_valid && s_req_ready && req_op <= `HYL_REQ_IO_READ)
        for (int w = 0; w < `HYL_PEND_WRITES; w++)
          if (write_open[w] && write_line[w] == req_line) hazard_seen[req_line] = 1'b1;
      if (m_mem_rd_valid && m_mem_rd_ready && hazard_seen.exists(m_mem_rd_line)) begin
        if (hazard_cleared.exists(m_mem_rd_line)) hazard_wait_hit <= 1'b1;
        hazard_seen.delete(m_mem_rd_line);
        hazard_cleared.delete(m_mem_rd_line);
      end
    end
  end

  // Transaction table
  c_rs_none_e :
  cover property (@(posedge clk) row_hit[ROW_RS_NONE_E]);
  c_rs_owner_f :
  cover property (@(posedge clk) row_hit[ROW_RS_OWNER_F]);
  c_rs_owner_e :
  cover property (@(posedge clk) row_hit[ROW_RS_OWNER_E]);
  c_rs_forwarder_f :
  cover property (@(posedge clk) row_hit[ROW_RS_FORWARDER_F]);
  c_rs_no_forwarder_f :
  cover property (@(posedge clk) row_hit[ROW_RS_NO_FORWARDER_F]);
  c_ru_none_e :
  cover property (@(posedge clk) row_hit[ROW_RU_NONE_E]);
  c_ru_owner_m :
  cover property (@(posedge clk) row_hit[ROW_RU_OWNER_M]);
  c_ru_owner_e :
  cover property (@(posedge clk) row_hit[ROW_RU_OWNER_E]);
  c_ru_sharers_e :
  cover property (@(posedge clk) row_hit[ROW_RU_SHARERS_E]);
  c_upgrade_set_comp :
  cover property (@(posedge clk) row_hit[ROW_UPGRADE_SET_COMP]);
  c_upgrade_clear_e :
  cover property (@(posedge clk) row_hit[ROW_UPGRADE_CLEAR_E]);
  c_upgrade_clear_m :
  cover property (@(posedge clk) row_hit[ROW_UPGRADE_CLEAR_M]);
  c_wb_owner :
  cover property (@(posedge clk) row_hit[ROW_WB_OWNER]);
  c_wb_not_owner :
  cover property (@(posedge clk) row_hit[ROW_WB_NOT_OWNER]);
  c_evict_clean :
  cover property (@(posedge clk) row_hit[ROW_EVICT_CLEAN]);
  c_rs_err :
  cover property (@(posedge clk) row_hit[ROW_RS_ERR]);
  c_ru_err :
  cover property (@(posedge clk) row_hit[ROW_RU_ERR]);

  // Snoop type and answer, as the specification's snoop response table
  c_snp_shared_dirty_s :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_SHARED][RSP_DIRTY][`HYL_FINAL_S]);
  c_snp_shared_clean_s :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_SHARED][RSP_CLEAN][`HYL_FINAL_S]);
  c_snp_shared_none_s :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_SHARED][RSP_NO_DATA][`HYL_FINAL_S]);
  c_snp_shared_none_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_SHARED][RSP_NO_DATA][`HYL_FINAL_I]);
  c_snp_shared_dirty_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_SHARED][RSP_DIRTY][`HYL_FINAL_I]);
  c_snp_unique_dirty_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_UNIQUE][RSP_DIRTY][`HYL_FINAL_I]);
  c_snp_unique_clean_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_UNIQUE][RSP_CLEAN][`HYL_FINAL_I]);
  c_snp_unique_none_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_UNIQUE][RSP_NO_DATA][`HYL_FINAL_I]);
  c_snp_inv_dirty_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_INV][RSP_DIRTY][`HYL_FINAL_I]);
  c_snp_inv_none_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_INV][RSP_NO_DATA][`HYL_FINAL_I]);
  c_snp_once_dirty_keep :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_ONCE][RSP_DIRTY][`HYL_FINAL_KEEP]);
  c_snp_once_none_keep :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_ONCE][RSP_NO_DATA][`HYL_FINAL_KEEP]);
  c_snp_once_none_i :
  cover property (@(posedge clk) snoop_hit[`HYL_SNP_ONCE][RSP_NO_DATA][`HYL_FINAL_I]);

  // Parking, errors and full resources
  c_park :
  cover property (@(posedge clk) disable iff (rst) evt[`HYL_EVT_PARK]);
  c_park_set :
  cover property (@(posedge clk) disable iff (rst) parked && pass_reason == `HYL_WAIT_SET);
  c_park_wb :
  cover property (@(posedge clk) disable iff (rst) parked && pass_reason == `HYL_WAIT_WB);
  c_park_snpq :
  cover property (@(posedge clk) disable iff (rst) parked && pass_reason == `HYL_WAIT_SNPQ);
  c_wake_race_release :
  cover property (@(posedge clk) disable iff (rst) pass_parked && pass_retry
                  && !wake_update && wake_flight == '0);
  c_wake_race_mask_write :
  cover property (@(posedge clk) disable iff (rst) pass_parked && pass_retry
                  && (cfg_mask_update || mask_flight != '0));
  c_wb_buffer_full :
  cover property (@(posedge clk) disable iff (rst) wb_free == '0);
  c_backinv_dirty :
  cover property (@(posedge clk) backinv_dirty_hit);
  c_read_err_with_victim :
  cover property (@(posedge clk) read_err_victim_hit);
  c_ecc_single :
  cover property (@(posedge clk) disable iff (rst) evt[`HYL_EVT_ECC_CORRECTED]);
  c_ecc_double :
  cover property (@(posedge clk) disable iff (rst) ecc_err_valid);
  c_mask_write_all_locked :
  cover property (@(posedge clk) disable iff (rst) cfg_mask_update
                  && (parked_blocked & set_waiters) != '0);
  c_tracker_full :
  cover property (@(posedge clk) disable iff (rst) tracker_count == `HYL_ENTRIES);
  c_read_slots_full :
  cover property (@(posedge clk) disable iff (rst) reads_open == `HYL_MAX_MEM_READS);
  c_pending_writes_full :
  cover property (@(posedge clk) disable iff (rst) write_open == '1);
  c_read_after_write_wait :
  cover property (@(posedge clk) hazard_wait_hit);

endmodule

bind hyl_slice hyl_cover u_hyl_cover (
    .clk              (clk),
    .rst              (rst),
    .s_req_valid      (s_req_valid),
    .s_req_ready      (s_req_ready),
    .s_req_flit       (s_req_flit),
    .s_srsp_valid     (s_srsp_valid),
    .s_srsp_ready     (s_srsp_ready),
    .s_srsp_flit      (s_srsp_flit),
    .m_snp_valid      (m_snp_valid),
    .m_snp_ready      (m_snp_ready),
    .m_snp_flit       (m_snp_flit),
    .m_drsp_valid     (m_drsp_valid),
    .m_drsp_ready     (m_drsp_ready),
    .m_drsp_flit      (m_drsp_flit),
    .m_mem_rd_valid   (m_mem_rd_valid),
    .m_mem_rd_ready   (m_mem_rd_ready),
    .m_mem_rd_line    (m_mem_rd_line),
    .s_mem_rdata_valid(s_mem_rdata_valid),
    .s_mem_rdata_ready(s_mem_rdata_ready),
    .s_mem_rdata_id   (s_mem_rdata_id),
    .s_mem_rdata_err  (s_mem_rdata_err),
    .m_mem_wr_valid   (m_mem_wr_valid),
    .m_mem_wr_ready   (m_mem_wr_ready),
    .m_mem_wr_id      (m_mem_wr_id),
    .m_mem_wr_line    (m_mem_wr_line),
    .s_mem_wresp_valid(s_mem_wresp_valid),
    .s_mem_wresp_id   (s_mem_wresp_id),
    .cfg_mask_update  (cfg_mask_update),
    .evt              (evt),
    .ecc_err_valid    (ecc_err_valid),
    .commit_valid     (commit_valid),
    .commit_entry     (commit_entry),
    .commit_line      (commit_line),
    .commit_txn       (commit_txn),
    .commit_agent     (commit_agent),
    .commit_grant     (commit_grant),
    .commit_presence  (commit_presence),
    .commit_excl      (commit_excl),
    .alloc_valid      (alloc_valid),
    .alloc_entry      (alloc_entry),
    .retire_valid     (retire_valid),
    .retire_entry     (retire_entry),
    .pass_parked      (u_tracker.w_parked),
    .pass_retry       (u_tracker.w_final_retry),
    .pass_reason      (u_tracker.w_final_reason),
    .pass_id          (u_tracker.w_id),
    .set_waiters      (u_tracker.req_set_member),
    .decide_candidates(u_pipe.u_tag_pipe.repl_cand),
    .wake_update      (wake_update),
    .wb_free          (u_mem_handler.wb_free)
);
