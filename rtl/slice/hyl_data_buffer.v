`include "hyl_defs.vh"

// Line buffers of the slice, 48 slots in a beat-0 half and a beat-1 half.
// Each half is a 1R1W register file with its own write and read arbitration,
// and the data array owns fixed slots on both. Memory traffic has ports of
// its own, so it is never refused. Memory read data goes to a pair of fill
// halves for the 32 entry slots, and a flag per entry slot tells readers
// which pair holds the line. Writes to the writeback slots are copied into a
// pair of writeback halves, which memory writes read. A poison flag per slot
// follows the data's error state. A memory write reaches its flags one cycle
// after its data, from a register, and reads in that cycle see it forwarded.
module hyl_data_buffer (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       arr_wr_valid,
    input  wire                       arr_wr_beat,
    input  wire [    `HYL_SLOT_W-1:0] arr_wr_slot,
    input  wire [    `HYL_BEAT_W-1:0] arr_wr_data,
    input  wire                       arr_wr_err,
    input  wire                       mem_wr_valid,
    output wire                       mem_wr_ready,
    input  wire [    `HYL_SLOT_W-1:0] mem_wr_slot,
    input  wire [`HYL_MEM_DATA_W-1:0] mem_wr_data,
    input  wire                       mem_wr_err,
    output wire                       mem_done_valid,
    output wire [   `HYL_ENTRY_W-1:0] mem_done_slot,
    output wire                       mem_done_err,
    input  wire                       core_wr_valid,
    output wire                       core_wr_ready,
    input  wire [    `HYL_SLOT_W-1:0] core_wr_slot,
    input  wire                       core_wr_beat,
    input  wire [    `HYL_BEAT_W-1:0] core_wr_data,
    input  wire                       arr_rd_valid,
    input  wire                       arr_rd_beat,
    input  wire [    `HYL_SLOT_W-1:0] arr_rd_slot,
    output wire [    `HYL_BEAT_W-1:0] arr_rd_data,
    input  wire                       out_rd_valid,
    output wire                       out_rd_ready,
    input  wire [    `HYL_SLOT_W-1:0] out_rd_slot,
    input  wire                       out_rd_beat,
    output wire                       out_rd_data_valid,
    output wire [    `HYL_BEAT_W-1:0] out_rd_data,
    output wire                       out_rd_err,
    input  wire                       mw_rd_valid,
    output wire                       mw_rd_ready,
    input  wire [    `HYL_SLOT_W-1:0] mw_rd_slot,
    output wire                       mw_rd_data_valid,
    output wire [`HYL_MEM_DATA_W-1:0] mw_rd_data
);

  localparam SLOTS = `HYL_SLOTS;
  localparam FILL_SLOTS = `HYL_ENTRIES;
  localparam FILL_W = `HYL_ENTRY_W;
  localparam WB_SLOTS = `HYL_WB_ENTRIES;
  localparam WB_W = `HYL_WB_W;
  localparam [`HYL_SLOT_W-1:0] WB_FIRST = `HYL_SLOT_WB_OUT;
  localparam SLOT_SPACE = 1 << `HYL_SLOT_W;
  localparam HALVES = 2;
  localparam DATA_W = `HYL_BEAT_W;

  // Memory write as the flags see it, one cycle after the data, so that the
  // port's read ID flop reaches no slot decode. The memory handler and the
  // tracker take the same register as the read's completion.
  reg mem_flag_valid_reg;
  reg [FILL_W-1:0] mem_flag_slot_reg;
  reg mem_flag_err_reg;

  wire [`HYL_SLOT_W-1:0] mem_flag_slot = {{(`HYL_SLOT_W - FILL_W) {1'b0}}, mem_flag_slot_reg};
  wire unused_mem_wr_slot = &{1'b0, mem_wr_slot[`HYL_SLOT_W-1:FILL_W]};

  always @(posedge clk) begin
    if (rst) begin
      mem_flag_valid_reg <= 1'b0;
    end else begin
      mem_flag_valid_reg <= mem_wr_valid;
    end
  end

  always @(posedge clk) begin
    mem_flag_slot_reg <= mem_wr_slot[FILL_W-1:0];
    mem_flag_err_reg  <= mem_wr_err;
  end

  assign mem_done_valid = mem_flag_valid_reg;
  assign mem_done_slot  = mem_flag_slot_reg;
  assign mem_done_err   = mem_flag_err_reg;

  // Fill flags: set by a memory write of the slot, cleared by any other write
  reg  [FILL_SLOTS-1:0] fill_reg;
  reg  [FILL_SLOTS-1:0] fill_next;

  wire [SLOT_SPACE-1:0] fill_space = {{(SLOT_SPACE - FILL_SLOTS) {1'b0}}, fill_reg};

  // Write grants
  wire [    HALVES-1:0] arr_wr_half = {arr_wr_valid && arr_wr_beat, arr_wr_valid && !arr_wr_beat};
  wire [    HALVES-1:0] core_wr_half = {core_wr_beat, !core_wr_beat};

  assign mem_wr_ready = 1'b1;

  wire mem_wr_grant = mem_wr_valid;

  assign core_wr_ready = !(|(arr_wr_half & core_wr_half));

  wire core_wr_grant = core_wr_valid && core_wr_ready;

  // Read grants. The array and the output read from the pair that holds
  // their slot, and collide only on the same half of the same pair. A slot
  // whose memory write has not reached its flags yet is in the fill pair.
  wire arr_rd_late = mem_flag_valid_reg && arr_rd_slot == mem_flag_slot;
  wire out_rd_late = mem_flag_valid_reg && out_rd_slot == mem_flag_slot;
  wire arr_rd_fill = fill_space[arr_rd_slot] || arr_rd_late;
  wire out_rd_fill = fill_space[out_rd_slot] || out_rd_late;

  wire [HALVES-1:0] arr_rd_half = {arr_rd_valid && arr_rd_beat, arr_rd_valid && !arr_rd_beat};
  wire [HALVES-1:0] out_rd_half = {out_rd_beat, !out_rd_beat};

  assign out_rd_ready = !(|(arr_rd_half & out_rd_half)) || (arr_rd_fill != out_rd_fill);

  wire out_rd_grant = out_rd_valid && out_rd_ready;
  wire [HALVES-1:0] out_rd_use = out_rd_grant ? out_rd_half : {HALVES{1'b0}};

  wire [HALVES-1:0] arr_rd_main = arr_rd_fill ? {HALVES{1'b0}} : arr_rd_half;
  wire [HALVES-1:0] arr_rd_pair = arr_rd_fill ? arr_rd_half : {HALVES{1'b0}};
  wire [HALVES-1:0] out_rd_main = out_rd_fill ? {HALVES{1'b0}} : out_rd_use;
  wire [HALVES-1:0] out_rd_pair = out_rd_fill ? out_rd_use : {HALVES{1'b0}};

  assign mw_rd_ready = 1'b1;

  wire mw_rd_grant = mw_rd_valid;
  wire unused_mw_rd_slot = &{1'b0, mw_rd_slot[`HYL_SLOT_W-1:WB_W]};

  // Halves
  wire [HALVES*DATA_W-1:0] half_rdata;
  wire [HALVES*DATA_W-1:0] fill_rdata;
  wire [HALVES*DATA_W-1:0] wb_rdata;

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      wire core_here = core_wr_grant && core_wr_half[half];
      wire write_enable = arr_wr_half[half] || core_here;
      wire [`HYL_SLOT_W-1:0] write_slot = arr_wr_half[half] ? arr_wr_slot : core_wr_slot;
      wire [DATA_W-1:0] write_data = arr_wr_half[half] ? arr_wr_data : core_wr_data;

      wire read_enable = arr_rd_main[half] || out_rd_main[half];
      wire [`HYL_SLOT_W-1:0] read_slot = arr_rd_main[half] ? arr_rd_slot : out_rd_slot;

      hyl_sram_1r1w #(
          .DEPTH       (SLOTS),
          .WIDTH       (DATA_W),
          .ADDR_W      (`HYL_SLOT_W),
          .READ_LATENCY(1)
      ) u_ram (
          .clk  (clk),
          .we   (write_enable),
          .waddr(write_slot),
          .wdata(write_data),
          .re   (read_enable),
          .raddr(read_slot),
          .rdata(half_rdata[half*DATA_W+:DATA_W])
      );

      // Kept in macros although it is small, so that no line sits in flops.
      // It is read in every cycle, because a memory write's valid comes late,
      // after the handler's pending-write compare.
      wire wb_write_enable = write_enable &&
          write_slot[`HYL_SLOT_W-1:WB_W] == WB_FIRST[`HYL_SLOT_W-1:WB_W];

      hyl_sram_1r1w #(
          .DEPTH        (WB_SLOTS),
          .WIDTH        (DATA_W),
          .ADDR_W       (WB_W),
          .READ_LATENCY (1),
          .FLOP_MAX_BITS(0)
      ) u_wb_ram (
          .clk  (clk),
          .we   (wb_write_enable),
          .waddr(write_slot[WB_W-1:0]),
          .wdata(write_data),
          .re   (1'b1),
          .raddr(mw_rd_slot[WB_W-1:0]),
          .rdata(wb_rdata[half*DATA_W+:DATA_W])
      );

      wire fill_read_enable = arr_rd_pair[half] || out_rd_pair[half];
      wire [FILL_W-1:0] fill_read_slot = arr_rd_pair[half] ? arr_rd_slot[FILL_W-1:0] :
          out_rd_slot[FILL_W-1:0];

      hyl_sram_1r1w #(
          .DEPTH       (FILL_SLOTS),
          .WIDTH       (DATA_W),
          .ADDR_W      (FILL_W),
          .READ_LATENCY(1)
      ) u_fill_ram (
          .clk  (clk),
          .we   (mem_wr_grant),
          .waddr(mem_wr_slot[FILL_W-1:0]),
          .wdata(mem_wr_data[half*DATA_W+:DATA_W]),
          .re   (fill_read_enable),
          .raddr(fill_read_slot),
          .rdata(fill_rdata[half*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // Fill flag update
  genvar slot;
  generate
    for (slot = 0; slot < FILL_SLOTS; slot = slot + 1) begin : g_fill_flag
      localparam [`HYL_SLOT_W-1:0] SLOT_INDEX = slot;

      wire set_here = mem_flag_valid_reg && mem_flag_slot == SLOT_INDEX;
      wire clear_here = (core_wr_grant && core_wr_slot == SLOT_INDEX) ||
          (arr_wr_valid && arr_wr_slot == SLOT_INDEX);

      // A write in the cycle of the late set came after the memory data
      always @(*) begin
        fill_next[slot] = (set_here || fill_reg[slot]) && !clear_here;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      fill_reg <= {FILL_SLOTS{1'b0}};
    end else begin
      fill_reg <= fill_next;
    end
  end

  // Poison flags. A line is assembled from beat 0 and then beat 1 of one
  // array read, so beat 0 sets the flag and beat 1 can only add to it. Each
  // flag decodes its own writers, so the late core grant reaches a flag
  // through a few gates and never through a mux over all slots. The late
  // memory write is applied first, because the writes of its cycle are newer.
  reg  [     SLOTS-1:0] poison_reg;
  reg  [     SLOTS-1:0] poison_next;

  wire [SLOT_SPACE-1:0] poison_space = {{(SLOT_SPACE - SLOTS) {1'b0}}, poison_reg};

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_poison_flag
      localparam [`HYL_SLOT_W-1:0] SLOT_INDEX = slot;

      wire arr_here = arr_wr_valid && arr_wr_slot == SLOT_INDEX;
      wire mem_here = mem_flag_valid_reg && mem_flag_slot == SLOT_INDEX;
      wire core_here = core_wr_grant && core_wr_slot == SLOT_INDEX;
      wire after_mem = mem_here ? mem_flag_err_reg : poison_reg[slot];
      wire before_arr = !core_here && after_mem;

      always @(*) begin
        if (arr_here) begin
          poison_next[slot] = arr_wr_err || (arr_wr_beat && before_arr);
        end else begin
          poison_next[slot] = before_arr;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      poison_reg <= {SLOTS{1'b0}};
    end else begin
      poison_reg <= poison_next;
    end
  end

  // Read returns
  reg arr_rd_beat_reg;
  reg arr_rd_fill_reg;
  reg out_rd_valid_reg;
  reg out_rd_fill_reg;
  reg out_rd_beat_reg;
  reg out_rd_err_reg;
  reg mw_rd_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_rd_valid_reg <= 1'b0;
      mw_rd_valid_reg  <= 1'b0;
    end else begin
      out_rd_valid_reg <= out_rd_grant;
      mw_rd_valid_reg  <= mw_rd_grant;
    end
  end

  always @(posedge clk) begin
    arr_rd_beat_reg <= arr_rd_beat;
    arr_rd_fill_reg <= arr_rd_fill;
    if (out_rd_grant) begin
      out_rd_beat_reg <= out_rd_beat;
      out_rd_fill_reg <= out_rd_fill;
      out_rd_err_reg  <= out_rd_late ? mem_flag_err_reg : poison_space[out_rd_slot];
    end
  end

  wire [DATA_W-1:0] half0_rdata = half_rdata[0+:DATA_W];
  wire [DATA_W-1:0] half1_rdata = half_rdata[DATA_W+:DATA_W];
  wire [DATA_W-1:0] fill0_rdata = fill_rdata[0+:DATA_W];
  wire [DATA_W-1:0] fill1_rdata = fill_rdata[DATA_W+:DATA_W];

  wire [DATA_W-1:0] arr_main_rdata = arr_rd_beat_reg ? half1_rdata : half0_rdata;
  wire [DATA_W-1:0] arr_fill_rdata = arr_rd_beat_reg ? fill1_rdata : fill0_rdata;
  wire [DATA_W-1:0] out_main_rdata = out_rd_beat_reg ? half1_rdata : half0_rdata;
  wire [DATA_W-1:0] out_fill_rdata = out_rd_beat_reg ? fill1_rdata : fill0_rdata;

  assign arr_rd_data       = arr_rd_fill_reg ? arr_fill_rdata : arr_main_rdata;
  assign out_rd_data_valid = out_rd_valid_reg;
  assign out_rd_data       = out_rd_fill_reg ? out_fill_rdata : out_main_rdata;
  assign out_rd_err        = out_rd_err_reg;
  assign mw_rd_data_valid  = mw_rd_valid_reg;
  assign mw_rd_data        = wb_rdata;

endmodule
