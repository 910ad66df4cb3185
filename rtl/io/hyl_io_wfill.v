`include "hyl_defs.vh"

// Write data intake. The W walker follows the address of every beat of the
// burst at the head of the AW queue, starts a line operation on a free slot
// where the burst enters a line, and gathers the strobed bytes of one half
// line in the accumulator. Each half line is written to its slot's SRAM row
// once the burst leaves it, so narrow beats never need a read-modify-write.
module hyl_io_wfill #(
    parameter SLOT_W  = 4,
    parameter BURST_W = 4
) (
    input wire clk,
    input wire rst,
    input wire link_up,

    // AXI4 write address and data
    input  wire                        s_io_awvalid,
    output wire                        s_io_awready,
    input  wire [    `HYL_IO_ID_W-1:0] s_io_awid,
    input  wire [       `HYL_PA_W-1:0] s_io_awaddr,
    input  wire [                 7:0] s_io_awlen,
    input  wire [                 2:0] s_io_awsize,
    input  wire [                 1:0] s_io_awburst,
    input  wire                        s_io_wvalid,
    output wire                        s_io_wready,
    input  wire [  `HYL_IO_DATA_W-1:0] s_io_wdata,
    input  wire [`HYL_IO_DATA_W/8-1:0] s_io_wstrb,

    // Burst entries
    input  wire                    burst_free_valid,
    input  wire [     BURST_W-1:0] burst_free_index,
    output wire                    burst_alloc_valid,
    output wire [`HYL_IO_ID_W-1:0] burst_alloc_id,
    output wire                    burst_alloc_err,
    output wire                    burst_data_done,
    output wire [     BURST_W-1:0] burst_data_done_index,

    // Line operations
    input  wire                    slot_free_valid,
    input  wire [      SLOT_W-1:0] slot_free_index,
    output wire                    slot_alloc_valid,
    output wire [ `HYL_LINE_W-1:0] slot_alloc_line,
    output wire [     BURST_W-1:0] slot_alloc_burst,
    output wire [`HYL_IO_ID_W-1:0] slot_alloc_id,

    // Half-line rows into the slot SRAM
    input  wire                        port_busy,
    output wire                        row_write_valid,
    output wire [            SLOT_W:0] row_write_index,
    output wire [     `HYL_BEAT_W-1:0] row_write_data,
    output wire [`HYL_IO_DATA_W/8-1:0] row_write_strb,
    output wire                        row_write_run_end
);

  localparam BYTES = `HYL_IO_DATA_W / 8;
  localparam AW_W = `HYL_IO_ID_W + `HYL_PA_W + 8 + 3 + 2;
  localparam PAGE_W = `HYL_PA_W - 12;

  integer            k;

  // ---------------------------------------------------------------------------
  // Address queue

  wire               aw_in_ready;
  wire               aw_head_valid;
  wire    [AW_W-1:0] aw_head;
  wire               aw_pop;
  wire    [     1:0] aw_count;

  assign s_io_awready = link_up && aw_in_ready && !rst;

  hyl_fifo #(
      .DEPTH(2),
      .WIDTH(AW_W)
  ) u_aw_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_io_awvalid && s_io_awready),
      .s_ready(aw_in_ready),
      .s_data ({s_io_awid, s_io_awaddr, s_io_awlen, s_io_awsize, s_io_awburst}),
      .m_valid(aw_head_valid),
      .m_ready(aw_pop),
      .m_data (aw_head),
      .count  (aw_count)
  );

  wire [`HYL_IO_ID_W-1:0] aw_id = aw_head[AW_W-1-:`HYL_IO_ID_W];
  wire [   `HYL_PA_W-1:0] aw_addr = aw_head[13+:`HYL_PA_W];
  wire [             7:0] aw_len = aw_head[5+:8];
  wire [             2:0] aw_size = aw_head[2+:3];
  wire [             1:0] aw_burst = aw_head[0+:2];
  wire                    aw_err;
  wire [            11:0] aw_mask;

  hyl_io_burst_decode u_aw_decode (
      .len      (aw_len),
      .size     (aw_size),
      .burst    (aw_burst),
      .addr     (aw_addr[11:0]),
      .err      (aw_err),
      .step_mask(aw_mask)
  );

  // ---------------------------------------------------------------------------
  // W walker

  reg walk_valid_reg;
  reg [11:0] walk_addr_reg;
  reg [PAGE_W-1:0] walk_page_reg;
  reg [2:0] walk_size_reg;
  reg [11:0] walk_mask_reg;
  reg [7:0] walk_left_reg;
  reg walk_err_reg;
  reg [BURST_W-1:0] walk_burst_reg;
  reg [`HYL_IO_ID_W-1:0] walk_id_reg;
  wire [11:0] walk_next_addr;

  // Line operation being filled
  reg run_open_reg;
  reg [SLOT_W-1:0] run_slot_reg;
  reg run_first_half_reg;

  // Half line being gathered
  reg gather_valid_reg;
  reg gather_flush_reg;
  reg gather_run_end_reg;
  reg [SLOT_W:0] gather_row_reg;
  reg [`HYL_BEAT_W-1:0] gather_data_reg;
  reg [BYTES-1:0] gather_strb_reg;

  wire gather_ok = !(gather_valid_reg && gather_flush_reg && port_busy);
  wire gather_continue = gather_valid_reg && !gather_flush_reg;
  wire flush_now = gather_valid_reg && gather_flush_reg && !port_busy;

  wire new_run = !walk_err_reg && !run_open_reg;
  wire beat_ok = walk_err_reg || ((run_open_reg || slot_free_valid) && gather_ok);
  wire w_take = s_io_wvalid && s_io_wready;
  wire walk_last = (walk_left_reg == 8'd0);
  wire walk_load = (!walk_valid_reg || (w_take && walk_last)) && aw_head_valid && burst_free_valid;

  wire first_half = new_run ? walk_addr_reg[5] : run_first_half_reg;
  wire [SLOT_W-1:0] beat_slot = new_run ? slot_free_index : run_slot_reg;
  wire chunk_end = walk_last || (walk_next_addr[11:5] != walk_addr_reg[11:5]);

  // A wrapping burst that comes back to the half where the operation began
  // starts a new one, so each half of a slot is gathered in one visit.
  wire run_end = walk_last || (walk_next_addr[11:6] != walk_addr_reg[11:6]) ||
      ((walk_next_addr[5] != walk_addr_reg[5]) && (walk_next_addr[5] == first_half));

  assign s_io_wready = link_up && !rst && walk_valid_reg && beat_ok;
  assign aw_pop = walk_load;

  hyl_io_addr_next u_walk_next (
      .size     (walk_size_reg),
      .step_mask(walk_mask_reg),
      .addr     (walk_addr_reg),
      .next_addr(walk_next_addr)
  );

  always @(posedge clk) begin
    if (rst) begin
      walk_valid_reg <= 1'b0;
      run_open_reg   <= 1'b0;
    end else begin
      if (walk_load) begin
        walk_valid_reg <= 1'b1;
      end else if (w_take && walk_last) begin
        walk_valid_reg <= 1'b0;
      end
      if (w_take && !walk_err_reg) begin
        run_open_reg <= !run_end;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_addr_reg  <= aw_addr[11:0];
      walk_page_reg  <= aw_addr[`HYL_PA_W-1:12];
      walk_size_reg  <= aw_size;
      walk_mask_reg  <= aw_mask;
      walk_left_reg  <= aw_len;
      walk_err_reg   <= aw_err;
      walk_burst_reg <= burst_free_index;
      walk_id_reg    <= aw_id;
    end else if (w_take) begin
      walk_addr_reg <= walk_next_addr;
      walk_left_reg <= walk_left_reg - 1'b1;
    end
    if (w_take && new_run) begin
      run_slot_reg       <= slot_free_index;
      run_first_half_reg <= walk_addr_reg[5];
    end
  end

  assign burst_alloc_valid     = walk_load;
  assign burst_alloc_id        = aw_id;
  assign burst_alloc_err       = aw_err;
  assign burst_data_done       = w_take && walk_last;
  assign burst_data_done_index = walk_burst_reg;

  assign slot_alloc_valid      = w_take && new_run;
  assign slot_alloc_line       = {walk_page_reg, walk_addr_reg[11:6]};
  assign slot_alloc_burst      = walk_burst_reg;
  assign slot_alloc_id         = walk_id_reg;

  // ---------------------------------------------------------------------------
  // Byte lanes of the beat. Strobes outside them are dropped.

  wire [4:0] lane_low = walk_addr_reg[4:0];
  wire [4:0] lane_high = walk_addr_reg[4:0] | ((5'd1 << walk_size_reg) - 5'd1);
  reg [BYTES-1:0] lanes;

  always @(*) begin
    for (k = 0; k < BYTES; k = k + 1) begin
      lanes[k] = (k >= lane_low) && (k <= lane_high);
    end
  end

  wire [BYTES-1:0] beat_strb = s_io_wstrb & lanes;

  // ---------------------------------------------------------------------------
  // Accumulator

  always @(posedge clk) begin
    if (rst) begin
      gather_valid_reg <= 1'b0;
    end else if (w_take && !walk_err_reg) begin
      gather_valid_reg <= 1'b1;
    end else if (flush_now) begin
      gather_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_take && !walk_err_reg) begin
      for (k = 0; k < BYTES; k = k + 1) begin
        if (beat_strb[k]) begin
          gather_data_reg[k*8+:8] <= s_io_wdata[k*8+:8];
        end
      end
      gather_strb_reg    <= (gather_continue ? gather_strb_reg : {BYTES{1'b0}}) | beat_strb;
      gather_row_reg     <= {beat_slot, walk_addr_reg[5]};
      gather_flush_reg   <= chunk_end;
      gather_run_end_reg <= run_end;
    end
  end

  assign row_write_valid   = flush_now;
  assign row_write_index   = gather_row_reg;
  assign row_write_data    = gather_data_reg;
  assign row_write_strb    = gather_strb_reg;
  assign row_write_run_end = gather_run_end_reg;

  wire unused_ok = &{1'b0, aw_count};

endmodule
