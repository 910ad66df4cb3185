`include "hyl_defs.vh"

// Line lists and wait queue sizes of the tracker. A new request is matched
// against the tail of every line list on arrival and an eviction at its first
// pass, and a tail that retires in that cycle counts as gone. The writeback
// buffer and snoop queue sizes are counters, and the size of a set's queue is
// counted in decide for the pass that may park in the next cycle.
module hyl_tracker_lists #(
    parameter SET_W   = `HYL_SET_W,
    parameter NUM_ALL = `HYL_ENTRIES + `HYL_NUM_CORES
) (
    input wire clk,
    input wire rst,

    // Entry state
    input wire [            NUM_ALL-1:0] ent_tail,
    input wire [`HYL_LINE_W*NUM_ALL-1:0] ent_line,
    input wire [            NUM_ALL-1:0] ent_set_counted,
    input wire [            NUM_ALL-1:0] ent_front_out,
    input wire [            NUM_ALL-1:0] retire_hot,

    // Join at the first pass
    input  wire                   s1_first,
    input  wire [  `HYL_ID_W-1:0] s1_id,
    input  wire [`HYL_LINE_W-1:0] s1_line,
    output wire [    NUM_ALL-1:0] tail_match,
    output wire [  `HYL_ID_W-1:0] tail_id,
    output wire                   tail_found,
    output wire                   tail_retires,

    // Join on arrival
    input  wire [`HYL_LINE_W-1:0] fabric_line,
    input  wire [`HYL_LINE_W-1:0] walker_line,
    input  wire                   maint_alloc,
    input  wire                   entry_alloc,
    output wire [    NUM_ALL-1:0] arrival_match,
    output wire                   arrival_behind_s1,
    output wire [  `HYL_ID_W-1:0] arrival_pred,
    output wire                   arrival_head,
    output wire                   arrival_untail,

    // Queue sizes
    input  wire [     SET_W-1:0] d_set,
    input  wire                  wb_join,
    input  wire                  wb_leave,
    input  wire                  snpq_join,
    input  wire                  snpq_leave,
    output wire [`HYL_POS_W-1:0] wb_count,
    output wire [`HYL_POS_W-1:0] snpq_count,
    output wire [`HYL_POS_W-1:0] set_count,
    output wire                  set_front_out
);

  integer i;

  function [`HYL_ID_W-1:0] index_of;
    input [NUM_ALL-1:0] hot;
    integer k;
    begin
      index_of = {`HYL_ID_W{1'b0}};
      for (k = 0; k < NUM_ALL; k = k + 1) begin
        if (hot[k]) begin
          index_of = index_of | k[`HYL_ID_W-1:0];
        end
      end
    end
  endfunction

  // Tail compare in S1. A list has one tail, so the match is one-hot.
  reg [NUM_ALL-1:0] tail_hit;
  always @(*) begin
    for (i = 0; i < NUM_ALL; i = i + 1) begin
      tail_hit[i] = ent_tail[i] && (ent_line[i*`HYL_LINE_W+:`HYL_LINE_W] == s1_line) &&
          (s1_id != i[`HYL_ID_W-1:0]);
    end
  end
  assign tail_match = tail_hit;
  assign tail_id = index_of(tail_hit);
  assign tail_found = |tail_hit;
  assign tail_retires = |(tail_hit & retire_hot);

  // The fabric's line and the walker's are both compared, and the
  // allocation picks a result, to keep the compare off the allocation
  reg [NUM_ALL-1:0] fabric_match;
  reg [NUM_ALL-1:0] walker_match;
  always @(*) begin
    for (i = 0; i < NUM_ALL; i = i + 1) begin
      fabric_match[i] = ent_tail[i] && (ent_line[i*`HYL_LINE_W+:`HYL_LINE_W] == fabric_line);
      walker_match[i] = ent_tail[i] && (ent_line[i*`HYL_LINE_W+:`HYL_LINE_W] == walker_line);
    end
  end
  wire fabric_behind_s1 = s1_first && (s1_line == fabric_line);
  wire walker_behind_s1 = s1_first && (s1_line == walker_line);
  wire fabric_tail_retires = |(fabric_match & retire_hot);
  wire walker_tail_retires = |(walker_match & retire_hot);

  assign arrival_match = maint_alloc ? walker_match : fabric_match;
  assign arrival_behind_s1 = maint_alloc ? walker_behind_s1 : fabric_behind_s1;
  wire arrival_found = maint_alloc ? (|walker_match) : (|fabric_match);
  wire arrival_tail_retires = maint_alloc ? walker_tail_retires : fabric_tail_retires;
  wire [`HYL_ID_W-1:0] arrival_tail = index_of(arrival_match);
  assign arrival_pred = arrival_behind_s1 ? s1_id : arrival_tail;
  assign arrival_head = !arrival_behind_s1 && (!arrival_found || arrival_tail_retires);
  assign arrival_untail = entry_alloc && !arrival_behind_s1 && arrival_found &&
      !arrival_tail_retires;

  // Set waiters on the decide stage's set, and whether its front entry waits
  // outside the set's queue
  reg [`HYL_POS_W-1:0] set_count_live;
  reg front_out_live;
  always @(*) begin
    set_count_live = {`HYL_POS_W{1'b0}};
    front_out_live = 1'b0;
    for (i = 0; i < NUM_ALL; i = i + 1) begin
      if (ent_line[i*`HYL_LINE_W+:SET_W] == d_set) begin
        if (ent_set_counted[i]) begin
          set_count_live = set_count_live + 1'b1;
        end
        if (ent_front_out[i]) begin
          front_out_live = 1'b1;
        end
      end
    end
  end
  assign set_front_out = front_out_live;

  reg [`HYL_POS_W-1:0] wb_count_reg;
  reg [`HYL_POS_W-1:0] snpq_count_reg;
  reg [`HYL_POS_W-1:0] set_count_reg;
  always @(posedge clk) begin
    if (rst) begin
      wb_count_reg   <= {`HYL_POS_W{1'b0}};
      snpq_count_reg <= {`HYL_POS_W{1'b0}};
      set_count_reg  <= {`HYL_POS_W{1'b0}};
    end else begin
      wb_count_reg   <= wb_count_reg + {{(`HYL_POS_W - 1) {1'b0}}, wb_join} -
          {{(`HYL_POS_W - 1) {1'b0}}, wb_leave};
      snpq_count_reg <= snpq_count_reg + {{(`HYL_POS_W - 1) {1'b0}}, snpq_join} -
          {{(`HYL_POS_W - 1) {1'b0}}, snpq_leave};
      set_count_reg <= set_count_live;
    end
  end

  assign wb_count   = wb_count_reg;
  assign snpq_count = snpq_count_reg;
  assign set_count  = set_count_reg;

endmodule
