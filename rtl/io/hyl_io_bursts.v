`include "hyl_defs.vh"

// Write bursts from the start of their data to their B response. An entry
// counts the line operations of its burst that are still open and becomes
// done once its last beat is in and the count is back to zero. B goes out for
// a done burst that is the oldest of its ID, so B leaves in order per ID.
module hyl_io_bursts #(
    parameter BURSTS  = 16,
    parameter BURST_W = 4
) (
    input wire clk,
    input wire rst,

    // Allocation at the start of a burst
    output wire                    free_valid,
    output wire [     BURST_W-1:0] free_index,
    input  wire                    alloc_valid,
    input  wire [`HYL_IO_ID_W-1:0] alloc_id,
    input  wire                    alloc_err,

    // Progress
    input wire               op_alloc_valid,
    input wire [BURST_W-1:0] op_alloc_index,
    input wire               data_done_valid,
    input wire [BURST_W-1:0] data_done_index,
    input wire               op_done_valid,
    input wire [BURST_W-1:0] op_done_index,
    input wire               op_done_err,

    // AXI4 write response
    output wire                    s_io_bvalid,
    input  wire                    s_io_bready,
    output wire [`HYL_IO_ID_W-1:0] s_io_bid,
    output wire [             1:0] s_io_bresp
);

  localparam COUNT_W = BURST_W + 1;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  integer i;

  wire [BURSTS-1:0] in_list;
  wire [BURSTS-1:0] head;
  wire [BURSTS*`HYL_IO_ID_W-1:0] ids;

  reg [COUNT_W-1:0] count_reg[0:BURSTS-1];
  reg [BURSTS-1:0] data_done_reg;
  reg [BURSTS-1:0] err_reg;
  reg [BURSTS-1:0] done;

  reg b_valid_reg;
  reg [BURST_W-1:0] b_entry_reg;
  reg [`HYL_IO_ID_W-1:0] b_id_reg;
  reg b_err_reg;

  reg [BURST_W-1:0] first_free;
  reg [BURST_W-1:0] b_pick;
  reg [BURSTS-1:0] b_sending;

  wire b_take = b_valid_reg && s_io_bready;
  wire [BURSTS-1:0] release_mask = b_take ? ({{(BURSTS - 1) {1'b0}}, 1'b1} << b_entry_reg) :
      {BURSTS{1'b0}};

  // Free entry
  always @(*) begin
    first_free = {BURST_W{1'b0}};
    for (i = BURSTS - 1; i >= 0; i = i - 1) begin
      if (!in_list[i]) begin
        first_free = i[BURST_W-1:0];
      end
    end
  end

  assign free_valid = !(&in_list);
  assign free_index = first_free;

  hyl_io_order #(
      .ENTRIES(BURSTS),
      .INDEX_W(BURST_W),
      .ID_W   (`HYL_IO_ID_W)
  ) u_order (
      .clk         (clk),
      .rst         (rst),
      .alloc_valid (alloc_valid),
      .alloc_index (first_free),
      .alloc_id    (alloc_id),
      .release_mask(release_mask),
      .in_list     (in_list),
      .head        (head),
      .ids         (ids)
  );

  // Open line operations per burst
  // One operation can start and another finish in the same cycle
  wire [BURSTS-1:0] op_start = op_alloc_valid ?
      ({{(BURSTS - 1) {1'b0}}, 1'b1} << op_alloc_index) : {BURSTS{1'b0}};
  wire [BURSTS-1:0] op_end = op_done_valid ?
      ({{(BURSTS - 1) {1'b0}}, 1'b1} << op_done_index) : {BURSTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      data_done_reg <= {BURSTS{1'b0}};
      err_reg       <= {BURSTS{1'b0}};
      for (i = 0; i < BURSTS; i = i + 1) begin
        count_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (alloc_valid && (first_free == i[BURST_W-1:0])) begin
          data_done_reg[i] <= 1'b0;
          err_reg[i]       <= alloc_err;
          count_reg[i]     <= {COUNT_W{1'b0}};
        end else begin
          if (data_done_valid && (data_done_index == i[BURST_W-1:0])) begin
            data_done_reg[i] <= 1'b1;
          end
          if (op_end[i] && op_done_err) begin
            err_reg[i] <= 1'b1;
          end
          if (op_start[i] && !op_end[i]) begin
            count_reg[i] <= count_reg[i] + 1'b1;
          end else if (op_end[i] && !op_start[i]) begin
            count_reg[i] <= count_reg[i] - 1'b1;
          end
        end
      end
    end
  end

  // B for done bursts at the head of their ID
  wire [BURSTS-1:0] b_ready_mask;
  wire [BURSTS-1:0] b_grant;
  wire b_go = (!b_valid_reg || s_io_bready) && (|b_ready_mask);

  always @(*) begin
    b_sending = b_valid_reg ? ({{(BURSTS - 1) {1'b0}}, 1'b1} << b_entry_reg) : {BURSTS{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      done[i] = in_list[i] && data_done_reg[i] && (count_reg[i] == {COUNT_W{1'b0}});
    end
  end

  assign b_ready_mask = done & head & ~b_sending;

  hyl_rr_arb #(
      .N(BURSTS)
  ) u_b_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (b_ready_mask),
      .advance(b_go),
      .grant  (b_grant)
  );

  always @(*) begin
    b_pick = {BURST_W{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      if (b_grant[i]) begin
        b_pick = b_pick | i[BURST_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else if (b_go) begin
      b_valid_reg <= 1'b1;
    end else if (s_io_bready) begin
      b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b_go) begin
      b_entry_reg <= b_pick;
      b_id_reg    <= ids[b_pick*`HYL_IO_ID_W+:`HYL_IO_ID_W];
      b_err_reg   <= err_reg[b_pick];
    end
  end

  assign s_io_bvalid = b_valid_reg && !rst;
  assign s_io_bid    = b_id_reg;
  assign s_io_bresp  = b_err_reg ? RESP_SLVERR : RESP_OKAY;

endmodule
