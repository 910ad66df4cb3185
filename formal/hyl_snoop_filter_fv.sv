// Formal harness for hyl_snoop_filter at a small set count
`include "hyl_defs.vh"

module hyl_snoop_filter_fv #(
    parameter SET_W = 3,
    parameter WAYS  = 12,
    parameter WAY_W = 4
) (
    input logic                         clk,
    input logic                         reset_request,
    input logic                         lookup_valid,
    input logic [            SET_W-1:0] lookup_set,
    input logic [`HYL_LINE_W-SET_W-4:0] lookup_tag,
    input logic [             WAYS-1:0] lookup_locked,
    input logic                         write_entry,
    input logic                         write_touch,
    input logic                         write_reread,
    input logic [            SET_W-1:0] write_set,
    input logic [            WAY_W-1:0] write_way,
    input logic [`HYL_LINE_W-SET_W-4:0] write_tag,
    input logic [   `HYL_NUM_CORES-1:0] write_vector,
    input logic                         write_excl,
    input logic [      `HYL_CORE_W-1:0] write_fwd
);

  // Reset in the first cycle and whenever the environment asks for it
  logic started_reg = 1'b0;
  wire  rst = !started_reg || reset_request;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                         init_done;
  wire                         hit;
  wire [            WAY_W-1:0] hit_way;
  wire                         hit_locked;
  wire [   `HYL_NUM_CORES-1:0] hit_vector;
  wire                         hit_excl;
  wire [      `HYL_CORE_W-1:0] hit_fwd;
  wire                         free_found;
  wire                         victim_found;
  wire [            WAY_W-1:0] victim_way;
  wire [`HYL_LINE_W-SET_W-4:0] reread_tag;
  wire [   `HYL_NUM_CORES-1:0] reread_vector;
  wire                         reread_excl;

  hyl_snoop_filter #(
      .SET_W(SET_W),
      .WAYS (WAYS),
      .WAY_W(WAY_W)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .init_done    (init_done),
      .lookup_valid (lookup_valid),
      .lookup_set   (lookup_set),
      .lookup_tag   (lookup_tag),
      .lookup_locked(lookup_locked),
      .hit          (hit),
      .hit_way      (hit_way),
      .hit_locked   (hit_locked),
      .hit_vector   (hit_vector),
      .hit_excl     (hit_excl),
      .hit_fwd      (hit_fwd),
      .free_found   (free_found),
      .victim_found (victim_found),
      .victim_way   (victim_way),
      .write_entry  (write_entry),
      .write_touch  (write_touch),
      .write_reread (write_reread),
      .write_set    (write_set),
      .write_way    (write_way),
      .write_tag    (write_tag),
      .write_vector (write_vector),
      .write_excl   (write_excl),
      .write_fwd    (write_fwd),
      .reread_tag   (reread_tag),
      .reread_vector(reread_vector),
      .reread_excl  (reread_excl)
  );

  // The tag pipeline's side: no access during the clear walk, one access per
  // bank and cycle, and ways in range
  wire write_any = write_entry || write_touch || write_reread;

  always_comb begin
    if (!rst) begin
      assume (!lookup_valid || init_done);
      assume (!write_any || init_done);
      assume (!(lookup_valid && write_any && (lookup_set[1:0] == write_set[1:0])));
      assume (!(write_entry && write_reread));
      assume (!write_any || (write_way < WAYS));
    end
  end

  // The locked ways of each lookup, kept until its result two cycles later
  logic [1:0] lookup_history_reg;
  logic [WAYS-1:0] locked_history_reg[0:1];

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_history_reg <= '0;
    end else begin
      lookup_history_reg <= {lookup_history_reg[0], lookup_valid};
    end
    locked_history_reg[0] <= lookup_locked;
    locked_history_reg[1] <= locked_history_reg[0];
  end

  wire [WAYS-1:0] locked = locked_history_reg[1];
  wire any_unlocked = locked != {WAYS{1'b1}};

  always_comb begin
    if (!rst) begin
      a_victim_unlocked : assert (!victim_found || ((victim_way < WAYS) && !locked[victim_way]));
      a_victim_when_unlocked : assert (victim_found == (lookup_history_reg[1] && any_unlocked));
      a_free_is_victim : assert (!free_found || victim_found);
      h_stage_valid : assert (dut.s2_valid_reg == lookup_history_reg[0]);
      h_stage_locked : assert (dut.s2_locked_reg == locked_history_reg[0]);
      c_one_way_left :
      cover (victim_found && ((locked | (1 << victim_way)) == {WAYS{1'b1}}) &&
          (victim_way == WAYS - 1));
    end
  end

  wire unused_ok = &{1'b0, hit, hit_way, hit_locked, hit_vector, hit_excl, hit_fwd, reread_tag,
      reread_vector, reread_excl};

endmodule
