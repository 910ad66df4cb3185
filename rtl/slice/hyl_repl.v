`include "hyl_defs.vh"

// Replacement state update and victim choice for one set, 2-bit RRPV per way.
// The caller passes the set's RRPV row and per-way candidate, invalid and
// empty bits, and writes rrpv_out back. Victim choice takes the first invalid
// candidate, else the oldest candidate (an empty one first). In dynamic mode
// leader sets steer a 10-bit selector that picks the follower insertion policy.
module hyl_repl #(
    parameter SET_W = `HYL_SET_W
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [                      1:0] cfg_mode,
    input  wire                             op_valid,
    input  wire [                      1:0] op,
    input  wire [                SET_W-1:0] op_set,
    input  wire [           `HYL_WAY_W-1:0] op_way,
    input  wire [`HYL_WAYS*`HYL_RRPV_W-1:0] rrpv_in,
    input  wire [            `HYL_WAYS-1:0] cand_in,
    input  wire [            `HYL_WAYS-1:0] invalid_in,
    input  wire [            `HYL_WAYS-1:0] empty_in,
    output wire                             victim_found,
    output wire [           `HYL_WAY_W-1:0] victim_way,
    output wire [`HYL_WAYS*`HYL_RRPV_W-1:0] rrpv_out
);

  localparam [`HYL_RRPV_W-1:0] RRPV_NEAR = 2'd0;
  localparam [`HYL_RRPV_W-1:0] RRPV_LONG = 2'd2;
  localparam [`HYL_RRPV_W-1:0] RRPV_DISTANT = 2'd3;

  localparam SELECTOR_W = 10;
  localparam [SELECTOR_W-1:0] SELECTOR_MAX = {SELECTOR_W{1'b1}};
  localparam [SELECTOR_W-1:0] SELECTOR_RESET = {1'b1, {(SELECTOR_W - 1) {1'b0}}};
  localparam BIMODAL_W = 5;

  // Leader sets compare the top and bottom LEADER_W bits of the set index
  localparam LEADER_W = SET_W / 2 < 5 ? SET_W / 2 : 5;

  reg [SELECTOR_W-1:0] selector_reg;
  reg [SELECTOR_W-1:0] selector_next;
  reg [BIMODAL_W-1:0] bimodal_reg;
  reg [BIMODAL_W-1:0] bimodal_next;

  // Leader sets and policy
  wire [LEADER_W-1:0] set_high = op_set[SET_W-1-:LEADER_W];
  wire [LEADER_W-1:0] set_low = op_set[LEADER_W-1:0];
  wire srrip_leader = set_high == set_low;
  wire brrip_leader = set_high == ~set_low;
  wire dynamic = cfg_mode == `HYL_REPL_DRRIP;

  wire use_brrip = (cfg_mode == `HYL_REPL_BRRIP) ||
      (dynamic && (brrip_leader || (!srrip_leader && selector_reg[SELECTOR_W-1])));
  wire bimodal_long = bimodal_reg == {BIMODAL_W{1'b0}};
  wire [`HYL_RRPV_W-1:0] insert_rrpv = use_brrip && !bimodal_long ? RRPV_DISTANT : RRPV_LONG;

  // Candidates by age
  reg [`HYL_WAYS-1:0] age_mask[0:3];
  integer way;
  integer level;

  always @(*) begin
    for (level = 0; level < 4; level = level + 1) begin
      for (way = 0; way < `HYL_WAYS; way = way + 1) begin
        age_mask[level][way] = cand_in[way] &&
            (rrpv_in[way*`HYL_RRPV_W+:`HYL_RRPV_W] == level[`HYL_RRPV_W-1:0]);
      end
    end
  end

  wire has_3 = |age_mask[3];
  wire has_2 = |age_mask[2];
  wire has_1 = |age_mask[1];
  wire [`HYL_WAYS-1:0] oldest = has_3 ? age_mask[3] : has_2 ? age_mask[2] : has_1 ? age_mask[1] : age_mask[0];
  wire [`HYL_RRPV_W-1:0] oldest_rrpv = has_3 ? 2'd3 : has_2 ? 2'd2 : has_1 ? 2'd1 : 2'd0;
  wire [`HYL_RRPV_W-1:0] age_step = RRPV_DISTANT - oldest_rrpv;

  // Victim pick
  wire [`HYL_WAYS-1:0] invalid_cand = cand_in & invalid_in;
  wire [`HYL_WAYS-1:0] oldest_empty = oldest & empty_in;
  wire take_invalid = |invalid_cand;
  wire [`HYL_WAYS-1:0] pick = take_invalid ? invalid_cand : (|oldest_empty) ? oldest_empty : oldest;

  reg [`HYL_WAY_W-1:0] pick_way;
  integer pick_index;

  always @(*) begin
    pick_way = {`HYL_WAY_W{1'b0}};
    for (pick_index = `HYL_WAYS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (pick[pick_index]) begin
        pick_way = pick_index[`HYL_WAY_W-1:0];
      end
    end
  end

  assign victim_found = |cand_in;
  assign victim_way   = pick_way;

  // Row update. The row of each operation is formed from the stage
  // registers, and the operation, which comes late from the coherence
  // engine, only selects one of them.
  reg [`HYL_WAYS*`HYL_RRPV_W-1:0] hit_row;
  reg [`HYL_WAYS*`HYL_RRPV_W-1:0] aged_row;
  reg [`HYL_WAYS*`HYL_RRPV_W-1:0] fill_row;
  integer age_index;

  always @(*) begin
    hit_row = rrpv_in;
    hit_row[op_way*`HYL_RRPV_W+:`HYL_RRPV_W] = RRPV_NEAR;
    fill_row = rrpv_in;
    fill_row[op_way*`HYL_RRPV_W+:`HYL_RRPV_W] = insert_rrpv;
    aged_row = rrpv_in;
    for (age_index = 0; age_index < `HYL_WAYS; age_index = age_index + 1) begin
      if (cand_in[age_index] && !take_invalid) begin
        aged_row[age_index*`HYL_RRPV_W+:`HYL_RRPV_W] =
            rrpv_in[age_index*`HYL_RRPV_W+:`HYL_RRPV_W] + age_step;
      end
    end
  end

  reg [`HYL_WAYS*`HYL_RRPV_W-1:0] rrpv_update;

  always @(*) begin
    rrpv_update = rrpv_in;
    if (op_valid) begin
      case (op)
        `HYL_REPL_OP_HIT: rrpv_update = hit_row;
        `HYL_REPL_OP_VICTIM: rrpv_update = aged_row;
        `HYL_REPL_OP_FILL: rrpv_update = fill_row;
        default: rrpv_update = rrpv_in;
      endcase
    end
  end

  assign rrpv_out = rrpv_update;

  // Set dueling selector, moved by misses that find a victim in leader sets.
  // The operation comes late from the coherence engine, so both saturating
  // steps are formed from the register alone and the operation only selects.
  wire count_miss = op_valid && op == `HYL_REPL_OP_VICTIM && victim_found && dynamic;
  wire [SELECTOR_W-1:0] selector_up = (selector_reg == SELECTOR_MAX) ? selector_reg :
      selector_reg + 1'b1;
  wire [SELECTOR_W-1:0] selector_down = (selector_reg == {SELECTOR_W{1'b0}}) ? selector_reg :
      selector_reg - 1'b1;
  wire [SELECTOR_W-1:0] selector_leader = brrip_leader ? selector_down :
      srrip_leader ? selector_up : selector_reg;

  always @(*) begin
    selector_next = count_miss ? selector_leader : selector_reg;
  end

  // One BRRIP fill in 32 inserts at the long interval
  always @(*) begin
    bimodal_next = bimodal_reg;
    if (op_valid && op == `HYL_REPL_OP_FILL && use_brrip) begin
      bimodal_next = bimodal_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      selector_reg <= SELECTOR_RESET;
      bimodal_reg  <= {BIMODAL_W{1'b0}};
    end else begin
      selector_reg <= selector_next;
      bimodal_reg  <= bimodal_next;
    end
  end

endmodule
