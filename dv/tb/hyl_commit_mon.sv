`include "hyl_defs.vh"

// Bound into every hyl_slice: reports commit, alloc and retire to the C model
module hyl_commit_mon #(
    parameter SLICE_ID = 0
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       commit_valid,
    input logic [    `HYL_SLOT_W-1:0] commit_entry,
    input logic [    `HYL_LINE_W-1:0] commit_line,
    input logic [     `HYL_TXN_W-1:0] commit_txn,
    input logic [   `HYL_AGENT_W-1:0] commit_agent,
    input logic [                1:0] commit_grant,
    input logic [ `HYL_NUM_CORES-1:0] commit_presence,
    input logic                       commit_excl,
    input logic                       commit_llc_dirty,
    input logic                       alloc_valid,
    input logic [    `HYL_SLOT_W-1:0] alloc_entry,
    input logic                       retire_valid,
    input logic [    `HYL_SLOT_W-1:0] retire_entry
);

  import hyl_ref_dpi::*;

  // Tracker entries, then one writeback slot per core
  localparam int NUM_SLOTS = `HYL_ENTRIES + `HYL_NUM_CORES;
  localparam int SLOT_BASE = `HYL_ENTRIES;

  // Cycle numbers count rising clock edges from time zero, the first edge
  // being cycle 0, so that they match the testbench's own count. The
  // counter is set in an initial block because a random-start run may fill
  // this instance's variables along with the slice's.
  longint cycle_count;
  initial cycle_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
  end

  // Event X or reset: no event
  wire in_reset = (rst !== 1'b0);

  // Occupancy
  logic [(1<<`HYL_SLOT_W)-1:0] busy_reg;
  logic [(1<<`HYL_SLOT_W)-1:0] busy_next;

  always @(*) begin
    busy_next = busy_reg;
    if (retire_valid) begin
      busy_next[retire_entry] = 1'b0;
    end
    if (alloc_valid) begin
      busy_next[alloc_entry] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= '0;
    end else begin
      busy_reg <= busy_next;
    end
  end

  // Reference model calls: commit, then retire, then alloc, because an entry
  // may retire and be taken again in one cycle
  always @(posedge clk) begin
    if (!in_reset) begin
      if (commit_valid === 1'b1) begin
        if (hyl_ref_commit(
                SLICE_ID,
                int'(commit_entry),
                longint'(commit_line),
                int'(commit_txn),
                int'(commit_agent),
                int'(commit_grant),
                int'(commit_presence),
                int'(commit_excl),
                int'(commit_llc_dirty),
                cycle_count
            ) != 0) begin
          $error("hyl_commit_mon: slice %0d entry %0d commit differs from the reference model",
                 SLICE_ID, commit_entry);
        end
      end
      if (retire_valid === 1'b1) begin
        if (hyl_ref_retire(SLICE_ID, int'(retire_entry), cycle_count) != 0) begin
          $error("hyl_commit_mon: slice %0d entry %0d retire refused by the reference model",
                 SLICE_ID, retire_entry);
        end
      end
      if (alloc_valid === 1'b1) begin
        if (hyl_ref_alloc(SLICE_ID, int'(alloc_entry), cycle_count) != 0) begin
          $error("hyl_commit_mon: slice %0d entry %0d alloc refused by the reference model",
                 SLICE_ID, alloc_entry);
        end
      end

      // Slice 0 also runs the model's retirement watchdog
      if (SLICE_ID == 0) begin
        if (hyl_ref_tick(cycle_count) != 0) begin
          $error("hyl_commit_mon: an entry missed the retirement bound");
        end
      end
    end
  end

  // Hook signals are known
  a_valid_known :
  assert property (@(posedge clk) disable iff (in_reset)
      !$isunknown({commit_valid, alloc_valid, retire_valid}))
  else $error("hyl_commit_mon: slice %0d hook valid is X", SLICE_ID);

  a_commit_known :
  assert property (@(posedge clk) disable iff (in_reset)
      commit_valid |-> !$isunknown({
        commit_entry,
        commit_line,
        commit_txn,
        commit_agent,
        commit_grant,
        commit_presence,
        commit_excl,
        commit_llc_dirty
      }))
  else $error("hyl_commit_mon: slice %0d commit field is X", SLICE_ID);

  a_alloc_known :
  assert property (@(posedge clk) disable iff (in_reset)
      alloc_valid |-> !$isunknown(alloc_entry))
  else $error("hyl_commit_mon: slice %0d alloc entry is X", SLICE_ID);

  a_retire_known :
  assert property (@(posedge clk) disable iff (in_reset)
      retire_valid |-> !$isunknown(retire_entry))
  else $error("hyl_commit_mon: slice %0d retire entry is X", SLICE_ID);

  // Entries in range and in use
  a_alloc_range :
  assert property (@(posedge clk) disable iff (in_reset)
      alloc_valid |-> int'(alloc_entry) < NUM_SLOTS)
  else $error("hyl_commit_mon: slice %0d alloc of entry %0d", SLICE_ID, alloc_entry);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset)
      alloc_valid |-> !busy_reg[alloc_entry] || (retire_valid && retire_entry == alloc_entry))
  else $error("hyl_commit_mon: slice %0d alloc of busy entry %0d", SLICE_ID, alloc_entry);

  a_retire_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      retire_valid |-> busy_reg[retire_entry])
  else $error("hyl_commit_mon: slice %0d retire of free entry %0d", SLICE_ID, retire_entry);

  a_commit_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      commit_valid |-> busy_reg[commit_entry] && int'(commit_entry) < NUM_SLOTS)
  else $error("hyl_commit_mon: slice %0d commit of free entry %0d", SLICE_ID, commit_entry);

  // Commit encodings
  a_commit_txn :
  assert property (@(posedge clk) disable iff (in_reset)
      commit_valid |-> commit_txn inside {
        `HYL_TXN_READ_SHARED,
        `HYL_TXN_READ_UNIQUE,
        `HYL_TXN_UPGRADE,
        `HYL_TXN_IO_READ,
        `HYL_TXN_IO_WRITE_PART,
        `HYL_TXN_IO_WRITE_FULL,
        `HYL_TXN_WRITE_BACK,
        `HYL_TXN_EVICT_CLEAN,
        `HYL_TXN_MAINT_CLEAN,
        `HYL_TXN_MAINT_FLUSH
      })
  else $error("hyl_commit_mon: slice %0d commit type %0d", SLICE_ID, commit_txn);

  a_commit_slot_owner :
  assert property (@(posedge clk) disable iff (in_reset)
      commit_valid && int'(commit_entry) >= SLOT_BASE |->
      (commit_txn == `HYL_TXN_WRITE_BACK || commit_txn == `HYL_TXN_EVICT_CLEAN) &&
      int'(commit_agent) == int'(commit_entry) - SLOT_BASE)
  else $error("hyl_commit_mon: slice %0d writeback slot %0d commits %0d by %0d",
              SLICE_ID, commit_entry, commit_txn, commit_agent);

  a_commit_exclusive :
  assert property (@(posedge clk) disable iff (in_reset)
      commit_valid && commit_excl && commit_presence != '0 |-> $onehot(commit_presence))
  else $error("hyl_commit_mon: slice %0d exclusive bit with presence %b", SLICE_ID,
              commit_presence);

endmodule

bind hyl_slice hyl_commit_mon #(
    .SLICE_ID(SLICE_ID)
) u_commit_mon (
    .clk             (clk),
    .rst             (rst),
    .commit_valid    (commit_valid),
    .commit_entry    (commit_entry),
    .commit_line     (commit_line),
    .commit_txn      (commit_txn),
    .commit_agent    (commit_agent),
    .commit_grant    (commit_grant),
    .commit_presence (commit_presence),
    .commit_excl     (commit_excl),
    .commit_llc_dirty(commit_llc_dirty),
    .alloc_valid     (alloc_valid),
    .alloc_entry     (alloc_entry),
    .retire_valid    (retire_valid),
    .retire_entry    (retire_entry)
);
