// Unit test of hyl_data_array with a buffer model and error injection, and of hyl_data_buffer
`include "hyl_defs.vh"

module tb_data_array;

  localparam int SET_W = `HYL_SET_W;
  localparam int ROW_W = SET_W - 2 + `HYL_WAY_W + 1;
  localparam int SLOT_W = `HYL_SLOT_W;
  localparam int SLOTS = `HYL_SLOTS;
  localparam int BEAT_W = `HYL_BEAT_W;
  localparam int WORDS = 4;
  localparam int LINES = 40;
  localparam int ARRAY_CYCLES = 30000;
  localparam int BUFFER_CYCLES = 30000;
  localparam int INJECT_EVERY = 120;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // ---------------------------------------------------------------------------------------------
  // Data array

  logic rd_valid;
  logic [1:0] rd_bank;
  logic [SET_W-3:0] rd_set;
  logic [`HYL_WAY_W-1:0] rd_way;
  logic [SLOT_W-1:0] rd_slot;
  logic wr_valid;
  logic [1:0] wr_bank;
  logic [SET_W-3:0] wr_set;
  logic [`HYL_WAY_W-1:0] wr_way;
  logic [SLOT_W-1:0] wr_slot;
  logic buf_wr_valid;
  logic buf_wr_beat;
  logic [SLOT_W-1:0] buf_wr_slot;
  logic [BEAT_W-1:0] buf_wr_data;
  logic buf_wr_err;
  logic buf_rd_valid;
  logic buf_rd_beat;
  logic [SLOT_W-1:0] buf_rd_slot;
  logic [BEAT_W-1:0] buf_rd_data;
  logic done_valid;
  logic [SLOT_W-1:0] done_slot;
  logic done_err;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  logic [1:0] ecc_bank;
  logic [12:0] ecc_row;

  hyl_data_array #(
      .SET_W(SET_W)
  ) u_data_array (
      .clk              (clk),
      .rst              (rst),
      .rd_valid         (rd_valid),
      .rd_bank          (rd_bank),
      .rd_set           (rd_set),
      .rd_way           (rd_way),
      .rd_slot          (rd_slot),
      .wr_valid         (wr_valid),
      .wr_bank          (wr_bank),
      .wr_set           (wr_set),
      .wr_way           (wr_way),
      .wr_slot          (wr_slot),
      .buf_wr_valid     (buf_wr_valid),
      .buf_wr_beat      (buf_wr_beat),
      .buf_wr_slot      (buf_wr_slot),
      .buf_wr_data      (buf_wr_data),
      .buf_wr_err       (buf_wr_err),
      .buf_rd_valid     (buf_rd_valid),
      .buf_rd_beat      (buf_rd_beat),
      .buf_rd_slot      (buf_rd_slot),
      .buf_rd_data      (buf_rd_data),
      .done_valid       (done_valid),
      .done_slot        (done_slot),
      .done_err         (done_err),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_bank         (ecc_bank),
      .ecc_row          (ecc_row)
  );

  // Buffer model: one-cycle read, a read sees the contents before a write in the same cycle
  logic [BEAT_W-1:0] buffer_model[SLOTS][2];

  always @(posedge clk) begin
    if (buf_rd_valid) buf_rd_data <= buffer_model[buf_rd_slot][buf_rd_beat];
    if (buf_wr_valid) buffer_model[buf_wr_slot][buf_wr_beat] <= buf_wr_data;
  end

  // Line pool and its expected contents
  typedef struct {
    int bank;
    int set;
    int way;
  } line_t;

  line_t lines[LINES];
  logic [BEAT_W-1:0] line_data[LINES][2];
  int word_flips[LINES][2][WORDS];
  bit line_written[LINES];

  function automatic int row_of(int line, int beat);
    return (lines[line].set << (`HYL_WAY_W + 1)) | (lines[line].way << 1) | beat;
  endfunction

  // Expected buffer writes by cycle
  typedef struct {
    int slot;
    int beat;
    logic [BEAT_W-1:0] data;
    bit [WORDS-1:0] check_word;
    bit corrected;
    bit uncorrectable;
    bit done_err;
    int bank;
    int row;
  } beat_expect_t;

  beat_expect_t expected_write[int];

  int bank_free_at[4];
  int slot_free_at[SLOTS];
  int last_rd_cycle = -10;
  int last_wr_cycle = -10;
  int expected_corrected = 0;
  int seen_corrected = 0;
  int seen_uncorrectable = 0;
  int injected_single = 0;
  int injected_check = 0;
  int injected_double = 0;
  int reads_done = 0;
  int writes_done = 0;

  function automatic bit bank_idle_all(int now);
    for (int b = 0; b < 4; b++) if (bank_free_at[b] + 1 > now) return 0;
    return 1;
  endfunction

  function automatic int free_slot(int now);
    int start = $urandom % SLOTS;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_free_at[(start+i)%SLOTS] <= now) return (start + i) % SLOTS;
    end
    return -1;
  endfunction

  // Compare the array outputs with what was scheduled for this cycle
  task automatic check_array_outputs(int now);
    if (expected_write.exists(now)) begin
      beat_expect_t e = expected_write[now];
      expected_write.delete(now);
      if (buf_wr_valid !== 1'b1 || buf_wr_beat !== e.beat[0] || buf_wr_slot !== e.slot[SLOT_W-1:0])
      begin
        $error("cycle %0d: buffer write valid %b beat %b slot %0d, expected beat %0d slot %0d",
               now, buf_wr_valid, buf_wr_beat, buf_wr_slot, e.beat, e.slot);
        errors++;
      end
      for (int w = 0; w < WORDS; w++) begin
        if (e.check_word[w] && buf_wr_data[w*64+:64] !== e.data[w*64+:64]) begin
          $error("cycle %0d: slot %0d beat %0d word %0d data %h, expected %h", now, e.slot, e.beat,
                 w, buf_wr_data[w*64+:64], e.data[w*64+:64]);
          errors++;
        end
      end
      if (buf_wr_err !== e.uncorrectable || ecc_uncorrectable !== e.uncorrectable ||
          ecc_corrected !== e.corrected) begin
        $error("cycle %0d: err %b uncorrectable %b corrected %b, expected %b %b %b", now,
               buf_wr_err, ecc_uncorrectable, ecc_corrected, e.uncorrectable, e.uncorrectable,
               e.corrected);
        errors++;
      end
      if (e.uncorrectable && (ecc_bank !== e.bank[1:0] || ecc_row !== e.row[12:0])) begin
        $error("cycle %0d: ECC log bank %0d row %0d, expected %0d %0d", now, ecc_bank, ecc_row,
               e.bank, e.row);
        errors++;
      end
      if (e.beat == 1) begin
        if (done_valid !== 1'b1 || done_slot !== e.slot[SLOT_W-1:0] || done_err !== e.done_err) begin
          $error("cycle %0d: done %b slot %0d err %b, expected slot %0d err %b", now, done_valid,
                 done_slot, done_err, e.slot, e.done_err);
          errors++;
        end
        reads_done++;
      end else if (done_valid !== 1'b0) begin
        $error("cycle %0d: done with beat 0", now);
        errors++;
      end
    end else if (buf_wr_valid !== 1'b0 || done_valid !== 1'b0 || ecc_corrected !== 1'b0 ||
                 ecc_uncorrectable !== 1'b0) begin
      $error("cycle %0d: unexpected array output (write %b done %b corrected %b uncorrectable %b)",
             now, buf_wr_valid, done_valid, ecc_corrected, ecc_uncorrectable);
      errors++;
    end
    if (ecc_corrected === 1'b1) seen_corrected++;
    if (ecc_uncorrectable === 1'b1) seen_uncorrectable++;
  endtask

  task automatic issue_read(int now, int line, int slot);
    bit unc[2];
    rd_valid = 1;
    rd_bank  = lines[line].bank[1:0];
    rd_set   = lines[line].set[SET_W-3:0];
    rd_way   = lines[line].way[`HYL_WAY_W-1:0];
    rd_slot  = slot[SLOT_W-1:0];
    for (int beat = 0; beat < 2; beat++) begin
      beat_expect_t e;
      e.slot = slot;
      e.beat = beat;
      e.data = line_data[line][beat];
      e.corrected = 0;
      e.uncorrectable = 0;
      for (int w = 0; w < WORDS; w++) begin
        e.check_word[w] = word_flips[line][beat][w] < 2;
        if (word_flips[line][beat][w] == 1) e.corrected = 1;
        if (word_flips[line][beat][w] == 2) e.uncorrectable = 1;
      end
      unc[beat] = e.uncorrectable;
      e.done_err = 0;
      e.bank = lines[line].bank;
      e.row = row_of(line, beat);
      if (e.corrected) expected_corrected++;
      if (expected_write.exists(now + 4 + beat)) begin
        $error("test bench: two buffer writes scheduled for cycle %0d", now + 4 + beat);
        errors++;
      end
      expected_write[now+4+beat] = e;
    end
    expected_write[now+5].done_err = unc[0] || unc[1];
    bank_free_at[lines[line].bank] = now + 2;
    slot_free_at[slot] = now + 6;
    last_rd_cycle = now;
  endtask

  task automatic issue_write(int now, int line, int slot);
    wr_valid = 1;
    wr_bank  = lines[line].bank[1:0];
    wr_set   = lines[line].set[SET_W-3:0];
    wr_way   = lines[line].way[`HYL_WAY_W-1:0];
    wr_slot  = slot[SLOT_W-1:0];
    for (int beat = 0; beat < 2; beat++) begin
      logic [BEAT_W-1:0] data;
      for (int chunk = 0; chunk < BEAT_W / 32; chunk++) data[chunk*32+:32] = $urandom;
      buffer_model[slot][beat] <= data;
      line_data[line][beat] = data;
      for (int w = 0; w < WORDS; w++) word_flips[line][beat][w] = 0;
    end
    line_written[line] = 1;
    bank_free_at[lines[line].bank] = now + 2;
    slot_free_at[slot] = now + 2;
    last_wr_cycle = now;
    writes_done++;
  endtask

  // Flip one or two bits of one word of a written line
  task automatic inject(int line);
    int beat = $urandom % 2;
    int word = $urandom % WORDS;
    int kind = $urandom % 3;
    int first = $urandom % 72;
    int second = (first + 1 + $urandom % 71) % 72;
    if (word_flips[line][beat][word] != 0) return;
    for (int i = 0; i < (kind == 2 ? 2 : 1); i++) begin
      int pick = (i == 0) ? first : second;
      int bit_index = (kind == 1 && i == 0) ? 256 + word * 8 + $urandom % 8 :
          (pick < 64 ? word * 64 + pick : 256 + word * 8 + pick - 64);
      u_data_array.tb_flip(lines[line].bank[1:0], row_of(line, beat), bit_index[8:0]);
    end
    word_flips[line][beat][word] = kind == 2 ? 2 : 1;
    if (kind == 0) injected_single++;
    else if (kind == 1) injected_check++;
    else injected_double++;
  endtask

  task automatic run_array();
    int quiet = 0;
    // Corner rows of the index first, then distinct random lines
    lines[0] = '{0, 0, 0};
    lines[1] = '{3, (1 << (SET_W - 2)) - 1, `HYL_WAYS - 1};
    for (int i = 2; i < LINES; i++) begin
      bit fresh;
      do begin
        lines[i].bank = $urandom % 4;
        lines[i].set = $urandom % (1 << (SET_W - 2));
        lines[i].way = $urandom % `HYL_WAYS;
        fresh = 1;
        for (int j = 0; j < i; j++) begin
          if (lines[j].bank == lines[i].bank && lines[j].set == lines[i].set &&
              lines[j].way == lines[i].way) begin
            fresh = 0;
          end
        end
      end while (!fresh);
    end
    for (int i = 0; i < LINES; i++) line_written[i] = 0;
    for (int b = 0; b < 4; b++) bank_free_at[b] = 0;
    for (int s = 0; s < SLOTS; s++) slot_free_at[s] = 0;

    for (int n = 0; n < ARRAY_CYCLES; n++) begin
      int now;
      @(negedge clk);
      now = cycle;
      check_array_outputs(now);
      rd_valid = 0;
      wr_valid = 0;

      // Quiet spell, then inject into an idle array
      if (n % INJECT_EVERY == 0) quiet = 4;
      if (quiet > 0) begin
        quiet--;
        if (quiet == 0 && bank_idle_all(now)) begin
          int line = $urandom % LINES;
          if (line_written[line]) inject(line);
        end
        continue;
      end

      if (last_wr_cycle != now - 1 && $urandom % 2 == 0) begin
        int line = $urandom % LINES;
        int slot = free_slot(now);
        if (!line_written[line] || $urandom % 3 == 0) begin
          if (bank_free_at[lines[line].bank] <= now && slot >= 0) issue_write(now, line, slot);
        end
      end
      if (last_rd_cycle != now - 1 && $urandom % 4 != 0) begin
        int line = $urandom % LINES;
        int slot = free_slot(now);
        if (line_written[line] && bank_free_at[lines[line].bank] <= now && slot >= 0 &&
            !(wr_valid && wr_bank == lines[line].bank[1:0])) begin
          issue_read(now, line, slot);
        end
      end
    end

    // Drain
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      check_array_outputs(cycle);
      rd_valid = 0;
      wr_valid = 0;
    end
    if (expected_write.num() != 0) begin
      $error("%0d expected buffer writes never came", expected_write.num());
      errors++;
    end
    if (seen_corrected != expected_corrected) begin
      $error("corrected beats %0d, expected %0d", seen_corrected, expected_corrected);
      errors++;
    end
    if (injected_single == 0 || injected_check == 0 || injected_double == 0 ||
        seen_corrected == 0 || seen_uncorrectable == 0) begin
      $error("array coverage hole: single %0d check %0d double %0d corrected %0d uncorrectable %0d",
             injected_single, injected_check, injected_double, seen_corrected, seen_uncorrectable);
      errors++;
    end
    $display("data array: %0d writes, %0d reads, %0d corrected and %0d uncorrectable beats",
             writes_done, reads_done, seen_corrected, seen_uncorrectable);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Data buffer

  logic arr_wr_valid;
  logic arr_wr_beat;
  logic [SLOT_W-1:0] arr_wr_slot;
  logic [BEAT_W-1:0] arr_wr_data;
  logic arr_wr_err;
  logic mem_wr_valid;
  logic mem_wr_ready;
  logic [SLOT_W-1:0] mem_wr_slot;
  logic [`HYL_MEM_DATA_W-1:0] mem_wr_data;
  logic mem_wr_err;
  logic core_wr_valid;
  logic core_wr_ready;
  logic [SLOT_W-1:0] core_wr_slot;
  logic core_wr_beat;
  logic [BEAT_W-1:0] core_wr_data;
  logic arr_rd_valid;
  logic arr_rd_beat;
  logic [SLOT_W-1:0] arr_rd_slot;
  logic [BEAT_W-1:0] arr_rd_data;
  logic out_rd_valid;
  logic out_rd_ready;
  logic [SLOT_W-1:0] out_rd_slot;
  logic out_rd_beat;
  logic out_rd_data_valid;
  logic [BEAT_W-1:0] out_rd_data;
  logic out_rd_err;
  logic mw_rd_valid;
  logic mw_rd_ready;
  logic [SLOT_W-1:0] mw_rd_slot;
  logic mw_rd_data_valid;
  logic [`HYL_MEM_DATA_W-1:0] mw_rd_data;

  hyl_data_buffer u_data_buffer (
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

  // The random buffer traffic overwrites single beats of slots filled from
  // memory on purpose and expects the stale other beat, so the checks that
  // forbid such reads in a slice are switched off here.
  initial begin
    $assertoff(0, u_data_buffer.u_hyl_data_buffer_chk.a_out_rd_newest);
    $assertoff(0, u_data_buffer.u_hyl_data_buffer_chk.a_arr_rd_newest);
  end

  // Reference: contents known only after a write, poison per slot. Memory
  // data goes to the fill halves of an entry slot, and the slot's flag tells
  // which halves a read sees.
  localparam int FILL_SLOTS = `HYL_ENTRIES;
  logic [BEAT_W-1:0] slot_data[SLOTS][2];
  bit slot_known[SLOTS][2];
  logic [BEAT_W-1:0] fill_data[FILL_SLOTS][2];
  bit fill_known[FILL_SLOTS][2];
  bit slot_fill[SLOTS];
  bit slot_poison[SLOTS];

  // Reads accepted last cycle and their expected data
  bit pending_arr;
  bit pending_arr_known;
  logic [BEAT_W-1:0] pending_arr_data;
  bit pending_out;
  bit pending_out_known;
  bit pending_out_err;
  logic [BEAT_W-1:0] pending_out_data;
  bit pending_mw;
  bit [1:0] pending_mw_known;
  logic [`HYL_MEM_DATA_W-1:0] pending_mw_data;

  int buffer_counts[9];

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] data;
    for (int chunk = 0; chunk < BEAT_W / 32; chunk++) data[chunk*32+:32] = $urandom;
    return data;
  endfunction

  // A small slot range now and then, so that ports meet on one slot
  function automatic logic [SLOT_W-1:0] random_slot(bit narrow);
    return SLOT_W'(narrow ? $urandom % 3 : $urandom % SLOTS);
  endfunction

  task automatic check_buffer_outputs(int now);
    if (out_rd_data_valid !== pending_out) begin
      $error("cycle %0d: out_rd_data_valid %b, expected %b", now, out_rd_data_valid, pending_out);
      errors++;
    end
    if (mw_rd_data_valid !== pending_mw) begin
      $error("cycle %0d: mw_rd_data_valid %b, expected %b", now, mw_rd_data_valid, pending_mw);
      errors++;
    end
    if (pending_arr && pending_arr_known && arr_rd_data !== pending_arr_data) begin
      $error("cycle %0d: arr_rd_data mismatch", now);
      errors++;
    end
    if (pending_out && pending_out_known && out_rd_data !== pending_out_data) begin
      $error("cycle %0d: out_rd_data mismatch", now);
      errors++;
    end
    if (pending_out && out_rd_err !== pending_out_err) begin
      $error("cycle %0d: out_rd_err %b, expected %b", now, out_rd_err, pending_out_err);
      errors++;
    end
    for (int h = 0; h < 2; h++) begin
      if (pending_mw && pending_mw_known[h] &&
          mw_rd_data[h*BEAT_W+:BEAT_W] !== pending_mw_data[h*BEAT_W+:BEAT_W]) begin
        $error("cycle %0d: mw_rd_data half %0d mismatch", now, h);
        errors++;
      end
    end
  endtask

  task automatic run_buffer();
    bit arr_wr_second = 0;
    bit arr_rd_second = 0;
    bit mem_taken = 0;
    bit core_taken = 0;
    bit out_taken = 0;
    bit mw_taken = 0;
    bit narrow;
    arr_wr_valid = 0;
    arr_rd_valid = 0;
    mem_wr_valid = 0;
    core_wr_valid = 0;
    out_rd_valid = 0;
    mw_rd_valid = 0;
    pending_arr = 0;
    pending_out = 0;
    pending_mw = 0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_known[s]  = '{0, 0};
      slot_fill[s]   = 0;
      slot_poison[s] = 0;
    end
    for (int s = 0; s < FILL_SLOTS; s++) fill_known[s] = '{0, 0};

    // After BUFFER_CYCLES no new request starts, and the open ones finish
    for (
        int n = 0;
        n < BUFFER_CYCLES || arr_wr_second || arr_rd_second || mem_wr_valid ||
         core_wr_valid || out_rd_valid || mw_rd_valid || pending_out || pending_mw;
        n++
    ) begin
      bit start = n < BUFFER_CYCLES;
      bit exp_mem_ready;
      bit exp_core_ready;
      bit exp_out_ready;
      bit exp_mw_ready;
      bit [1:0] read_used;
      bit arr_fill;
      bit out_fill;
      bit mem_go;
      bit core_go;
      bit out_go;
      bit mw_go;
      @(negedge clk);
      check_buffer_outputs(cycle);
      narrow = (n / 500) % 2 == 1;
      if (mem_taken) mem_wr_valid = 0;
      if (core_taken) core_wr_valid = 0;
      if (out_taken) out_rd_valid = 0;
      if (mw_taken) mw_rd_valid = 0;

      // Fixed ports: beat 0 then beat 1 of one slot
      if (arr_wr_second) begin
        arr_wr_beat = 1;
        arr_wr_data = random_beat();
        arr_wr_err = $urandom % 4 == 0;
        arr_wr_second = 0;
      end else begin
        arr_wr_valid = start && $urandom % 3 == 0;
        arr_wr_beat = 0;
        arr_wr_slot = random_slot(narrow);
        arr_wr_data = random_beat();
        arr_wr_err = $urandom % 4 == 0;
        arr_wr_second = arr_wr_valid;
      end
      if (arr_rd_second) begin
        arr_rd_beat   = 1;
        arr_rd_second = 0;
      end else begin
        arr_rd_valid  = $urandom % 3 == 0;
        arr_rd_beat   = 0;
        arr_rd_slot   = random_slot(narrow);
        arr_rd_second = arr_rd_valid;
      end

      // Handshake ports keep their request until it is taken
      if (!mem_wr_valid) begin
        mem_wr_valid = start && $urandom % 3 == 0;
        mem_wr_slot  = random_slot(narrow) % FILL_SLOTS;
        mem_wr_data  = {random_beat(), random_beat()};
        mem_wr_err   = $urandom % 4 == 0;
      end
      if (!core_wr_valid) begin
        core_wr_valid = start && $urandom % 2 == 0;
        core_wr_slot  = random_slot(narrow);
        core_wr_beat  = $urandom % 2;
        core_wr_data  = random_beat();
      end
      if (!out_rd_valid) begin
        out_rd_valid = start && $urandom % 2 == 0;
        out_rd_slot  = random_slot(narrow);
        out_rd_beat  = $urandom % 2;
      end
      if (!mw_rd_valid) begin
        mw_rd_valid = start && $urandom % 3 == 0;
        mw_rd_slot  = `HYL_SLOT_WB_OUT + random_slot(narrow) % `HYL_WB_ENTRIES;
      end

      // The slice writes memory data only into a slot that waits for it, so no
      // array or core write shares the slot in that cycle (asserted by the
      // buffer's checker). Memory is always ready, so the write simply moves
      // to a later cycle.
      if (mem_wr_valid && ((arr_wr_valid && arr_wr_slot == mem_wr_slot) ||
                           (core_wr_valid && core_wr_slot == mem_wr_slot))) begin
        mem_wr_valid = 0;
      end
      #1;

      // Expected arbitration. Memory data has the fill halves' write port to
      // itself, and memory writes the writeback halves' read port. The array
      // comes before core data on the main write ports. On the read ports the
      // array comes before the output, each on the halves that hold its slot.
      arr_fill = slot_fill[arr_rd_slot];
      out_fill = slot_fill[out_rd_slot];
      exp_mem_ready = 1;
      exp_core_ready = !(arr_wr_valid && arr_wr_beat == core_wr_beat);
      exp_out_ready = !(arr_rd_valid && arr_rd_beat == out_rd_beat && arr_fill == out_fill);
      read_used = 0;
      if (arr_rd_valid && !arr_fill) read_used[arr_rd_beat] = 1;
      if (out_rd_valid && exp_out_ready && !out_fill) read_used[out_rd_beat] = 1;
      exp_mw_ready = 1;
      if (mem_wr_ready !== exp_mem_ready || core_wr_ready !== exp_core_ready ||
          out_rd_ready !== exp_out_ready || mw_rd_ready !== exp_mw_ready) begin
        $error("cycle %0d: ready mem %b core %b out %b mw %b, expected %b %b %b %b", cycle,
               mem_wr_ready, core_wr_ready, out_rd_ready, mw_rd_ready, exp_mem_ready,
               exp_core_ready, exp_out_ready, exp_mw_ready);
        errors++;
      end
      mem_go = mem_wr_valid && exp_mem_ready;
      core_go = core_wr_valid && exp_core_ready;
      out_go = out_rd_valid && exp_out_ready;
      mw_go = mw_rd_valid && exp_mw_ready;

      // Reads see the contents before this cycle's writes
      pending_arr = arr_rd_valid;
      if (arr_fill) begin
        pending_arr_known = fill_known[arr_rd_slot][arr_rd_beat];
        pending_arr_data  = fill_data[arr_rd_slot][arr_rd_beat];
      end else begin
        pending_arr_known = slot_known[arr_rd_slot][arr_rd_beat];
        pending_arr_data  = slot_data[arr_rd_slot][arr_rd_beat];
      end
      pending_out = out_go;
      if (out_fill) begin
        pending_out_known = fill_known[out_rd_slot][out_rd_beat];
        pending_out_data  = fill_data[out_rd_slot][out_rd_beat];
      end else begin
        pending_out_known = slot_known[out_rd_slot][out_rd_beat];
        pending_out_data  = slot_data[out_rd_slot][out_rd_beat];
      end
      pending_out_err = slot_poison[out_rd_slot];
      pending_mw = mw_go;
      pending_mw_known = {slot_known[mw_rd_slot][1], slot_known[mw_rd_slot][0]};
      pending_mw_data = {slot_data[mw_rd_slot][1], slot_data[mw_rd_slot][0]};

      // Writes, lowest priority first so that the stronger one wins on a shared
      // slot. A memory write sets the fill flag last.
      if (core_go) begin
        slot_data[core_wr_slot][core_wr_beat] = core_wr_data;
        slot_known[core_wr_slot][core_wr_beat] = 1;
        slot_fill[core_wr_slot] = 0;
        slot_poison[core_wr_slot] = 0;
      end
      if (mem_go) begin
        for (int h = 0; h < 2; h++) begin
          fill_data[mem_wr_slot][h]  = mem_wr_data[h*BEAT_W+:BEAT_W];
          fill_known[mem_wr_slot][h] = 1;
        end
        slot_poison[mem_wr_slot] = mem_wr_err;
      end
      if (arr_wr_valid) begin
        slot_data[arr_wr_slot][arr_wr_beat] = arr_wr_data;
        slot_known[arr_wr_slot][arr_wr_beat] = 1;
        slot_fill[arr_wr_slot] = 0;
        slot_poison[arr_wr_slot] = arr_wr_err || (arr_wr_beat && slot_poison[arr_wr_slot]);
      end
      if (mem_go) slot_fill[mem_wr_slot] = 1;

      if (mem_go) buffer_counts[0]++;
      if (core_go) buffer_counts[1]++;
      if (out_go) buffer_counts[2]++;
      if (mw_go) buffer_counts[3]++;
      if (out_go && out_fill) buffer_counts[4]++;
      if (core_wr_valid && !core_go) buffer_counts[5]++;
      if (out_rd_valid && !out_go) buffer_counts[6]++;
      if (mw_go && read_used != 0) buffer_counts[7]++;
      if (arr_rd_valid && arr_fill) buffer_counts[8]++;

      mem_taken  = mem_go;
      core_taken = core_go;
      out_taken  = out_go;
      mw_taken   = mw_go;
    end

    for (int i = 0; i < 9; i++) begin
      if (buffer_counts[i] == 0) begin
        $error("buffer coverage hole: case %0d never seen", i);
        errors++;
      end
    end
    $display("data buffer: %0d memory, %0d core writes, %0d output, %0d memory-write reads",
             buffer_counts[0], buffer_counts[1], buffer_counts[2], buffer_counts[3]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bit flips through the RAM wrappers' test hook, in a flop array and in one of several
  // register file macros

  logic        flop_ce = 1'b0;
  logic        flop_we = 1'b0;
  logic [ 3:0] flop_addr = '0;
  logic [ 7:0] flop_wdata = '0;
  logic [ 7:0] flop_rdata;
  logic        regfile_we = 1'b0;
  logic        regfile_re = 1'b0;
  logic [ 7:0] regfile_addr = '0;
  logic [63:0] regfile_wdata = '0;
  logic [63:0] regfile_rdata;

  hyl_sram_sp #(
      .DEPTH       (16),
      .WIDTH       (8),
      .ADDR_W      (4),
      .READ_LATENCY(1)
  ) u_flop_ram (
      .clk  (clk),
      .ce   (flop_ce),
      .we   (flop_we),
      .addr (flop_addr),
      .wdata(flop_wdata),
      .rdata(flop_rdata)
  );

  hyl_sram_1r1w #(
      .DEPTH       (256),
      .WIDTH       (64),
      .ADDR_W      (8),
      .READ_LATENCY(1)
  ) u_regfile_ram (
      .clk  (clk),
      .we   (regfile_we),
      .waddr(regfile_addr),
      .wdata(regfile_wdata),
      .re   (regfile_re),
      .raddr(regfile_addr),
      .rdata(regfile_rdata)
  );

  task automatic run_flips();
    @(negedge clk);
    flop_ce = 1'b1;
    flop_we = 1'b1;
    flop_addr = 4'd5;
    flop_wdata = 8'h3C;
    regfile_we = 1'b1;
    regfile_addr = 8'd177;
    regfile_wdata = 64'h0123_4567_89AB_CDEF;
    @(negedge clk);
    flop_ce = 1'b0;
    flop_we = 1'b0;
    regfile_we = 1'b0;

    u_flop_ram.tb_flip(5, 6);
    u_regfile_ram.tb_flip(177, 40);

    @(negedge clk);
    flop_ce = 1'b1;
    regfile_re = 1'b1;
    @(negedge clk);
    flop_ce = 1'b0;
    regfile_re = 1'b0;
    if (flop_rdata !== 8'h7C) begin
      $error("flop RAM after a flip reads %h, expected 7c", flop_rdata);
      errors++;
    end
    if (regfile_rdata !== 64'h0123_4467_89AB_CDEF) begin
      $error("register file after a flip reads %h, expected 0123446789abcdef", regfile_rdata);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    rd_valid = 0;
    wr_valid = 0;
    rd_bank = 0;
    rd_set = 0;
    rd_way = 0;
    rd_slot = 0;
    wr_bank = 0;
    wr_set = 0;
    wr_way = 0;
    wr_slot = 0;
    arr_wr_valid = 0;
    arr_rd_valid = 0;
    mem_wr_valid = 0;
    core_wr_valid = 0;
    out_rd_valid = 0;
    mw_rd_valid = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 0;

    fork
      run_array();
      run_buffer();
    join
    run_flips();

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
