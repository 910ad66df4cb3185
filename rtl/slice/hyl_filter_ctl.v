`include "hyl_defs.vh"

// Filter ways held by tracker entries in the non-inclusive build. Each entry
// keeps the way it took (hit, free or victim) and the step of its filter work
// from its first decision until it retires. A pass reads its own entry's state
// in the first SRAM cycle, and the ways that other entries hold in its set form
// the filter's lock mask, with the victims under back-invalidation apart.
module hyl_filter_ctl #(
    parameter SET_W = `HYL_SET_W,
    parameter WAYS  = `HYL_FILTER_WAYS,
    parameter WAY_W = 4
) (
    input wire clk,
    input wire rst,

    // Lines of the tracker entries, and the front entries that may take a
    // filter way
    input wire [`HYL_LINE_W*`HYL_ENTRIES-1:0] ent_line,
    input wire [            `HYL_ENTRIES-1:0] ent_front_filter,

    // Pass in the first SRAM cycle
    input  wire [`HYL_ID_W-1:0] s1_id,
    input  wire [    SET_W-1:0] s1_set,
    output wire [          1:0] s1_state,
    output wire [    WAY_W-1:0] s1_way,
    output reg  [     WAYS-1:0] s1_locked,
    output reg  [     WAYS-1:0] s1_evicting,
    output reg                  s1_front_filter,

    // Write stage
    input wire                    update_valid,
    input wire [`HYL_ENTRY_W-1:0] update_entry,
    input wire [             1:0] update_state,
    input wire [       WAY_W-1:0] update_way,

    // Retirement
    input  wire                 retire_valid,
    input  wire [`HYL_ID_W-1:0] retire_entry,
    output wire                 retire_owned
);

  localparam ENTRIES = `HYL_ENTRIES;

  reg [1:0] state_reg[0:ENTRIES-1];
  reg [WAY_W-1:0] way_reg[0:ENTRIES-1];

  integer ent;

  // State of the pass's own entry; writeback slots hold no filter way
  wire s1_is_entry = !s1_id[`HYL_ID_W-1];
  wire [`HYL_ENTRY_W-1:0] s1_entry = s1_id[`HYL_ENTRY_W-1:0];

  assign s1_state = s1_is_entry ? state_reg[s1_entry] : `HYL_SF_NONE;
  assign s1_way   = way_reg[s1_entry];

  always @(*) begin
    s1_locked       = {WAYS{1'b0}};
    s1_evicting     = {WAYS{1'b0}};
    s1_front_filter = 1'b0;
    for (ent = 0; ent < ENTRIES; ent = ent + 1) begin
      if ((ent_line[ent*`HYL_LINE_W+:SET_W] == s1_set) && (ent[`HYL_ID_W-1:0] != s1_id)) begin
        if (state_reg[ent] != `HYL_SF_NONE) begin
          s1_locked = s1_locked | ({{(WAYS - 1) {1'b0}}, 1'b1} << way_reg[ent]);
          if (state_reg[ent] == `HYL_SF_EVICT) begin
            s1_evicting = s1_evicting | ({{(WAYS - 1) {1'b0}}, 1'b1} << way_reg[ent]);
          end
        end else if (ent_front_filter[ent]) begin
          s1_front_filter = 1'b1;
        end
      end
    end
  end

  wire retire_here = retire_valid && !retire_entry[`HYL_ID_W-1];
  assign retire_owned = state_reg[retire_entry[`HYL_ENTRY_W-1:0]] != `HYL_SF_NONE;

  always @(posedge clk) begin
    for (ent = 0; ent < ENTRIES; ent = ent + 1) begin
      if (rst) begin
        state_reg[ent] <= `HYL_SF_NONE;
      end else if (retire_here && (retire_entry[`HYL_ENTRY_W-1:0] == ent[`HYL_ENTRY_W-1:0])) begin
        state_reg[ent] <= `HYL_SF_NONE;
      end else if (update_valid && (update_entry == ent[`HYL_ENTRY_W-1:0])) begin
        state_reg[ent] <= update_state;
      end
    end
  end

  always @(posedge clk) begin
    if (update_valid) begin
      way_reg[update_entry] <= update_way;
    end
  end

endmodule
