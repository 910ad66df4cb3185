`include "hyl_defs.vh"

// APB3 register block: configuration, interrupt, maintenance control, ECC
// logs and event counters. Every access completes without wait states. A write
// that would leave a mask unusable, or a maintenance start with bad operands, is
// refused with PSLVERR and changes nothing. A maintenance operation is broadcast
// to the slices with a start pulse, its operands stay in their registers until
// it ends, and it ends when every slice has pulsed its done.
module hyl_apb_regs #(
    parameter INCLUSIVE = 1,
    parameter SET_W = `HYL_SET_W,
    parameter FILTER_WAYS = `HYL_FILTER_WAYS
) (
    input wire clk,
    input wire rst,

    // APB3 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`HYL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire irq,

    // Configuration
    output wire [`HYL_COS_MASKS_W-1:0] cfg_cos_masks,
    output wire [       `HYL_WAYS-1:0] cfg_io_mask,
    output wire [                 1:0] cfg_repl_mode,
    output wire                        cfg_mask_update,

    // Status from the slices, slice s in bits [s*W +: W]
    input wire [`HYL_NUM_SLICES*`HYL_EVT_W-1:0] evt,
    input wire [           `HYL_NUM_SLICES-1:0] ecc_err_valid,
    input wire [         `HYL_NUM_SLICES*2-1:0] ecc_err_bank,
    input wire [        `HYL_NUM_SLICES*13-1:0] ecc_err_row,
    input wire [           `HYL_NUM_SLICES-1:0] mem_wr_err,

    // Maintenance, to every slice's walker
    output wire                       maint_start,
    output wire                       maint_flush,
    output wire                       maint_range,
    output wire [          SET_W-1:0] maint_first_set,
    output wire [          SET_W-1:0] maint_last_set,
    output wire [      `HYL_WAYS-1:0] maint_llc_ways,
    output wire [    FILTER_WAYS-1:0] maint_filter_ways,
    output wire [    `HYL_LINE_W-1:0] maint_first_line,
    output wire [    `HYL_LINE_W-1:0] maint_last_line,
    input  wire [`HYL_NUM_SLICES-1:0] maint_done
);

  localparam SLICES = `HYL_NUM_SLICES;
  localparam EVENTS = `HYL_EVT_W;
  localparam WAYS = `HYL_WAYS;
  localparam COS = `HYL_NUM_COS;
  localparam EVT_SUM_W = 4;
  localparam COUNT_W = 16;
  localparam ECC_BANK_W = 2;
  localparam ECC_ROW_W = 13;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // Register word offsets (byte address [11:2])
  localparam [9:0] ADDR_ID = 10'h000;
  localparam [9:0] ADDR_COS_MASK = 10'h004;  // 0x010 to 0x01C
  localparam [9:0] ADDR_IO_MASK = 10'h008;
  localparam [9:0] ADDR_REPL_MODE = 10'h009;
  localparam [9:0] ADDR_IRQ_STATUS = 10'h00C;
  localparam [9:0] ADDR_IRQ_ENABLE = 10'h00D;
  localparam [9:0] ADDR_MAINT_CTRL = 10'h010;
  localparam [9:0] ADDR_MAINT_STATUS = 10'h011;
  localparam [9:0] ADDR_MAINT_SETS = 10'h012;
  localparam [9:0] ADDR_MAINT_WAYS = 10'h013;
  localparam [9:0] ADDR_MAINT_START_LO = 10'h014;
  localparam [9:0] ADDR_MAINT_START_HI = 10'h015;
  localparam [9:0] ADDR_MAINT_END_LO = 10'h016;
  localparam [9:0] ADDR_MAINT_END_HI = 10'h017;
  localparam [9:0] ADDR_MEM_WR_ERR = 10'h018;
  localparam [9:0] ADDR_EVT_COUNT = 10'h020;  // 0x080 to 0x09C
  localparam [9:0] ADDR_ECC = 10'h040;  // 0x100 to 0x13C, two words per slice

  localparam [31:0] ID_VALUE = 32'h4859_0100;
  localparam IRQ_BITS = 3;
  localparam IRQ_ECC = 0;
  localparam IRQ_MEM_WR = 1;
  localparam IRQ_MAINT_DONE = 2;
  localparam [1:0] REPL_MODE_RESERVED = 2'd3;
  localparam [WAYS-1:0] COS_MASK_RESET = {WAYS{1'b1}};
  localparam [WAYS-1:0] IO_MASK_RESET = 16'h0003;

  integer i;
  integer s;

  // Access decode
  wire access = s_apb_psel && s_apb_penable && !rst;
  wire write = access && s_apb_pwrite;
  wire [9:0] word = s_apb_paddr[`HYL_APB_ADDR_W-1:2];
  wire aligned = (s_apb_paddr[1:0] == 2'b00);

  wire hit_id = aligned && (word == ADDR_ID);
  wire hit_cos = aligned && (word[9:2] == ADDR_COS_MASK[9:2]);
  wire hit_io_mask = aligned && (word == ADDR_IO_MASK);
  wire hit_repl_mode = aligned && (word == ADDR_REPL_MODE);
  wire hit_irq_status = aligned && (word == ADDR_IRQ_STATUS);
  wire hit_irq_enable = aligned && (word == ADDR_IRQ_ENABLE);
  wire hit_maint_ctrl = aligned && (word == ADDR_MAINT_CTRL);
  wire hit_maint_status = aligned && (word == ADDR_MAINT_STATUS);
  wire hit_maint_sets = aligned && (word == ADDR_MAINT_SETS);
  wire hit_maint_ways = aligned && (word == ADDR_MAINT_WAYS);
  wire hit_maint_start_lo = aligned && (word == ADDR_MAINT_START_LO);
  wire hit_maint_start_hi = aligned && (word == ADDR_MAINT_START_HI);
  wire hit_maint_end_lo = aligned && (word == ADDR_MAINT_END_LO);
  wire hit_maint_end_hi = aligned && (word == ADDR_MAINT_END_HI);
  wire hit_maint_operand = hit_maint_sets || hit_maint_ways || hit_maint_start_lo ||
      hit_maint_start_hi || hit_maint_end_lo || hit_maint_end_hi;
  wire hit_maint = hit_maint_ctrl || hit_maint_status || hit_maint_operand;
  wire hit_mem_wr_err = aligned && (word == ADDR_MEM_WR_ERR);
  wire hit_evt = aligned && (word[9:3] == ADDR_EVT_COUNT[9:3]);
  wire hit_ecc = aligned && (word[9:4] == ADDR_ECC[9:4]);
  wire hit_any = hit_id || hit_cos || hit_io_mask || hit_repl_mode || hit_irq_status ||
      hit_irq_enable || hit_maint || hit_mem_wr_err || hit_evt || hit_ecc;

  wire [1:0] cos_index = word[1:0];
  wire [2:0] evt_index = word[2:0];
  wire [2:0] ecc_slice = word[3:1];
  wire ecc_log_word = word[0];

  // Population counts
  function [4:0] count_ways;
    input [WAYS-1:0] bits;
    integer k;
    begin
      count_ways = 5'd0;
      for (k = 0; k < WAYS; k = k + 1) begin
        count_ways = count_ways + {4'd0, bits[k]};
      end
    end
  endfunction

  function [EVT_SUM_W-1:0] count_slices;
    input [SLICES-1:0] bits;
    integer k;
    begin
      count_slices = {EVT_SUM_W{1'b0}};
      for (k = 0; k < SLICES; k = k + 1) begin
        count_slices = count_slices + {{(EVT_SUM_W - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  // Value checks
  wire [4:0] io_ways = count_ways(s_apb_pwdata[WAYS-1:0]);
  wire cos_bad = (s_apb_pwdata[WAYS-1:0] == {WAYS{1'b0}});
  wire io_bad = (io_ways == 5'd0) || (io_ways > 5'd2);
  wire mode_bad = (s_apb_pwdata[1:0] == REPL_MODE_RESERVED);

  // Maintenance operands and start checks
  localparam MAINT_SET_FIELD_W = 16;
  localparam LINE_HI_W = `HYL_LINE_W - 32;
  localparam MAINT_CTRL_START = 0;
  localparam MAINT_CTRL_FLUSH = 1;
  localparam MAINT_CTRL_RANGE = 2;

  reg maint_busy_reg;
  reg maint_done_reg;
  reg maint_wr_err_reg;
  reg maint_flush_reg;
  reg maint_range_reg;
  reg [MAINT_SET_FIELD_W-1:0] maint_first_set_reg;
  reg [MAINT_SET_FIELD_W-1:0] maint_last_set_reg;
  reg [WAYS-1:0] maint_llc_ways_reg;
  reg [WAYS-1:0] maint_filter_ways_reg;
  reg [`HYL_LINE_W-1:0] maint_first_line_reg;
  reg [`HYL_LINE_W-1:0] maint_last_line_reg;

  wire set_out_of_range = (maint_first_set_reg[MAINT_SET_FIELD_W-1:SET_W] != 0) ||
      (maint_last_set_reg[MAINT_SET_FIELD_W-1:SET_W] != 0);
  wire sets_reversed = maint_first_set_reg > maint_last_set_reg;
  // The inclusive build has no filter, so any filter way is outside it
  wire filter_ways_bad = (INCLUSIVE != 0) ? (maint_filter_ways_reg != {WAYS{1'b0}}) :
      (maint_filter_ways_reg[WAYS-1:FILTER_WAYS] != 0);
  wire set_way_bad = set_out_of_range || sets_reversed || filter_ways_bad;
  wire range_bad = maint_first_line_reg > maint_last_line_reg;
  wire start_request = hit_maint_ctrl && s_apb_pwdata[MAINT_CTRL_START];
  wire start_bad = s_apb_pwdata[MAINT_CTRL_RANGE] ? range_bad : set_way_bad;
  wire maint_locked = maint_busy_reg && (hit_maint_ctrl || hit_maint_operand);

  wire refuse = !hit_any || (s_apb_pwrite && (hit_id || maint_locked ||
      (start_request && start_bad) || (hit_cos && cos_bad) || (hit_io_mask && io_bad) ||
      (hit_repl_mode && mode_bad)));

  wire write_ok = write && !refuse;
  wire cos_write = write_ok && hit_cos;
  wire io_write = write_ok && hit_io_mask;

  // Configuration registers
  reg [WAYS-1:0] cos_mask_reg[0:COS-1];
  reg [WAYS-1:0] io_mask_reg;
  reg [1:0] repl_mode_reg;
  reg mask_update_reg;

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < COS; i = i + 1) begin
        cos_mask_reg[i] <= COS_MASK_RESET;
      end
      io_mask_reg     <= IO_MASK_RESET;
      repl_mode_reg   <= `HYL_REPL_DRRIP;
      mask_update_reg <= 1'b0;
    end else begin
      if (cos_write) begin
        cos_mask_reg[cos_index] <= s_apb_pwdata[WAYS-1:0];
      end
      if (io_write) begin
        io_mask_reg <= s_apb_pwdata[WAYS-1:0];
      end
      if (write_ok && hit_repl_mode) begin
        repl_mode_reg <= s_apb_pwdata[1:0];
      end
      mask_update_reg <= cos_write || io_write;
    end
  end

  genvar g;
  generate
    for (g = 0; g < COS; g = g + 1) begin : g_cos
      assign cfg_cos_masks[g*WAYS+:WAYS] = cos_mask_reg[g];
    end
  endgenerate

  assign cfg_io_mask = io_mask_reg;
  assign cfg_repl_mode = repl_mode_reg;
  assign cfg_mask_update = mask_update_reg;

  // Maintenance operation
  reg maint_start_reg;
  reg [SLICES-1:0] slice_done_reg;

  wire maint_start_write = write_ok && start_request;
  wire maint_status_write = write_ok && hit_maint_status;
  wire [SLICES-1:0] slice_done_all = slice_done_reg | maint_done;
  wire maint_finish = maint_busy_reg && (&slice_done_all);

  always @(posedge clk) begin
    if (rst) begin
      maint_busy_reg        <= 1'b0;
      maint_done_reg        <= 1'b0;
      maint_wr_err_reg      <= 1'b0;
      maint_start_reg       <= 1'b0;
      slice_done_reg        <= {SLICES{1'b0}};
      maint_flush_reg       <= 1'b0;
      maint_range_reg       <= 1'b0;
      maint_first_set_reg   <= {MAINT_SET_FIELD_W{1'b0}};
      maint_last_set_reg    <= {MAINT_SET_FIELD_W{1'b0}};
      maint_llc_ways_reg    <= {WAYS{1'b0}};
      maint_filter_ways_reg <= {WAYS{1'b0}};
      maint_first_line_reg  <= {`HYL_LINE_W{1'b0}};
      maint_last_line_reg   <= {`HYL_LINE_W{1'b0}};
    end else begin
      maint_start_reg <= maint_start_write;

      // Control and operands, writable only while idle
      if (write_ok && hit_maint_ctrl) begin
        maint_flush_reg <= s_apb_pwdata[MAINT_CTRL_FLUSH];
        maint_range_reg <= s_apb_pwdata[MAINT_CTRL_RANGE];
      end
      if (write_ok && hit_maint_sets) begin
        maint_first_set_reg <= s_apb_pwdata[MAINT_SET_FIELD_W-1:0];
        maint_last_set_reg  <= s_apb_pwdata[31:MAINT_SET_FIELD_W];
      end
      if (write_ok && hit_maint_ways) begin
        maint_llc_ways_reg    <= s_apb_pwdata[WAYS-1:0];
        maint_filter_ways_reg <= s_apb_pwdata[31:WAYS];
      end
      if (write_ok && hit_maint_start_lo) begin
        maint_first_line_reg[31:0] <= s_apb_pwdata;
      end
      if (write_ok && hit_maint_start_hi) begin
        maint_first_line_reg[`HYL_LINE_W-1:32] <= s_apb_pwdata[LINE_HI_W-1:0];
      end
      if (write_ok && hit_maint_end_lo) begin
        maint_last_line_reg[31:0] <= s_apb_pwdata;
      end
      if (write_ok && hit_maint_end_hi) begin
        maint_last_line_reg[`HYL_LINE_W-1:32] <= s_apb_pwdata[LINE_HI_W-1:0];
      end

      // Busy from the start to the last slice's done
      if (maint_start_write) begin
        maint_busy_reg <= 1'b1;
        slice_done_reg <= {SLICES{1'b0}};
      end else if (maint_finish) begin
        maint_busy_reg <= 1'b0;
      end else if (maint_busy_reg) begin
        slice_done_reg <= slice_done_all;
      end

      // Status, an event wins over a clear in the same cycle
      if (maint_start_write) begin
        maint_done_reg <= 1'b0;
      end else if (maint_finish) begin
        maint_done_reg <= 1'b1;
      end else if (maint_status_write && s_apb_pwdata[1]) begin
        maint_done_reg <= 1'b0;
      end
      if (maint_start_write) begin
        maint_wr_err_reg <= 1'b0;
      end else if (maint_busy_reg && (|mem_wr_err)) begin
        maint_wr_err_reg <= 1'b1;
      end else if (maint_status_write && s_apb_pwdata[2]) begin
        maint_wr_err_reg <= 1'b0;
      end
    end
  end

  assign maint_start = maint_start_reg;
  assign maint_flush = maint_flush_reg;
  assign maint_range = maint_range_reg;
  assign maint_first_set = maint_first_set_reg[SET_W-1:0];
  assign maint_last_set = maint_last_set_reg[SET_W-1:0];
  assign maint_llc_ways = maint_llc_ways_reg;
  assign maint_filter_ways = maint_filter_ways_reg[FILTER_WAYS-1:0];
  assign maint_first_line = maint_first_line_reg;
  assign maint_last_line = maint_last_line_reg;

  // Interrupt status, a new event wins over a clear in the same cycle
  reg  [IRQ_BITS-1:0] irq_status_reg;
  reg  [IRQ_BITS-1:0] irq_status_next;
  reg  [IRQ_BITS-1:0] irq_enable_reg;

  wire [IRQ_BITS-1:0] irq_set;
  assign irq_set[IRQ_ECC] = |ecc_err_valid;
  assign irq_set[IRQ_MEM_WR] = |mem_wr_err;
  assign irq_set[IRQ_MAINT_DONE] = maint_finish;

  always @(*) begin
    irq_status_next = irq_status_reg;
    if (write_ok && hit_irq_status) begin
      irq_status_next = irq_status_reg & ~s_apb_pwdata[IRQ_BITS-1:0];
    end
    irq_status_next = irq_status_next | irq_set;
  end

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_enable_reg <= {IRQ_BITS{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
      if (write_ok && hit_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_BITS-1:0];
      end
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // Memory write errors, summed over the slices and saturating
  wire [EVT_SUM_W-1:0] mem_wr_err_sum = count_slices(mem_wr_err);
  reg [COUNT_W-1:0] mem_wr_err_count_reg;
  reg [COUNT_W-1:0] mem_wr_err_count_next;
  reg [COUNT_W:0] mem_wr_err_total;

  always @(*) begin
    mem_wr_err_total = {1'b0, mem_wr_err_count_reg} + {{(COUNT_W + 1 - EVT_SUM_W) {1'b0}}, mem_wr_err_sum};
    mem_wr_err_count_next = mem_wr_err_total[COUNT_W] ? COUNT_MAX : mem_wr_err_total[COUNT_W-1:0];
    if (write_ok && hit_mem_wr_err) begin
      mem_wr_err_count_next = s_apb_pwdata[COUNT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mem_wr_err_count_reg <= {COUNT_W{1'b0}};
    end else begin
      mem_wr_err_count_reg <= mem_wr_err_count_next;
    end
  end

  // Event counters, added in two stages. The slices' event pulses come out
  // of their own logic, so they are registered as they arrive, and the next
  // cycle adds their population count to the counter.
  reg [SLICES*EVENTS-1:0] evt_reg;
  wire [EVENTS*EVT_SUM_W-1:0] evt_sum;
  reg [31:0] evt_count_reg[0:EVENTS-1];

  genvar e;
  genvar sl;
  generate
    for (e = 0; e < EVENTS; e = e + 1) begin : g_evt_sum
      wire [SLICES-1:0] raised;
      for (sl = 0; sl < SLICES; sl = sl + 1) begin : g_slice
        assign raised[sl] = evt_reg[sl*EVENTS+e];
      end
      assign evt_sum[e*EVT_SUM_W+:EVT_SUM_W] = count_slices(raised);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      evt_reg <= {(SLICES * EVENTS) {1'b0}};
      for (i = 0; i < EVENTS; i = i + 1) begin
        evt_count_reg[i] <= 32'd0;
      end
    end else begin
      evt_reg <= evt;
      for (i = 0; i < EVENTS; i = i + 1) begin
        if (write_ok && hit_evt && (evt_index == i[2:0])) begin
          evt_count_reg[i] <= s_apb_pwdata;
        end else begin
          evt_count_reg[i] <= evt_count_reg[i] + {{(32 - EVT_SUM_W) {1'b0}}, evt_sum[i*EVT_SUM_W+:EVT_SUM_W]};
        end
      end
    end
  end

  // Per-slice ECC logs: corrected and uncorrectable counts, and the last
  // uncorrectable bank and row. A new error wins over a clear of the valid bit.
  reg [COUNT_W-1:0] ecc_corrected_reg[0:SLICES-1];
  reg [COUNT_W-1:0] ecc_uncorrected_reg[0:SLICES-1];
  reg [ECC_BANK_W-1:0] ecc_bank_reg[0:SLICES-1];
  reg [ECC_ROW_W-1:0] ecc_row_reg[0:SLICES-1];
  reg [SLICES-1:0] ecc_log_valid_reg;

  wire ecc_write = write_ok && hit_ecc;

  always @(posedge clk) begin
    if (rst) begin
      for (s = 0; s < SLICES; s = s + 1) begin
        ecc_corrected_reg[s]   <= {COUNT_W{1'b0}};
        ecc_uncorrected_reg[s] <= {COUNT_W{1'b0}};
        ecc_bank_reg[s]        <= {ECC_BANK_W{1'b0}};
        ecc_row_reg[s]         <= {ECC_ROW_W{1'b0}};
      end
      ecc_log_valid_reg <= {SLICES{1'b0}};
    end else begin
      for (s = 0; s < SLICES; s = s + 1) begin
        if (ecc_write && !ecc_log_word && (ecc_slice == s[2:0])) begin
          ecc_corrected_reg[s]   <= s_apb_pwdata[COUNT_W-1:0];
          ecc_uncorrected_reg[s] <= s_apb_pwdata[31:COUNT_W];
        end else begin
          if (evt[s*EVENTS+`HYL_EVT_ECC_CORRECTED] && (ecc_corrected_reg[s] != COUNT_MAX)) begin
            ecc_corrected_reg[s] <= ecc_corrected_reg[s] + 1'b1;
          end
          if (ecc_err_valid[s] && (ecc_uncorrected_reg[s] != COUNT_MAX)) begin
            ecc_uncorrected_reg[s] <= ecc_uncorrected_reg[s] + 1'b1;
          end
        end
        if (ecc_err_valid[s]) begin
          ecc_log_valid_reg[s] <= 1'b1;
          ecc_bank_reg[s]      <= ecc_err_bank[s*ECC_BANK_W+:ECC_BANK_W];
          ecc_row_reg[s]       <= ecc_err_row[s*ECC_ROW_W+:ECC_ROW_W];
        end else if (ecc_write && ecc_log_word && (ecc_slice == s[2:0]) && s_apb_pwdata[31]) begin
          ecc_log_valid_reg[s] <= 1'b0;
        end
      end
    end
  end

  // Read data
  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    if (hit_id) begin
      read_data = ID_VALUE;
    end
    if (hit_cos) begin
      read_data[WAYS-1:0] = cos_mask_reg[cos_index];
    end
    if (hit_io_mask) begin
      read_data[WAYS-1:0] = io_mask_reg;
    end
    if (hit_repl_mode) begin
      read_data[1:0] = repl_mode_reg;
    end
    if (hit_irq_status) begin
      read_data[IRQ_BITS-1:0] = irq_status_reg;
    end
    if (hit_irq_enable) begin
      read_data[IRQ_BITS-1:0] = irq_enable_reg;
    end
    if (hit_maint_ctrl) begin
      read_data[MAINT_CTRL_FLUSH] = maint_flush_reg;
      read_data[MAINT_CTRL_RANGE] = maint_range_reg;
    end
    if (hit_maint_status) begin
      read_data[2:0] = {maint_wr_err_reg, maint_done_reg, maint_busy_reg};
    end
    if (hit_maint_sets) begin
      read_data = {maint_last_set_reg, maint_first_set_reg};
    end
    if (hit_maint_ways) begin
      read_data = {maint_filter_ways_reg, maint_llc_ways_reg};
    end
    if (hit_maint_start_lo) begin
      read_data = maint_first_line_reg[31:0];
    end
    if (hit_maint_start_hi) begin
      read_data[LINE_HI_W-1:0] = maint_first_line_reg[`HYL_LINE_W-1:32];
    end
    if (hit_maint_end_lo) begin
      read_data = maint_last_line_reg[31:0];
    end
    if (hit_maint_end_hi) begin
      read_data[LINE_HI_W-1:0] = maint_last_line_reg[`HYL_LINE_W-1:32];
    end
    if (hit_mem_wr_err) begin
      read_data[COUNT_W-1:0] = mem_wr_err_count_reg;
    end
    if (hit_evt) begin
      read_data = evt_count_reg[evt_index];
    end
    if (hit_ecc && !ecc_log_word) begin
      read_data = {ecc_uncorrected_reg[ecc_slice], ecc_corrected_reg[ecc_slice]};
    end
    if (hit_ecc && ecc_log_word) begin
      read_data = {
        ecc_log_valid_reg[ecc_slice], 13'd0, ecc_bank_reg[ecc_slice], 3'd0, ecc_row_reg[ecc_slice]
      };
    end
  end

  assign s_apb_prdata  = (access && !s_apb_pwrite) ? read_data : 32'd0;
  assign s_apb_pready  = !rst;
  assign s_apb_pslverr = access && refuse;

endmodule
