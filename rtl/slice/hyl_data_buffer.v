`include "hyl_defs.vh"

// Line buffers of the slice, 48 slots in a beat-0 half and a beat-1 half.
// Each half is a 1R1W register file with its own write and read arbitration,
// and the data array owns fixed slots on both. Memory transfers take both
// halves in one cycle. A poison flag per slot follows the data's error state.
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
  localparam HALVES = 2;
  localparam DATA_W = `HYL_BEAT_W;

  // Write grants
  wire [HALVES-1:0] arr_wr_half = {arr_wr_valid && arr_wr_beat, arr_wr_valid && !arr_wr_beat};
  wire [HALVES-1:0] core_wr_half = {core_wr_beat, !core_wr_beat};

  assign mem_wr_ready = !arr_wr_valid;

  wire mem_wr_grant = mem_wr_valid && mem_wr_ready;

  assign core_wr_ready = !mem_wr_grant && !(|(arr_wr_half & core_wr_half));

  wire core_wr_grant = core_wr_valid && core_wr_ready;

  // Read grants
  wire [HALVES-1:0] arr_rd_half = {arr_rd_valid && arr_rd_beat, arr_rd_valid && !arr_rd_beat};
  wire [HALVES-1:0] out_rd_half = {out_rd_beat, !out_rd_beat};

  assign out_rd_ready = !(|(arr_rd_half & out_rd_half));

  wire out_rd_grant = out_rd_valid && out_rd_ready;
  wire [HALVES-1:0] out_rd_use = out_rd_grant ? out_rd_half : {HALVES{1'b0}};

  assign mw_rd_ready = !(|arr_rd_half) && !(|out_rd_use);

  wire mw_rd_grant = mw_rd_valid && mw_rd_ready;

  // Halves
  wire [HALVES*DATA_W-1:0] half_rdata;

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      wire core_here = core_wr_grant && core_wr_half[half];
      wire write_enable = arr_wr_half[half] || mem_wr_grant || core_here;
      wire [`HYL_SLOT_W-1:0] write_slot = arr_wr_half[half] ? arr_wr_slot :
          mem_wr_grant ? mem_wr_slot : core_wr_slot;
      wire [DATA_W-1:0] write_data = arr_wr_half[half] ? arr_wr_data :
          mem_wr_grant ? mem_wr_data[half*DATA_W+:DATA_W] : core_wr_data;

      wire read_enable = arr_rd_half[half] || out_rd_use[half] || mw_rd_grant;
      wire [`HYL_SLOT_W-1:0] read_slot = arr_rd_half[half] ? arr_rd_slot :
          out_rd_use[half] ? out_rd_slot : mw_rd_slot;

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
    end
  endgenerate

  // Poison flags. A line is assembled from beat 0 and then beat 1 of one
  // array read, so beat 0 sets the flag and beat 1 can only add to it. The
  // update works on the whole slot number space so that no index runs past
  // the flags.
  localparam SLOT_SPACE = 1 << `HYL_SLOT_W;

  reg  [     SLOTS-1:0] poison_reg;
  reg  [     SLOTS-1:0] poison_next;
  reg  [SLOT_SPACE-1:0] poison_work;

  wire [SLOT_SPACE-1:0] poison_space = {{(SLOT_SPACE - SLOTS) {1'b0}}, poison_reg};

  always @(*) begin
    poison_work = poison_space;
    if (core_wr_grant) begin
      poison_work[core_wr_slot] = 1'b0;
    end
    if (mem_wr_grant) begin
      poison_work[mem_wr_slot] = mem_wr_err;
    end
    if (arr_wr_valid) begin
      poison_work[arr_wr_slot] = arr_wr_err || (arr_wr_beat && poison_work[arr_wr_slot]);
    end
    poison_next = poison_work[SLOTS-1:0];
  end

  always @(posedge clk) begin
    if (rst) begin
      poison_reg <= {SLOTS{1'b0}};
    end else begin
      poison_reg <= poison_next;
    end
  end

  // Read returns
  reg arr_rd_beat_reg;
  reg out_rd_valid_reg;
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
    if (out_rd_grant) begin
      out_rd_beat_reg <= out_rd_beat;
      out_rd_err_reg  <= poison_space[out_rd_slot];
    end
  end

  wire [DATA_W-1:0] half0_rdata = half_rdata[0+:DATA_W];
  wire [DATA_W-1:0] half1_rdata = half_rdata[DATA_W+:DATA_W];

  assign arr_rd_data       = arr_rd_beat_reg ? half1_rdata : half0_rdata;
  assign out_rd_data_valid = out_rd_valid_reg;
  assign out_rd_data       = out_rd_beat_reg ? half1_rdata : half0_rdata;
  assign out_rd_err        = out_rd_err_reg;
  assign mw_rd_data_valid  = mw_rd_valid_reg;
  assign mw_rd_data        = half_rdata;

endmodule
