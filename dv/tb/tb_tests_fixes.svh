// Register reset values from a random initial state and after a reset under traffic

  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
    string     name;
  } fixes_reg_t;

  // Every register of the map with the reset value the specification gives
  function automatic void fixes_reset_values(ref fixes_reg_t regs[$]);
    string names[8];
    names = '{"MAINT_CTRL", "MAINT_STATUS", "MAINT_SETS", "MAINT_WAYS", "MAINT_START_LO",
              "MAINT_START_HI", "MAINT_END_LO", "MAINT_END_HI"};
    regs.delete();
    for (int s = 0; s < `HYL_NUM_SLICES; s++)
      regs.push_back('{REG_ECC_LOG + 12'(8 * s), 32'h0, $sformatf("ECC_LOG[%0d]", s)});
    regs.push_back('{REG_ID, ID_VALUE, "ID"});
    for (int c = 0; c < 4; c++)
      regs.push_back('{REG_COS_MASK + 12'(4 * c), 32'h0000_FFFF, $sformatf("COS_MASK[%0d]", c)});
    regs.push_back('{REG_IO_MASK, 32'h3, "IO_MASK"});
    regs.push_back('{REG_REPL_MODE, 32'h2, "REPL_MODE"});
    regs.push_back('{REG_IRQ_STATUS, 32'h0, "IRQ_STATUS"});
    regs.push_back('{REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE"});
    foreach (names[k]) regs.push_back('{REG_MAINT_FIRST + 12'(4 * k), 32'h0, names[k]});
    regs.push_back('{REG_MEM_WR_ERR_COUNT, 32'h0, "MEM_WR_ERR_COUNT"});
    for (int e = 0; e < 8; e++)
      regs.push_back('{REG_EVT_COUNT + 12'(4 * e), 32'h0, $sformatf("EVT_COUNT[%0d]", e)});
    for (int s = 0; s < `HYL_NUM_SLICES; s++)
      regs.push_back('{REG_ECC_COUNT + 12'(8 * s), 32'h0, $sformatf("ECC_COUNT[%0d]", s)});
  endfunction

  // An APB read that keeps X, since apb_read returns two-state data. With
  // end_reset set, reset ends in the setup phase.
  task automatic fixes_read(input bit [11:0] addr, output logic [31:0] data, input string what,
                            input bit end_reset = 1'b0);
    @(posedge clk);
    if (end_reset) begin
      rst <= 1'b0;
      ref_running = 1'b1;
    end
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= addr;
    apb_pwdata  <= '0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    data = apb_prdata;
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0)
      tb_error($sformatf("%s: read of %03h ends its first access cycle with PREADY %b PSLVERR %b",
                         what, addr, apb_pready, apb_pslverr));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic fixes_compare(fixes_reg_t entry, string what, output string wrong,
                               input bit end_reset = 1'b0);
    logic [31:0] value;
    fixes_read(entry.addr, value, what, end_reset);
    wrong = "";
    if (value !== entry.value)
      wrong = $sformatf("%s (%03h) reads %08h, expected %08h", entry.name, entry.addr, value,
                        entry.value);
  endtask

  // One error for the whole map, so that the run stays below the error limit
  task automatic fixes_expect_all(fixes_reg_t regs[$], string what);
    string wrong;
    string first;
    int count;
    count = 0;
    foreach (regs[k]) begin
      fixes_compare(regs[k], what, wrong);
      if (wrong != "") begin
        $display("%s: %s", what, wrong);
        if (count == 0) first = wrong;
        count++;
      end
    end
    if (count > 0)
      tb_error($sformatf("%s: %0d registers off their reset value, the first %s", what, count,
                         first));
  endtask

  // Every register away from its reset value: a logged uncorrectable error,
  // a finished maintenance operation, and written masks, modes and counts
  task automatic fixes_leave_reset_values();
    longint line;
    bit [31:0] value;
    longint start;
    int slice;

    slice = $urandom_range(`HYL_NUM_SLICES - 1);
    line  = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    push(0, make_op(OP_LOAD, line, AFTER_EVICT));
    wait_idle();
    apb_write(REG_IRQ_ENABLE, 32'h7);
    flip_all_ways(line, 1, 70);
    flip_all_ways(line, 1, 71);
    push(1, make_op(OP_LOAD, line, AFTER_DROP));
    wait_idle();
    apb_expect(REG_ECC_LOG + 12'(8 * slice), ECC_LOG_VALID, "ECC_LOG after a double error",
               ECC_LOG_VALID);

    // A set-and-way operation with no way selected finishes at once
    apb_write(REG_MAINT_FIRST + 12'h8, 32'h0);
    apb_write(REG_MAINT_FIRST + 12'hC, 32'h0);
    apb_write(REG_MAINT_FIRST, 32'h1);
    start = cycle;
    do apb_read(REG_MAINT_FIRST + 12'h4, value); while (!value[1] && cycle - start < 2000);
    if (!value[1]) tb_error("an empty set-and-way operation did not finish within 2,000 cycles");
    apb_expect(REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after an uncorrectable error and an operation");

    apb_write(REG_MAINT_FIRST, 32'h6);
    apb_write(REG_MAINT_FIRST + 12'h8, 32'h0123_0045);
    apb_write(REG_MAINT_FIRST + 12'hC, 32'h0001_8001);
    apb_write(REG_MAINT_FIRST + 12'h10, 32'h89AB_CDEF);
    apb_write(REG_MAINT_FIRST + 12'h14, 32'h0000_0155);
    apb_write(REG_MAINT_FIRST + 12'h18, 32'hFEDC_BA98);
    apb_write(REG_MAINT_FIRST + 12'h1C, 32'h0000_02AA);
    apb_write(REG_COS_MASK, 32'h00FF);
    apb_write(REG_COS_MASK + 12'h4, 32'hFF00);
    apb_write(REG_COS_MASK + 12'h8, 32'h0F0F);
    apb_write(REG_COS_MASK + 12'hC, 32'hF0F0);
    apb_write(REG_IO_MASK, 32'h0030);
    apb_write(REG_REPL_MODE, 32'(tb_seed % 2));
    apb_write(REG_MEM_WR_ERR_COUNT, 32'h0000_1234);
    for (int e = 0; e < 8; e++) apb_write(REG_EVT_COUNT + 12'(4 * e), 32'h0001_0000 + 32'(e));
    for (int s = 0; s < `HYL_NUM_SLICES; s++)
      apb_write(REG_ECC_COUNT + 12'(8 * s), 32'h0005_0007 + 32'(s));
    apb_expect(REG_MAINT_FIRST, 32'h6, "MAINT_CTRL written");
    apb_expect(REG_MAINT_FIRST + 12'h8, 32'h0123_0045, "MAINT_SETS written");
    apb_expect(REG_COS_MASK + 12'hC, 32'hF0F0, "COS_MASK[3] written");
  endtask

  // Reset values from a random initial state, then again after a reset under
  // traffic with every register moved away from them. The first read after
  // that reset has its setup phase in the first cycle after it.
  task automatic t_reset_regs();
    fixes_reg_t regs[$];
    longint lines[$];
    string what;
    string wrong;
    int slice;

    fixes_reset_values(regs);
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    fixes_expect_all(regs, "after the first reset");

    fixes_leave_reset_values();
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 24, lines);
      l2_hot[c] = lines;
    end
    random_traffic(1'b1);
    wait_cycles(1000 + $urandom_range(500));

    // The cores and the memory drop everything with the block, and the model
    // restarts while the block is in reset
    @(posedge clk);
    rst <= 1'b1;
    random_traffic(1'b0);
    for (int c = 0; c < CORES; c++) l2_ops[c].delete();
    ref_running = 1'b0;
    repeat (2) @(posedge clk);
    hyl_ref_init(INCLUSIVE, tb_seed + 1, watchdog_bound());
    hyl_ref_io_watch();
    all_lines.delete();
    line_known.delete();

    // ECC_LOG[slice], which leads the list
    slice = $urandom_range(`HYL_NUM_SLICES - 1);
    what  = "first cycle after a reset under traffic";
    fixes_compare(regs[slice], what, wrong, 1'b1);
    if (wrong != "") tb_error($sformatf("%s: %s", what, wrong));
    if (init_done) tb_error("initialization ended before the read in the first cycle after reset");
    fixes_expect_all(regs, "during initialization after a reset under traffic");
    if (init_done) tb_error("initialization ended before every register was read");
    wait_init();
    fixes_expect_all(regs, "after initialization");
  endtask
