// Bound checker for hyl_data_buffer
`include "hyl_defs.vh"

module hyl_data_buffer_chk (
    input logic                       clk,
    input logic                       rst,
    input logic                       arr_wr_valid,
    input logic                       arr_wr_beat,
    input logic [    `HYL_SLOT_W-1:0] arr_wr_slot,
    input logic                       arr_wr_err,
    input logic                       mem_wr_valid,
    input logic                       mem_wr_ready,
    input logic [    `HYL_SLOT_W-1:0] mem_wr_slot,
    input logic [`HYL_MEM_DATA_W-1:0] mem_wr_data,
    input logic                       mem_wr_err,
    input logic                       mem_done_valid,
    input logic [   `HYL_ENTRY_W-1:0] mem_done_slot,
    input logic                       mem_done_err,
    input logic                       core_wr_valid,
    input logic                       core_wr_ready,
    input logic [    `HYL_SLOT_W-1:0] core_wr_slot,
    input logic                       core_wr_beat,
    input logic [    `HYL_BEAT_W-1:0] core_wr_data,
    input logic                       arr_rd_valid,
    input logic                       arr_rd_beat,
    input logic [    `HYL_SLOT_W-1:0] arr_rd_slot,
    input logic                       out_rd_valid,
    input logic                       out_rd_ready,
    input logic [    `HYL_SLOT_W-1:0] out_rd_slot,
    input logic                       out_rd_beat,
    input logic                       out_rd_data_valid,
    input logic                       out_rd_err,
    input logic                       mw_rd_valid,
    input logic                       mw_rd_ready,
    input logic [    `HYL_SLOT_W-1:0] mw_rd_slot,
    input logic [                1:0] arr_wr_half,
    input logic [                1:0] core_wr_half,
    input logic                       mem_wr_grant,
    input logic                       core_wr_grant,
    input logic [                1:0] arr_rd_main,
    input logic [                1:0] out_rd_main,
    input logic [                1:0] arr_rd_pair,
    input logic [                1:0] out_rd_pair,
    input logic                       mw_rd_grant,
    input logic                       arr_rd_fill,
    input logic                       out_rd_fill
);

  // Requests hold until accepted
  a_mem_wr_stable :
  assert property (@(posedge clk) disable iff (rst)
      mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(
      {mem_wr_slot, mem_wr_err, mem_wr_data}
  ))
  else $error("hyl_data_buffer: memory write changed before it was accepted");

  // A memory write's flags land a cycle after its data, so another write of
  // the same slot in the same cycle would be overtaken by them. The slice
  // never writes a slot that is waiting for its memory data.
  a_mem_wr_alone :
  assert property (@(posedge clk) disable iff (rst)
      mem_wr_grant |-> !(arr_wr_valid && (arr_wr_slot == mem_wr_slot)) &&
      !(core_wr_grant && (core_wr_slot == mem_wr_slot)))
  else $error("hyl_data_buffer: memory write shares its slot with another write");

  a_core_wr_stable :
  assert property (@(posedge clk) disable iff (rst)
      core_wr_valid && !core_wr_ready |=> core_wr_valid && $stable(
      {core_wr_slot, core_wr_beat, core_wr_data}
  ))
  else $error("hyl_data_buffer: core write changed before it was accepted");

  a_out_rd_stable :
  assert property (@(posedge clk) disable iff (rst)
      out_rd_valid && !out_rd_ready |=> out_rd_valid && $stable(
      {out_rd_slot, out_rd_beat}
  ))
  else $error("hyl_data_buffer: output read changed before it was accepted");

  a_mw_rd_stable :
  assert property (@(posedge clk) disable iff (rst)
      mw_rd_valid && !mw_rd_ready |=> mw_rd_valid && $stable(
      mw_rd_slot
  ))
  else $error("hyl_data_buffer: memory write read changed before it was accepted");

  // Slots in range
  a_slots_in_range :
  assert property (@(posedge clk) disable iff (rst)
      (!arr_wr_valid || arr_wr_slot < `HYL_SLOTS) && (!mem_wr_valid || mem_wr_slot < `HYL_SLOTS) &&
      (!core_wr_valid || core_wr_slot < `HYL_SLOTS) && (!arr_rd_valid || arr_rd_slot < `HYL_SLOTS) &&
      (!out_rd_valid || out_rd_slot < `HYL_SLOTS) && (!mw_rd_valid || mw_rd_slot < `HYL_SLOTS))
  else $error("hyl_data_buffer: slot out of range");

  // One writer and one reader per half and cycle. Memory read data has the
  // write port of the fill halves to itself, and memory writes the read port
  // of the writeback halves.
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      a_one_writer :
      assert property (@(posedge clk) disable iff (rst) $onehot0(
          {arr_wr_half[half], core_wr_grant && core_wr_half[half]}
      ))
      else $error("hyl_data_buffer: two writers of half %0d", half);

      a_one_reader :
      assert property (@(posedge clk) disable iff (rst) $onehot0(
          {arr_rd_main[half], out_rd_main[half]}
      ))
      else $error("hyl_data_buffer: two readers of half %0d", half);

      a_one_fill_reader :
      assert property (@(posedge clk) disable iff (rst) $onehot0(
          {arr_rd_pair[half], out_rd_pair[half]}
      ))
      else $error("hyl_data_buffer: two readers of fill half %0d", half);
    end
  endgenerate

  // Memory traffic uses only its own slots, and is never refused
  a_mem_wr_entry_slot :
  assert property (@(posedge clk) disable iff (rst)
      mem_wr_valid |-> mem_wr_ready && mem_wr_slot < `HYL_ENTRIES)
  else $error("hyl_data_buffer: memory write to slot %0d", mem_wr_slot);

  a_mw_rd_wb_slot :
  assert property (@(posedge clk) disable iff (rst)
      mw_rd_valid |-> mw_rd_ready && mw_rd_slot >= `HYL_SLOT_WB_OUT)
  else $error("hyl_data_buffer: memory write read of slot %0d", mw_rd_slot);

  // The array's fixed ports are never refused
  a_arr_wr_pair :
  assert property (@(posedge clk) disable iff (rst)
      arr_wr_valid && !arr_wr_beat |=> arr_wr_valid && arr_wr_beat && arr_wr_slot == $past(
      arr_wr_slot
  ))
  else $error("hyl_data_buffer: array write beat 1 did not follow beat 0");

  a_arr_rd_pair :
  assert property (@(posedge clk) disable iff (rst)
      arr_rd_valid && !arr_rd_beat |=> arr_rd_valid && arr_rd_beat && arr_rd_slot == $past(
      arr_rd_slot
  ))
  else $error("hyl_data_buffer: array read beat 1 did not follow beat 0");

  // Newest copy of each beat of an entry slot. A memory write puts both beats
  // in the fill pair, and any other write of a beat moves that beat to the
  // main halves. The buffer keeps one fill flag per slot, so a slot filled from
  // memory and then overwritten by one beat alone would read the other beat
  // from the wrong pair. Every read must go to the pair with the newest copy.
  logic [`HYL_ENTRIES-1:0] newest_in_fill[2];

  always_ff @(posedge clk) begin
    if (rst) begin
      newest_in_fill[0] <= '0;
      newest_in_fill[1] <= '0;
    end else begin
      if (core_wr_grant && core_wr_slot < `HYL_ENTRIES) begin
        newest_in_fill[core_wr_beat][core_wr_slot] <= 1'b0;
      end
      if (arr_wr_valid && arr_wr_slot < `HYL_ENTRIES) begin
        newest_in_fill[arr_wr_beat][arr_wr_slot] <= 1'b0;
      end
      if (mem_wr_grant) begin
        newest_in_fill[0][mem_wr_slot] <= 1'b1;
        newest_in_fill[1][mem_wr_slot] <= 1'b1;
      end
    end
  end

  a_out_rd_newest :
  assert property (@(posedge clk) disable iff (rst)
      out_rd_valid && out_rd_ready && out_rd_slot < `HYL_ENTRIES |->
      out_rd_fill == newest_in_fill[out_rd_beat][out_rd_slot])
  else
    $error(
        "hyl_data_buffer: output read of slot %0d beat %0d from the %s pair, which holds a stale copy",
        out_rd_slot,
        out_rd_beat,
        out_rd_fill ? "fill" : "main"
    );

  a_arr_rd_newest :
  assert property (@(posedge clk) disable iff (rst)
      arr_rd_valid && arr_rd_slot < `HYL_ENTRIES |->
      arr_rd_fill == newest_in_fill[arr_rd_beat][arr_rd_slot])
  else
    $error(
        "hyl_data_buffer: array read of slot %0d beat %0d from the %s pair, which holds a stale copy",
        arr_rd_slot,
        arr_rd_beat,
        arr_rd_fill ? "fill" : "main"
    );

  // Poison as a reader must see it, with a memory write counted in the cycle
  // of its data although the buffer's flag follows a cycle later. A memory
  // write wins over a core or array write of the same slot in its cycle.
  logic [`HYL_SLOTS-1:0] poison_model;
  logic [`HYL_SLOTS-1:0] poison_model_next;
  logic                  out_err_expected;

  always_comb begin
    poison_model_next = poison_model;
    for (int slot = 0; slot < `HYL_SLOTS; slot++) begin
      if (core_wr_grant && int'(core_wr_slot) == slot) poison_model_next[slot] = 1'b0;
      if (arr_wr_valid && int'(arr_wr_slot) == slot) begin
        poison_model_next[slot] = arr_wr_err || (arr_wr_beat && poison_model_next[slot]);
      end
      if (mem_wr_grant && int'(mem_wr_slot) == slot) poison_model_next[slot] = mem_wr_err;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) poison_model <= '0;
    else poison_model <= poison_model_next;
    if (out_rd_valid && out_rd_ready) out_err_expected <= poison_model[out_rd_slot];
  end

  a_out_rd_err :
  assert property (@(posedge clk) disable iff (rst) out_rd_data_valid |-> out_rd_err == out_err_expected)
  else
    $error(
        "hyl_data_buffer: output read returned poison %b, the slot's is %b",
        out_rd_err,
        out_err_expected
    );


  // Completion of a memory write, one cycle after its data
  logic                    mem_wr_taken;
  logic [`HYL_ENTRY_W-1:0] mem_wr_taken_slot;
  logic                    mem_wr_taken_err;

  always_ff @(posedge clk) begin
    mem_wr_taken      <= !rst && mem_wr_grant;
    mem_wr_taken_slot <= mem_wr_slot[`HYL_ENTRY_W-1:0];
    mem_wr_taken_err  <= mem_wr_err;
  end

  a_mem_done :
  assert property (@(posedge clk) disable iff (rst)
      mem_done_valid == mem_wr_taken &&
      (!mem_done_valid || mem_done_slot == mem_wr_taken_slot && mem_done_err == mem_wr_taken_err))
  else
    $error(
        "hyl_data_buffer: memory write done %b for slot %0d, data was %b for slot %0d",
        mem_done_valid,
        mem_done_slot,
        mem_wr_taken,
        mem_wr_taken_slot
    );

endmodule

bind hyl_data_buffer hyl_data_buffer_chk u_hyl_data_buffer_chk (
    .clk              (clk),
    .rst              (rst),
    .arr_wr_valid     (arr_wr_valid),
    .arr_wr_beat      (arr_wr_beat),
    .arr_wr_slot      (arr_wr_slot),
    .arr_wr_err       (arr_wr_err),
    .mem_wr_valid     (mem_wr_valid),
    .mem_wr_ready     (mem_wr_ready),
    .mem_wr_slot      (mem_wr_slot),
    .mem_wr_data      (mem_wr_data),
    .mem_wr_err       (mem_wr_err),
    .mem_done_valid   (mem_done_valid),
    .mem_done_slot    (mem_done_slot),
    .mem_done_err     (mem_done_err),
    .core_wr_valid    (core_wr_valid),
    .core_wr_ready    (core_wr_ready),
    .core_wr_slot     (core_wr_slot),
    .core_wr_beat     (core_wr_beat),
    .core_wr_data     (core_wr_data),
    .arr_rd_valid     (arr_rd_valid),
    .arr_rd_beat      (arr_rd_beat),
    .arr_rd_slot      (arr_rd_slot),
    .out_rd_valid     (out_rd_valid),
    .out_rd_ready     (out_rd_ready),
    .out_rd_slot      (out_rd_slot),
    .out_rd_beat      (out_rd_beat),
    .out_rd_data_valid(out_rd_data_valid),
    .out_rd_err       (out_rd_err),
    .mw_rd_valid      (mw_rd_valid),
    .mw_rd_ready      (mw_rd_ready),
    .mw_rd_slot       (mw_rd_slot),
    .arr_wr_half      (arr_wr_half),
    .core_wr_half     (core_wr_half),
    .mem_wr_grant     (mem_wr_grant),
    .core_wr_grant    (core_wr_grant),
    .arr_rd_main      (arr_rd_main),
    .out_rd_main      (out_rd_main),
    .arr_rd_pair      (arr_rd_pair),
    .out_rd_pair      (out_rd_pair),
    .mw_rd_grant      (mw_rd_grant),
    .arr_rd_fill      (arr_rd_fill),
    .out_rd_fill      (out_rd_fill)
);
