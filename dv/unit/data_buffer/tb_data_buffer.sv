// Unit test of hyl_data_buffer: every writer against every reader, with a model of the slots
`include "hyl_defs.vh"

module tb_data_buffer;

  localparam int SLOT_W = `HYL_SLOT_W;
  localparam int BEAT_W = `HYL_BEAT_W;
  localparam int ENTRIES = `HYL_ENTRIES;
  localparam int WB_IN = `HYL_SLOT_WB_IN;
  localparam int WB_OUT = `HYL_SLOT_WB_OUT;
  localparam int SLOTS = `HYL_SLOTS;
  localparam int STEPS = 3000;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef logic [BEAT_W-1:0] beat_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int   cycle = 0;
  int   errors = 0;
  int   reads_checked = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  logic arr_wr_valid = 1'b0;
  logic arr_wr_beat;
  logic [SLOT_W-1:0] arr_wr_slot;
  beat_t arr_wr_data;
  logic arr_wr_err;
  logic mem_wr_valid = 1'b0;
  logic mem_wr_ready;
  logic [SLOT_W-1:0] mem_wr_slot;
  logic [2*BEAT_W-1:0] mem_wr_data;
  logic mem_wr_err;
  logic mem_done_valid;
  logic [`HYL_ENTRY_W-1:0] mem_done_slot;
  logic mem_done_err;
  logic core_wr_valid = 1'b0;
  logic core_wr_ready;
  logic [SLOT_W-1:0] core_wr_slot;
  logic core_wr_beat;
  beat_t core_wr_data;
  logic arr_rd_valid = 1'b0;
  logic arr_rd_beat;
  logic [SLOT_W-1:0] arr_rd_slot;
  beat_t arr_rd_data;
  logic out_rd_valid = 1'b0;
  logic out_rd_ready;
  logic [SLOT_W-1:0] out_rd_slot;
  logic out_rd_beat;
  logic out_rd_data_valid;
  beat_t out_rd_data;
  logic out_rd_err;
  logic mw_rd_valid = 1'b0;
  logic mw_rd_ready;
  logic [SLOT_W-1:0] mw_rd_slot;
  logic mw_rd_data_valid;
  logic [2*BEAT_W-1:0] mw_rd_data;

  hyl_data_buffer dut (
      .clk              (clk),
      .rst              (rst),
      .arr_wr_valid     (arr_wr_valid),
      .arr_wr_beat      (arr_wr_beat),
      .arr_wr_slot      (arr_wr_slot),
      .arr_wr_data      (arr_wr_data),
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
      .arr_rd_data      (arr_rd_data),
      .out_rd_valid     (out_rd_valid),
      .out_rd_ready     (out_rd_ready),
      .out_rd_slot      (out_rd_slot),
      .out_rd_beat      (out_rd_beat),
      .out_rd_data_valid(out_rd_data_valid),
      .out_rd_data      (out_rd_data),
      .out_rd_err       (out_rd_err),
      .mw_rd_valid      (mw_rd_valid),
      .mw_rd_ready      (mw_rd_ready),
      .mw_rd_slot       (mw_rd_slot),
      .mw_rd_data_valid (mw_rd_data_valid),
      .mw_rd_data       (mw_rd_data)
  );

  // Model of the slots, written when a write is accepted. Inputs change just
  // after a rising edge, and readies and read data are sampled on the falling
  // edge, away from the rising edge's updates.
  beat_t expect_data[SLOTS][2];
  bit expect_poison[SLOTS];
  bit written[SLOTS];

  function automatic beat_t random_beat();
    beat_t value;
    for (int k = 0; k < BEAT_W / 32; k++) value[k*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Read data valids and the memory write's completion. Each is high exactly
  // in the cycle after its read or write is taken, and low from the first
  // cycle of reset on.
  bit valids_armed = 0;
  bit out_taken = 0;
  bit mw_taken = 0;
  bit mem_taken = 0;
  int mem_taken_slot = 0;
  bit mem_taken_err = 0;

  always @(negedge clk) begin
    if (valids_armed) begin
      if (out_rd_data_valid !== out_taken)
        fail($sformatf("output read data valid %0b, expected %0b", out_rd_data_valid, out_taken));
      if (mw_rd_data_valid !== mw_taken)
        fail($sformatf("memory write read data valid %0b, expected %0b", mw_rd_data_valid, mw_taken));
      if (mem_done_valid !== mem_taken)
        fail($sformatf("memory write done %0b, expected %0b", mem_done_valid, mem_taken));
      else if (mem_taken && (int'(mem_done_slot) != mem_taken_slot || mem_done_err !== mem_taken_err))
        fail($sformatf("memory write done for slot %0d error %0b, expected slot %0d error %0b",
                       mem_done_slot, mem_done_err, mem_taken_slot, mem_taken_err));
    end
    out_taken = !rst && out_rd_valid && out_rd_ready;
    mw_taken = !rst && mw_rd_valid && mw_rd_ready;
    mem_taken = !rst && mem_wr_valid && mem_wr_ready;
    mem_taken_slot = int'(mem_wr_slot);
    mem_taken_err = mem_wr_err;
    valids_armed = 1;
  end

  // ---------------------------------------------------------------------------
  // Writers and readers of the memory, core and output ports

  task automatic memory_fill(int slot);
    bit taken;
    beat_t low = random_beat();
    beat_t high = random_beat();
    bit err = chance(10);
    mem_wr_valid <= 1'b1;
    mem_wr_slot  <= SLOT_W'(slot);
    mem_wr_data  <= {high, low};
    mem_wr_err   <= err;
    do begin
      @(negedge clk);
      taken = mem_wr_ready;
      @(posedge clk);
    end while (!taken);
    mem_wr_valid <= 1'b0;
    expect_data[slot][0] = low;
    expect_data[slot][1] = high;
    expect_poison[slot] = err;
    written[slot] = 1;
  endtask

  task automatic core_write(int slot, bit beat);
    bit taken;
    beat_t value = random_beat();
    core_wr_valid <= 1'b1;
    core_wr_slot  <= SLOT_W'(slot);
    core_wr_beat  <= beat;
    core_wr_data  <= value;
    do begin
      @(negedge clk);
      taken = core_wr_ready;
      @(posedge clk);
    end while (!taken);
    core_wr_valid <= 1'b0;
    expect_data[slot][beat] = value;
    expect_poison[slot] = 0;
  endtask

  // A whole line from a core, in either beat order
  task automatic core_line(int slot);
    bit first = chance(30);
    core_write(slot, first);
    if (chance(30)) repeat ($urandom_range(1, 3)) @(posedge clk);
    core_write(slot, !first);
    written[slot] = 1;
  endtask

  task automatic output_read(int slot, bit beat);
    bit taken;
    out_rd_valid <= 1'b1;
    out_rd_slot  <= SLOT_W'(slot);
    out_rd_beat  <= beat;
    do begin
      @(negedge clk);
      taken = out_rd_ready;
      @(posedge clk);
    end while (!taken);
    out_rd_valid <= 1'b0;
    @(negedge clk);
    reads_checked++;
    if (!out_rd_data_valid)
      fail($sformatf("output read of slot %0d beat %0d returned nothing", slot, beat));
    else if (out_rd_data !== expect_data[slot][beat])
      fail($sformatf("output read of slot %0d beat %0d returned stale data", slot, beat));
    else if (out_rd_err !== expect_poison[slot])
      fail($sformatf(
           "output read of slot %0d poison %0b, expected %0b", slot, out_rd_err, expect_poison[slot]
           ));
    @(posedge clk);
  endtask

  task automatic output_line(int slot);
    output_read(slot, 0);
    output_read(slot, 1);
  endtask

  // Outgoing writeback slots are read whole by the memory write path
  task automatic writeback_out(int slot);
    bit taken;
    core_line(slot);
    mw_rd_valid <= 1'b1;
    mw_rd_slot  <= SLOT_W'(slot);
    do begin
      @(negedge clk);
      taken = mw_rd_ready;
      @(posedge clk);
    end while (!taken);
    mw_rd_valid <= 1'b0;
    @(negedge clk);
    reads_checked++;
    if (!mw_rd_data_valid || mw_rd_data !== {expect_data[slot][1], expect_data[slot][0]})
      fail($sformatf("memory write read of slot %0d returned stale data", slot));
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // The array's fixed slots: beat 0 and then beat 1 in consecutive cycles

  task automatic array_line(int slot);
    beat_t low = random_beat();
    beat_t high = random_beat();
    bit err_low = chance(5);
    bit err_high = chance(5);
    arr_wr_valid <= 1'b1;
    arr_wr_slot  <= SLOT_W'(slot);
    arr_wr_beat  <= 1'b0;
    arr_wr_data  <= low;
    arr_wr_err   <= err_low;
    @(posedge clk);
    arr_wr_beat <= 1'b1;
    arr_wr_data <= high;
    arr_wr_err  <= err_high;
    @(posedge clk);
    arr_wr_valid <= 1'b0;
    expect_data[slot][0] = low;
    expect_data[slot][1] = high;
    expect_poison[slot] = err_low || err_high;
    written[slot] = 1;
  endtask

  task automatic array_read(int slot);
    beat_t expected[2] = expect_data[slot];
    arr_rd_valid <= 1'b1;
    arr_rd_slot  <= SLOT_W'(slot);
    arr_rd_beat  <= 1'b0;
    @(posedge clk);
    arr_rd_beat <= 1'b1;
    @(negedge clk);
    reads_checked++;
    if (arr_rd_data !== expected[0])
      fail($sformatf("array read of slot %0d beat 0 returned stale data", slot));
    @(posedge clk);
    arr_rd_valid <= 1'b0;
    @(negedge clk);
    reads_checked++;
    if (arr_rd_data !== expected[1])
      fail($sformatf("array read of slot %0d beat 1 returned stale data", slot));
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Steps. Each step runs one operation on the memory, core or output ports
  // beside one on the array ports, on two different slots, so that the two
  // sides meet on the halves. Every write covers both beats of its slot.

  int front_slot;
  int array_slot;

  task automatic front_step(int slot);
    case ($urandom % 6)
      0, 1: memory_fill(slot);
      2: core_line(slot);
      3, 4: if (written[slot]) output_line(slot);
      default: begin
        // The sequence under test: a fill, an overwrite by a core, a read
        memory_fill(slot);
        if (chance(50)) output_line(slot);
        core_line(slot);
        output_line(slot);
      end
    endcase
  endtask

  task automatic array_step(int slot);
    case ($urandom % 4)
      0: array_line(slot);
      1, 2: if (written[slot]) array_read(slot);
      default: repeat ($urandom_range(0, 3)) @(posedge clk);
    endcase
  endtask

  initial begin
    void'($urandom(1));
    for (int slot = 0; slot < SLOTS; slot++) written[slot] = 0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    for (int step = 0; step < STEPS; step++) begin
      front_slot = $urandom % ENTRIES;
      do
      array_slot = chance(20) ? WB_IN + int'($urandom % (WB_OUT - WB_IN)) :
          int'($urandom % ENTRIES);
      while (array_slot == front_slot);
      fork
        if (chance(10)) writeback_out(WB_OUT + int'($urandom % (SLOTS - WB_OUT)));
        else front_step(front_slot);
        array_step(array_slot);
      join

      // The ports a branch left idle are dropped by that branch in this time
      // step, so the next step starts one cycle later to keep those updates
      // apart from its own.
      @(posedge clk);
    end

    repeat (4) @(posedge clk);
    $display("%0d reads checked in %0d steps, %0d errors", reads_checked, STEPS, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
