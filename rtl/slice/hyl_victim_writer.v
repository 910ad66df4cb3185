`include "hyl_defs.vh"

// Writes the dirty LLC victim of a non-inclusive WriteBack allocation to
// memory, one victim at a time, because a writeback slot has no writeback
// buffer entry of its own. The slot's next pass reads the victim into our
// entry's buffer slot in place of its own write, and we send the line once the
// read is done. The victim way stays locked until the send, so it is never
// overwritten while memory holds older data.
module hyl_victim_writer #(
    parameter SET_W = `HYL_SET_W
) (
    input wire clk,
    input wire rst,

    // Claim from a slot's write stage, with a free writeback buffer entry
    input  wire                   claim_valid,
    input  wire [`HYL_CORE_W-1:0] claim_slot,
    input  wire [      SET_W-1:0] claim_set,
    input  wire [ `HYL_WAY_W-1:0] claim_way,
    input  wire                   wb_ready,
    input  wire [  `HYL_WB_W-1:0] wb_index,
    output wire                   claim_take,

    // The slot's read pass at decide, with the victim's tag
    input wire                         read_valid,
    input wire [`HYL_LINE_W-SET_W-4:0] read_tag,

    // Data array read done, and a send slot the tracker leaves free
    input wire                   done_valid,
    input wire [`HYL_SLOT_W-1:0] done_slot,
    input wire                   send_free,

    output wire                         claimed,
    output wire                         busy,
    output wire [      `HYL_CORE_W-1:0] slot,
    output wire [            SET_W-1:0] set,
    output wire [       `HYL_WAY_W-1:0] way,
    output wire [        `HYL_WB_W-1:0] index,
    output wire [`HYL_LINE_W-SET_W-4:0] tag,
    output wire                         send_valid
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_CLAIMED = 2'd1;
  localparam [1:0] STATE_READING = 2'd2;
  localparam [1:0] STATE_SENDING = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [`HYL_CORE_W-1:0] slot_reg;
  reg [SET_W-1:0] set_reg;
  reg [`HYL_WAY_W-1:0] way_reg;
  reg [`HYL_WB_W-1:0] index_reg;
  reg [`HYL_LINE_W-SET_W-4:0] tag_reg;

  wire [`HYL_SLOT_W-1:0] buffer_slot = `HYL_SLOT_WB_OUT +
      {{(`HYL_SLOT_W - `HYL_WB_W) {1'b0}}, index_reg};

  assign claim_take = claim_valid && (state_reg == STATE_IDLE) && wb_ready;
  assign send_valid = (state_reg == STATE_SENDING) && send_free;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (claim_take) begin
          state_next = STATE_CLAIMED;
        end
      end
      STATE_CLAIMED: begin
        if (read_valid) begin
          state_next = STATE_READING;
        end
      end
      STATE_READING: begin
        if (done_valid && (done_slot == buffer_slot)) begin
          state_next = STATE_SENDING;
        end
      end
      default: begin
        if (send_valid) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (claim_take) begin
      slot_reg  <= claim_slot;
      set_reg   <= claim_set;
      way_reg   <= claim_way;
      index_reg <= wb_index;
    end
    if ((state_reg == STATE_CLAIMED) && read_valid) begin
      tag_reg <= read_tag;
    end
  end

  assign claimed = state_reg == STATE_CLAIMED;
  assign busy    = state_reg != STATE_IDLE;
  assign slot    = slot_reg;
  assign set     = set_reg;
  assign way     = way_reg;
  assign index   = index_reg;
  assign tag     = tag_reg;

endmodule
