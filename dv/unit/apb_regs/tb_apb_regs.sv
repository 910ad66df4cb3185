// Unit test of hyl_apb_regs: maintenance operands, start checks, busy, done and errors, and the ECC logs
`include "hyl_defs.vh"

module tb_apb_regs;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic inc_finished;
  logic noninc_finished;
  logic small_finished;
  int   inc_errors;
  int   noninc_errors;
  int   small_errors;

  always #5 clk = ~clk;

  apb_regs_env #(
      .INCLUSIVE(1),
      .SET_W    (10),
      .NAME     ("inclusive")
  ) u_inc (
      .clk     (clk),
      .rst     (rst),
      .finished(inc_finished),
      .errors  (inc_errors)
  );

  apb_regs_env #(
      .INCLUSIVE(0),
      .SET_W    (10),
      .NAME     ("non-inclusive")
  ) u_noninc (
      .clk     (clk),
      .rst     (rst),
      .finished(noninc_finished),
      .errors  (noninc_errors)
  );

  // The reduced set count of layout runs
  apb_regs_env #(
      .INCLUSIVE(0),
      .SET_W    (6),
      .NAME     ("64 sets")
  ) u_small (
      .clk     (clk),
      .rst     (rst),
      .finished(small_finished),
      .errors  (small_errors)
  );

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    wait (inc_finished && noninc_finished && small_finished);
    repeat (2) @(posedge clk);
    if (inc_errors + noninc_errors + small_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", inc_errors + noninc_errors + small_errors);
    $finish;
  end

endmodule

module apb_regs_env #(
    parameter INCLUSIVE = 1,
    parameter SET_W = 10,
    parameter string NAME = "regs"
) (
    input  logic clk,
    input  logic rst,
    output logic finished,
    output int   errors
);

  localparam int SLICES = `HYL_NUM_SLICES;
  localparam int FILTER_WAYS = 12;
  localparam int SETS = 1 << SET_W;

  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_CTRL = 12'h040;
  localparam logic [11:0] REG_STATUS = 12'h044;
  localparam logic [11:0] REG_SETS = 12'h048;
  localparam logic [11:0] REG_WAYS = 12'h04C;
  localparam logic [11:0] REG_START_LO = 12'h050;
  localparam logic [11:0] REG_START_HI = 12'h054;
  localparam logic [11:0] REG_END_LO = 12'h058;
  localparam logic [11:0] REG_END_HI = 12'h05C;
  localparam logic [11:0] REG_MEM_WR_ERR_COUNT = 12'h060;
  localparam logic [11:0] REG_ECC_COUNT = 12'h100;
  localparam logic [11:0] REG_ECC_LOG = 12'h104;
  localparam int ECC_STRIDE = 8;

  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_FLUSH = 32'h2;
  localparam logic [31:0] CTRL_RANGE = 32'h4;
  localparam logic [31:0] STATUS_BUSY = 32'h1;
  localparam logic [31:0] STATUS_DONE = 32'h2;
  localparam logic [31:0] STATUS_WR_ERR = 32'h4;
  localparam logic [31:0] IRQ_MAINT_DONE = 32'h4;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [`HYL_COS_MASKS_W-1:0] cfg_cos_masks;
  logic [`HYL_WAYS-1:0] cfg_io_mask;
  logic [1:0] cfg_repl_mode;
  logic cfg_mask_update;
  logic [SLICES-1:0] mem_wr_err;
  logic maint_start;
  logic maint_flush;
  logic maint_range;
  logic [SET_W-1:0] maint_first_set;
  logic [SET_W-1:0] maint_last_set;
  logic [`HYL_WAYS-1:0] maint_llc_ways;
  logic [FILTER_WAYS-1:0] maint_filter_ways;
  logic [`HYL_LINE_W-1:0] maint_first_line;
  logic [`HYL_LINE_W-1:0] maint_last_line;
  logic [SLICES-1:0] maint_done;
  logic [SLICES-1:0] ecc_err_valid;
  logic [SLICES*2-1:0] ecc_err_bank;
  logic [SLICES*13-1:0] ecc_err_row;

  // A reset of this block alone, for the ECC logs
  logic local_rst = 1'b0;
  wire dut_rst = rst || local_rst;

  hyl_apb_regs #(
      .INCLUSIVE  (INCLUSIVE),
      .SET_W      (SET_W),
      .FILTER_WAYS(FILTER_WAYS)
  ) u_dut (
      .clk              (clk),
      .rst              (dut_rst),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_prdata     (prdata),
      .s_apb_pready     (pready),
      .s_apb_pslverr    (pslverr),
      .irq              (irq),
      .cfg_cos_masks    (cfg_cos_masks),
      .cfg_io_mask      (cfg_io_mask),
      .cfg_repl_mode    (cfg_repl_mode),
      .cfg_mask_update  (cfg_mask_update),
      .evt              ('0),
      .ecc_err_valid    (ecc_err_valid),
      .ecc_err_bank     (ecc_err_bank),
      .ecc_err_row      (ecc_err_row),
      .mem_wr_err       (mem_wr_err),
      .maint_start      (maint_start),
      .maint_flush      (maint_flush),
      .maint_range      (maint_range),
      .maint_first_set  (maint_first_set),
      .maint_last_set   (maint_last_set),
      .maint_llc_ways   (maint_llc_ways),
      .maint_filter_ways(maint_filter_ways),
      .maint_first_line (maint_first_line),
      .maint_last_line  (maint_last_line),
      .maint_done       (maint_done)
  );

  task automatic error(string text);
    errors++;
    $display("ERROR %s %0t: %s", NAME, $time, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Transfer request, taken by the APB master
  bit request_valid = 1'b0;
  bit request_write;
  logic [11:0] request_addr;
  logic [31:0] request_data;

  // APB master. Every pin is driven here, once per cycle and on the falling
  // edge, because Verilator does not keep the order of two nonblocking writes
  // to one signal in the same time step. The tasks call just after a rising
  // edge, so a request still reaches the DUT at the next rising edge. PSEL
  // stays high into the next setup phase when a request is waiting, as APB
  // allows.
  always @(negedge clk) begin
    if (psel && !penable) begin
      penable <= 1'b1;
    end else if (request_valid) begin
      psel          <= 1'b1;
      penable       <= 1'b0;
      pwrite        <= request_write;
      paddr         <= request_addr;
      pwdata        <= request_data;
      request_valid = 1'b0;
    end else begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  end

  // One transfer, checks PSLVERR against the expectation
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input bit refused, output logic [31:0] read);
    request_write = write;
    request_addr  = addr;
    request_data  = data;
    request_valid = 1'b1;
    wait (!request_valid);

    // Access phase
    @(posedge clk);
    @(negedge clk);
    #1;
    read = prdata;
    if (pslverr !== refused)
      error($sformatf(
            "%s of %h at %h: PSLVERR %0b, expected %0b",
            write ? "write" : "read",
            data,
            addr,
            pslverr,
            refused
            ));
    @(posedge clk);
    #1;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit refused = 0);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, refused, unused);
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    apb_access(1'b0, addr, 32'd0, 1'b0, data);
    if (data !== value) error($sformatf("%s: %h reads %h, expected %h", what, addr, data, value));
  endtask

  // Start pulses, counted over the whole run
  int starts;
  always @(posedge clk) begin
    if (!rst && maint_start) starts++;
  end

  task automatic write_line(input logic [11:0] lo, input logic [11:0] hi,
                            input logic [`HYL_LINE_W-1:0] line);
    apb_write(lo, line[31:0]);
    apb_write(hi, {22'h3F_FFFF, line[`HYL_LINE_W-1:32]});
  endtask

  // Let a register write and its start pulse take effect
  task automatic settle();
    @(posedge clk);
    #1;
  endtask

  // Finish an operation: slices report in random order, some in one cycle
  task automatic finish_op(bit with_error);
    bit [SLICES-1:0] left = '1;
    bit first = 1'b1;
    while (left != 0) begin
      bit [SLICES-1:0] now = SLICES'($urandom) & left;
      if (!u_dut.maint_busy_reg) error("BUSY cleared before the last slice");
      if (with_error && first) mem_wr_err[3] <= 1'b1;
      first = 1'b0;
      maint_done <= now;
      @(posedge clk);
      mem_wr_err <= '0;
      left &= ~now;

      // Clear the done pulses only in a gap cycle or at the end. A clear
      // followed by the next pulses in the same time step loses the pulses
      // in Verilator.
      repeat ($urandom % 3) begin
        maint_done <= '0;
        @(posedge clk);
      end
    end
    maint_done <= '0;
  endtask

  // Both words of every slice's ECC log
  task automatic ecc_expect_zero(input string what);
    for (int s = 0; s < SLICES; s++) begin
      apb_expect(REG_ECC_COUNT + 12'(ECC_STRIDE * s), 0, what);
      apb_expect(REG_ECC_LOG + 12'(ECC_STRIDE * s), 0, what);
    end
  endtask

  // One uncorrectable error in every slice, each with its own bank and row,
  // then a reset of the block, after which ROW and BANK read zero again
  task automatic ecc_logs();
    logic [1:0] bank[SLICES];
    logic [12:0] row[SLICES];
    for (int s = 0; s < SLICES; s++) begin
      bank[s] = 2'(s + 1);
      row[s]  = 13'h1555 ^ 13'(s * 13'h0321);
      ecc_err_bank[s*2+:2] <= bank[s];
      ecc_err_row[s*13+:13] <= row[s];
    end
    ecc_err_valid <= '1;
    @(posedge clk);
    ecc_err_valid <= '0;
    @(posedge clk);
    for (int s = 0; s < SLICES; s++) begin
      apb_expect(REG_ECC_COUNT + 12'(ECC_STRIDE * s), 32'h0001_0000, "ECC_COUNT after one error");
      apb_expect(REG_ECC_LOG + 12'(ECC_STRIDE * s), {1'b1, 13'd0, bank[s], 3'd0, row[s]},
                 "ECC_LOG after one error");
    end

    // VALID clears alone, ROW and BANK keep the last error
    apb_write(REG_ECC_LOG, 32'h8000_0000);
    apb_expect(REG_ECC_LOG, {16'd0, bank[0], 3'd0, row[0]}, "ECC_LOG after a VALID clear");

    @(posedge clk);
    local_rst <= 1'b1;
    repeat (4) @(posedge clk);
    local_rst <= 1'b0;
    @(posedge clk);
    ecc_expect_zero("ECC log after a reset");
  endtask

  initial begin
    logic [`HYL_LINE_W-1:0] first_line;
    logic [`HYL_LINE_W-1:0] last_line;
    int starts_before;

    errors = 0;
    finished = 1'b0;
    starts = 0;
    mem_wr_err = '0;
    maint_done = '0;
    ecc_err_valid = '0;
    ecc_err_bank = '0;
    ecc_err_row = '0;
    wait (!rst);
    @(posedge clk);

    // Reset values
    for (int a = REG_CTRL; a <= REG_END_HI; a += 4) apb_expect(12'(a), 0, "reset value");
    ecc_expect_zero("ECC reset value");

    // Operands read back, reserved bits of the high words read zero
    apb_write(REG_SETS, 32'h0123_0045);
    apb_expect(REG_SETS, 32'h0123_0045, "MAINT_SETS");
    apb_write(REG_WAYS, 32'hFFFF_A5A5);
    apb_expect(REG_WAYS, 32'hFFFF_A5A5, "MAINT_WAYS");
    first_line = 42'h2AB_1234_5678;
    last_line  = 42'h2AB_1234_9ABC;
    write_line(REG_START_LO, REG_START_HI, first_line);
    write_line(REG_END_LO, REG_END_HI, last_line);
    apb_expect(REG_START_LO, first_line[31:0], "MAINT_START_LO");
    apb_expect(REG_START_HI, 32'(first_line[`HYL_LINE_W-1:32]), "MAINT_START_HI");
    apb_expect(REG_END_LO, last_line[31:0], "MAINT_END_LO");
    apb_expect(REG_END_HI, 32'(last_line[`HYL_LINE_W-1:32]), "MAINT_END_HI");

    // A control write without START stores the operation only
    apb_write(REG_CTRL, CTRL_FLUSH | CTRL_RANGE | 32'hFFFF_FFF8);
    apb_expect(REG_CTRL, CTRL_FLUSH | CTRL_RANGE, "MAINT_CTRL without START");
    if (starts != 0) error("start pulse without START");

    // Set-and-way starts refused: sets out of the cache, reversed, filter ways the build lacks
    apb_write(REG_CTRL, 0);
    apb_write(REG_WAYS, 32'h0000_00FF);
    apb_write(REG_SETS, {16'(SETS), 16'd0});
    apb_write(REG_CTRL, CTRL_START, 1'b1);
    apb_write(REG_SETS, {16'(SETS - 1), 16'(SETS)});
    apb_write(REG_CTRL, CTRL_START | CTRL_FLUSH, 1'b1);
    apb_write(REG_SETS, {16'hFFFF, 16'd0});
    apb_write(REG_CTRL, CTRL_START, 1'b1);
    apb_write(REG_SETS, {16'd3, 16'd4});
    apb_write(REG_CTRL, CTRL_START, 1'b1);
    apb_write(REG_SETS, {16'(SETS - 1), 16'd0});
    apb_write(REG_WAYS, (INCLUSIVE != 0) ? 32'h0001_00FF : 32'h1000_00FF);
    apb_write(REG_CTRL, CTRL_START, 1'b1);
    // The range operands are not checked by a set-and-way start
    apb_write(REG_WAYS, (INCLUSIVE != 0) ? 32'h0000_00FF : 32'h0800_00FF);
    write_line(REG_START_LO, REG_START_HI, 42'h100);
    write_line(REG_END_LO, REG_END_HI, 42'h0FF);
    apb_expect(REG_CTRL, 0, "MAINT_CTRL after refused starts");
    apb_expect(REG_STATUS, 0, "MAINT_STATUS after refused starts");
    if (starts != 0) error("start pulse from a refused start");

    // Range start refused when the first line is above the last
    apb_write(REG_CTRL, CTRL_START | CTRL_RANGE, 1'b1);
    write_line(REG_START_LO, REG_START_HI, 42'h1_0000_0000);
    write_line(REG_END_LO, REG_END_HI, 42'h0_FFFF_FFFF);
    apb_write(REG_CTRL, CTRL_START | CTRL_RANGE | CTRL_FLUSH, 1'b1);
    if (starts != 0) error("start pulse from a refused range start");

    // Accepted set-and-way start, now that the range is the only bad operand
    apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_expect(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE with the maintenance bit");
    apb_write(REG_CTRL, CTRL_START | CTRL_FLUSH);
    settle();
    if (starts != 1) error($sformatf("%0d start pulses, expected 1", starts));
    if (!maint_flush || maint_range || maint_first_set != 0 || maint_last_set != SET_W'(SETS - 1) ||
        maint_llc_ways != 16'h00FF)
      error("broadcast operands wrong for the set-and-way flush");
    if (INCLUSIVE == 0 && maint_filter_ways != 12'h800) error("broadcast filter ways wrong");
    apb_expect(REG_STATUS, STATUS_BUSY, "MAINT_STATUS while busy");
    apb_expect(REG_CTRL, CTRL_FLUSH, "MAINT_CTRL while busy");

    // Everything but the status is locked while busy
    apb_write(REG_CTRL, CTRL_START, 1'b1);
    apb_write(REG_CTRL, 0, 1'b1);
    for (int a = REG_SETS; a <= REG_END_HI; a += 4) apb_write(12'(a), 32'h0, 1'b1);
    apb_write(REG_STATUS, 32'hFFFF_FFFF);
    apb_expect(REG_SETS, {16'(SETS - 1), 16'd0}, "MAINT_SETS after writes while busy");
    if (starts != 1) error("start pulse while busy");

    // Errors only count while busy, done only after every slice
    finish_op(1'b1);
    @(posedge clk);
    apb_expect(REG_STATUS, STATUS_DONE | STATUS_WR_ERR, "MAINT_STATUS after the operation");
    apb_expect(REG_IRQ_STATUS, IRQ_MAINT_DONE | 32'h2, "IRQ_STATUS after the operation");
    if (!irq) error("irq low with the maintenance interrupt enabled");
    mem_wr_err <= 8'h80;
    @(posedge clk);
    mem_wr_err <= '0;
    apb_write(REG_STATUS, STATUS_WR_ERR);
    apb_expect(REG_STATUS, STATUS_DONE, "WR_ERR clear, and no error counted while idle");
    apb_expect(REG_MEM_WR_ERR_COUNT, 2, "both errors counted");
    apb_write(REG_IRQ_STATUS, IRQ_MAINT_DONE);
    apb_expect(REG_STATUS, STATUS_DONE, "DONE kept by an interrupt clear");
    apb_write(REG_STATUS, STATUS_DONE);
    apb_expect(REG_IRQ_STATUS, 32'h2, "interrupt kept by a DONE clear");
    apb_write(REG_IRQ_STATUS, 32'h7);
    apb_write(REG_IRQ_ENABLE, 0);

    // Range start, then a second operation clears DONE and WR_ERR at its start
    write_line(REG_START_LO, REG_START_HI, 42'h0_FFFF_FFFF);
    write_line(REG_END_LO, REG_END_HI, 42'h0_FFFF_FFFF);
    apb_write(REG_CTRL, CTRL_START | CTRL_RANGE);
    settle();
    if (maint_flush || !maint_range || maint_first_line != 42'h0_FFFF_FFFF ||
        maint_last_line != 42'h0_FFFF_FFFF)
      error("broadcast operands wrong for the range clean");
    mem_wr_err <= 8'h01;
    @(posedge clk);
    mem_wr_err <= '0;
    finish_op(1'b0);
    apb_expect(REG_STATUS, STATUS_DONE | STATUS_WR_ERR, "range clean with an error");
    starts_before = starts;
    apb_write(REG_SETS, 32'h0000_0000);
    apb_write(REG_WAYS, 32'h0);
    apb_write(REG_CTRL, CTRL_START);
    apb_expect(REG_STATUS, STATUS_BUSY, "a start clears DONE and WR_ERR");
    settle();
    if (starts != starts_before + 1) error("no start pulse for an empty set-and-way operation");

    // All slices in one cycle, together with a DONE clear
    fork
      apb_write(REG_STATUS, STATUS_DONE);
      begin
        @(posedge clk);
        maint_done <= '1;
        @(posedge clk);
        maint_done <= '0;
      end
    join
    @(posedge clk);
    apb_expect(REG_STATUS, STATUS_DONE, "done wins over a clear in the same cycle");

    // Done pulses while idle are ignored by the next operation
    maint_done <= 8'h0F;
    @(posedge clk);
    maint_done <= '0;
    apb_write(REG_CTRL, CTRL_START);
    repeat (5) @(posedge clk);
    apb_expect(REG_STATUS, STATUS_BUSY, "stale done pulses ignored");
    finish_op(1'b0);
    apb_expect(REG_STATUS, STATUS_DONE, "second operation done");

    ecc_logs();

    $display("%s: %0d operations", NAME, starts);
    finished = 1'b1;
  end

endmodule
