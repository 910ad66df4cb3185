// Bound checker for hyl_data_array
`include "hyl_defs.vh"

module hyl_data_array_chk (
    input logic                   clk,
    input logic                   rst,
    input logic                   rd_valid,
    input logic [            1:0] rd_bank,
    input logic                   wr_valid,
    input logic [            1:0] wr_bank,
    input logic [`HYL_SLOT_W-1:0] rd_slot,
    input logic [`HYL_SLOT_W-1:0] wr_slot,
    input logic                   rd_a_valid_reg,
    input logic [            1:0] rd_a_bank_reg,
    input logic                   wr_a_valid_reg,
    input logic [            1:0] wr_a_bank_reg,
    input logic                   buf_wr_valid,
    input logic                   buf_wr_beat,
    input logic [`HYL_SLOT_W-1:0] buf_wr_slot,
    input logic                   buf_wr_err,
    input logic                   buf_rd_valid,
    input logic                   buf_rd_beat,
    input logic [`HYL_SLOT_W-1:0] buf_rd_slot,
    input logic                   done_valid,
    input logic [`HYL_SLOT_W-1:0] done_slot,
    input logic                   ecc_corrected,
    input logic                   ecc_uncorrectable
);

  // Caller side: a command holds its bank for the two cycles after it
  a_rd_one_per_two_cycles :
  assert property (@(posedge clk) disable iff (rst) rd_valid |=> !rd_valid)
  else $error("hyl_data_array: read commands in consecutive cycles");

  a_wr_one_per_two_cycles :
  assert property (@(posedge clk) disable iff (rst) wr_valid |=> !wr_valid)
  else $error("hyl_data_array: write commands in consecutive cycles");

  a_rd_wr_same_bank :
  assert property (@(posedge clk) disable iff (rst) !(rd_valid && wr_valid && rd_bank == wr_bank))
  else $error("hyl_data_array: read and write command to bank %0d in one cycle", rd_bank);

  a_rd_after_wr_busy :
  assert property (@(posedge clk) disable iff (rst) wr_valid |=> !(rd_valid && rd_bank == $past(
      wr_bank
  )))
  else $error("hyl_data_array: read command to bank %0d while a write holds it", rd_bank);

  a_wr_after_rd_busy :
  assert property (@(posedge clk) disable iff (rst) rd_valid |=> !(wr_valid && wr_bank == $past(
      rd_bank
  )))
  else $error("hyl_data_array: write command to bank %0d while a read holds it", wr_bank);

  a_slots_in_range :
  assert property (@(posedge clk) disable iff (rst)
      (!rd_valid || rd_slot < `HYL_SLOTS) && (!wr_valid || wr_slot < `HYL_SLOTS))
  else $error("hyl_data_array: command slot out of range");

  // Inside: one access per bank and cycle
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (rst)
      !(rd_a_valid_reg && wr_a_valid_reg && rd_a_bank_reg == wr_a_bank_reg))
  else $error("hyl_data_array: bank %0d read and written in one cycle", rd_a_bank_reg);

  // Buffer side: beat 1 follows beat 0 of the same slot
  a_buf_wr_pair :
  assert property (@(posedge clk) disable iff (rst)
      buf_wr_valid && !buf_wr_beat |=> buf_wr_valid && buf_wr_beat && buf_wr_slot == $past(
      buf_wr_slot
  ))
  else $error("hyl_data_array: buffer write beat 1 did not follow beat 0");

  a_buf_rd_pair :
  assert property (@(posedge clk) disable iff (rst)
      buf_rd_valid && !buf_rd_beat |=> buf_rd_valid && buf_rd_beat && buf_rd_slot == $past(
      buf_rd_slot
  ))
  else $error("hyl_data_array: buffer read beat 1 did not follow beat 0");

  a_done_with_beat1 :
  assert property (@(posedge clk) disable iff (rst)
      done_valid |-> buf_wr_valid && buf_wr_beat && done_slot == buf_wr_slot)
  else $error("hyl_data_array: done without the beat 1 write");

  a_ecc_with_write :
  assert property (@(posedge clk) disable iff (rst)
      (ecc_corrected || ecc_uncorrectable) |-> buf_wr_valid)
  else $error("hyl_data_array: ECC report without a buffer write");

  a_uncorrectable_flagged :
  assert property (@(posedge clk) disable iff (rst) ecc_uncorrectable |-> buf_wr_err)
  else $error("hyl_data_array: uncorrectable beat written without err");

  a_control_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {buf_wr_valid, buf_rd_valid, done_valid, ecc_corrected, ecc_uncorrectable}
  ))
  else $error("hyl_data_array: unknown control output");

endmodule

bind hyl_data_array hyl_data_array_chk u_hyl_data_array_chk (
    .clk              (clk),
    .rst              (rst),
    .rd_valid         (rd_valid),
    .rd_bank          (rd_bank),
    .wr_valid         (wr_valid),
    .wr_bank          (wr_bank),
    .rd_slot          (rd_slot),
    .wr_slot          (wr_slot),
    .rd_a_valid_reg   (rd_a_valid_reg),
    .rd_a_bank_reg    (rd_a_bank_reg),
    .wr_a_valid_reg   (wr_a_valid_reg),
    .wr_a_bank_reg    (wr_a_bank_reg),
    .buf_wr_valid     (buf_wr_valid),
    .buf_wr_beat      (buf_wr_beat),
    .buf_wr_slot      (buf_wr_slot),
    .buf_wr_err       (buf_wr_err),
    .buf_rd_valid     (buf_rd_valid),
    .buf_rd_beat      (buf_rd_beat),
    .buf_rd_slot      (buf_rd_slot),
    .done_valid       (done_valid),
    .done_slot        (done_slot),
    .ecc_corrected    (ecc_corrected),
    .ecc_uncorrectable(ecc_uncorrectable)
);
