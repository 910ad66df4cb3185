// Strided dirty streams, included inside tb_top

  localparam int STRIDE_OUTSTANDING = 56;
  localparam int STRIDE_CREDITS = 16;
  localparam longint STRIDE_WINDOW = 5000;

  longint stride_tag[CORES];

  // Slice fold of the specification: slice bit i is the XOR of line bits 3k + i
  function automatic int fold_slice(longint line);
    bit [2:0] slice;
    slice = '0;
    for (int k = 0; k < 14; k++) slice ^= 3'(line >> (3 * k));
    return int'(slice);
  endfunction

  // Tag t goes to set (t / 8) mod 1024 of slice t mod 8. Line bits 41:39 are
  // the last term of the fold and lie above the tag, so they steer the slice.
  function automatic longint stride_line(longint tag);
    bit [`HYL_LINE_W-1:0] line;
    longint set;
    int slice;
    slice = int'(tag % 8);
    set = (tag / 8) % (1 << `HYL_SET_W);
    line = '0;
    line[`HYL_SET_W-1:0] = set[`HYL_SET_W-1:0];
    line[38:`HYL_SET_W] = tag[38-`HYL_SET_W:0];
    line[41:39] = 3'(fold_slice(longint'(line)) ^ slice);
    if (fold_slice(longint'(line)) != slice || slice_of(longint'(line)) != slice)
      $fatal(1, "line %0h of tag %0h does not fold to slice %0d", line, tag, slice);
    return longint'(line);
  endfunction

  // Keep every core's queue topped up with the next lines of its stream
  task automatic stride_feed(longint cycles);
    repeat (cycles) begin
      for (int c = 0; c < CORES; c++) begin
        while (l2_ops[c].size() < 4) begin
          push(c, make_op(OP_STORE, stride_line(stride_tag[c]), AFTER_EVICT));
          stride_tag[c]++;
        end
      end
      @(posedge clk);
    end
  endtask

  // Every core streams ReadUnique, a store and a WriteBack over consecutive
  // tags from a random base of its own. The lines of one set and slice then
  // share PA[21:16] as well as the set, as in a column walk of an array whose
  // pitch is a power of two, so every miss and its dirty victim agree on
  // PA[21:6]. The window opens once the allowed ways of every set are full.
  task automatic t_stream_dirty_stride();
    bit [15:0] mask;
    longint    warm;
    longint    capacity;
    longint    first_read;
    longint    last_read;
    longint    first_write;
    longint    last_write;
    longint    open_cycle;
    real       percent;

    mask = 16'hFFFF;
    void'($value$plusargs("stride_mask=%h", mask));
    warm = ($countones(mask) > 8) ? 85000 : 42000;
    void'($value$plusargs("stride_warm=%d", warm));
    capacity = longint'(`HYL_NUM_SLICES) * (1 << `HYL_SET_W) * $countones(mask);

    set_memory(100, 100, 100, 100, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].max_outstanding = STRIDE_OUTSTANDING;
      l2_cfg[c].ddat_depth      = 2 * STRIDE_OUTSTANDING;
      l2_cfg[c].ddat_credits    = STRIDE_CREDITS;
      l2_cfg[c].drsp_depth      = 8;
    end
    start_test();
    for (int k = 0; k < 4; k++) apb_write(REG_COS_MASK + 12'(4 * k), 32'(mask));

    // Bases 4M tags apart, so the streams never meet on a line
    for (int c = 0; c < CORES; c++) begin
      stride_tag[c] = (longint'(c) << 22) + longint'($urandom_range((1 << 21) - 1));
      $display("core %0d: stream from tag %0h", c, stride_tag[c]);
    end

    mem_reads = 0;
    stride_feed(warm);
    open_cycle  = cycle;
    first_read  = mem_reads;
    first_write = memory_writes();
    stride_feed(STRIDE_WINDOW);
    last_read  = mem_reads;
    last_write = memory_writes();
    wait_idle();
    print_stats();

    percent = 100.0 * real'(last_read - first_read) / real'(PORTS * STRIDE_WINDOW);
    $display("class masks %04h: %0d reads before cycle %0d, then %0d reads and %0d writes",
             mask, first_read, open_cycle, last_read - first_read, last_write - first_write);
    $display("MEASURE stream_dirty_stride_pct=%0.1f", percent);
    if (first_read < capacity)
      tb_error($sformatf("window opened after %0d memory reads, below the %0d lines the ways hold",
                         first_read, capacity));
    if (percent < STREAM_TARGET)
      tb_error($sformatf("strided dirty stream %0.1f%% of memory read bandwidth, target %0.1f%%",
                         percent, STREAM_TARGET));
  endtask
