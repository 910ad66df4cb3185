`include "hyl_defs.vh"

// Writes the dirty LLC victim of a non-inclusive WriteBack allocation to
// memory, one victim at a time, through a writeback buffer entry that the
// tracker hands us at the slot's claim, or earlier when the slot waited for one
// (we then keep it for the slot until its next pass). The pass after the claim
// reads the victim into the entry's buffer slot in place of its own write, and
// we send the line once the read is done. The victim way stays locked until the
// send, so it is never overwritten while memory holds older data.
module hyl_victim_writer #(
    parameter SET_W = `HYL_SET_W
) (
    input wire clk,
    input wire rst,

    // Entry taken by a waiting slot, and the write stage of a slot's pass
    input wire                   reserve_valid,
    input wire [`HYL_CORE_W-1:0] reserve_slot,
    input wire [  `HYL_WB_W-1:0] wb_index,
    input wire                   claim_valid,
    input wire [`HYL_CORE_W-1:0] claim_slot,
    input wire [      SET_W-1:0] claim_set,
    input wire [ `HYL_WAY_W-1:0] claim_way,
    input wire                   drop_valid,

    // The slot's read pass at decide, with the victim's tag
    input wire                         read_valid,
    input wire [`HYL_LINE_W-SET_W-4:0] read_tag,

    // Data array read done, and a send slot the tracker leaves free
    input wire                   done_valid,
    input wire [`HYL_SLOT_W-1:0] done_slot,
    input wire                   send_free,

    output wire                         idle,
    output wire                         reserved,
    output wire                         claimed,
    output wire                         busy,
    output wire [      `HYL_CORE_W-1:0] slot,
    output wire [            SET_W-1:0] set,
    output wire [       `HYL_WAY_W-1:0] way,
    output wire [        `HYL_WB_W-1:0] index,
    output wire [`HYL_LINE_W-SET_W-4:0] tag,
    output wire                         send_valid
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_CLAIMED = 3'd1;
  localparam [2:0] STATE_READING = 3'd2;
  localparam [2:0] STATE_SENDING = 3'd3;
  localparam [2:0] STATE_RESERVED = 3'd4;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [`HYL_CORE_W-1:0] slot_reg;
  reg [SET_W-1:0] set_reg;
  reg [`HYL_WAY_W-1:0] way_reg;
  reg [`HYL_WB_W-1:0] index_reg;
  reg [`HYL_LINE_W-SET_W-4:0] tag_reg;

  wire [`HYL_SLOT_W-1:0] buffer_slot = `HYL_SLOT_WB_OUT +
      {{(`HYL_SLOT_W - `HYL_WB_W) {1'b0}}, index_reg};

  assign send_valid = (state_reg == STATE_SENDING) && send_free;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (claim_valid) begin
          state_next = STATE_CLAIMED;
        end else if (reserve_valid) begin
          state_next = STATE_RESERVED;
        end
      end
      STATE_RESERVED: begin
        if (claim_valid) begin
          state_next = STATE_CLAIMED;
        end else if (drop_valid) begin
          state_next = STATE_IDLE;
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
      STATE_SENDING: begin
        if (send_valid) begin
          state_next = STATE_IDLE;
        end
      end
      default: begin
        state_next = STATE_IDLE;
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
    if (claim_valid) begin
      set_reg <= claim_set;
      way_reg <= claim_way;
    end
    if (claim_valid || (reserve_valid && idle)) begin
      slot_reg <= claim_valid ? claim_slot : reserve_slot;
    end
    if ((claim_valid || reserve_valid) && idle) begin
      index_reg <= wb_index;
    end
    if ((state_reg == STATE_CLAIMED) && read_valid) begin
      tag_reg <= read_tag;
    end
  end

  assign idle     = state_reg == STATE_IDLE;
  assign reserved = state_reg == STATE_RESERVED;
  assign claimed  = state_reg == STATE_CLAIMED;
  assign busy     = !idle && !reserved;
  assign slot     = slot_reg;
  assign set      = set_reg;
  assign way      = way_reg;
  assign index    = index_reg;
  assign tag      = tag_reg;

endmodule
