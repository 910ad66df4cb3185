// Bound checker for hyl_snoop_filter
`include "hyl_defs.vh"

module hyl_snoop_filter_chk #(
    parameter int SET_W = `HYL_SET_W,
    parameter int WAYS  = 12,
    parameter int WAY_W = 4
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      init_done,
    input logic                      lookup_valid,
    input logic [         SET_W-1:0] lookup_set,
    input logic [          WAYS-1:0] lookup_locked,
    input logic                      write_entry,
    input logic                      write_touch,
    input logic                      write_reread,
    input logic [         SET_W-1:0] write_set,
    input logic [         WAY_W-1:0] write_way,
    input logic [`HYL_NUM_CORES-1:0] write_vector,
    input logic                      write_excl,
    input logic                      s2_valid_reg,
    input logic [          WAYS-1:0] s2_hits,
    input logic [          WAYS-1:0] s2_locked_reg,
    input logic                      hit_reg,
    input logic [         WAY_W-1:0] hit_way_reg,
    input logic                      hit_locked_reg,
    input logic                      free_found_reg,
    input logic                      victim_found_reg,
    input logic [         WAY_W-1:0] victim_way_reg
);

  wire write_any = write_entry || write_touch || write_reread;
  wire write_one_holder = $onehot(write_vector);

  // Lookups of the last three cycles
  logic [2:0] lookup_valid_history;
  logic [SET_W-1:0] lookup_set_history[3];

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_valid_history <= '0;
    end else begin
      lookup_valid_history <= {lookup_valid_history[1:0], lookup_valid};
    end
    lookup_set_history[0] <= lookup_set;
    lookup_set_history[1] <= lookup_set_history[0];
    lookup_set_history[2] <= lookup_set_history[1];
  end

  // Decide-stage copies of the second-cycle compare
  logic            d_valid;
  logic [WAYS-1:0] d_hits;
  logic [WAYS-1:0] d_locked;

  always_ff @(posedge clk) begin
    if (rst) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= s2_valid_reg;
    end
    d_hits   <= s2_hits;
    d_locked <= s2_locked_reg;
  end

  // Caller side
  a_lookup_after_init :
  assert property (@(posedge clk) disable iff (rst) lookup_valid |-> init_done)
  else $error("hyl_snoop_filter: lookup during the clear walk");

  a_write_after_init :
  assert property (@(posedge clk) disable iff (rst) write_any |-> init_done)
  else $error("hyl_snoop_filter: write-stage access during the clear walk");

  a_bank_one_access :
  assert property (@(posedge clk) disable iff (rst)
      !(lookup_valid && write_any && lookup_set[1:0] == write_set[1:0]))
  else $error("hyl_snoop_filter: bank %0d has a lookup and a write-stage access", write_set[1:0]);

  a_write_or_reread :
  assert property (@(posedge clk) disable iff (rst) !(write_entry && write_reread))
  else $error("hyl_snoop_filter: entry write and re-read in one cycle");

  a_way_in_range :
  assert property (@(posedge clk) disable iff (rst) write_any |-> write_way < WAYS)
  else $error("hyl_snoop_filter: write-stage way %0d out of range", write_way);

  // The NRU update uses the row read by the same pass three cycles before
  a_touch_after_lookup :
  assert property (@(posedge clk) disable iff (rst)
      write_touch |-> lookup_valid_history[2] && lookup_set_history[2] == write_set)
  else $error("hyl_snoop_filter: NRU update of set %0d without its lookup", write_set);

  a_excl_one_holder :
  assert property (@(posedge clk) disable iff (rst) write_entry && write_excl |-> write_one_holder)
  else $error("hyl_snoop_filter: exclusive entry written with vector %b", write_vector);

  // Inside: hit way and victim
  a_hit_one_way :
  assert property (@(posedge clk) disable iff (rst) s2_valid_reg |-> $onehot0(s2_hits))
  else $error("hyl_snoop_filter: tag found in ways %b", s2_hits);

  a_hit_consistent :
  assert property (@(posedge clk) disable iff (rst)
      hit_reg == (d_valid && d_hits != '0) && (!hit_reg || d_hits == (WAYS'(1) << hit_way_reg)))
  else $error("hyl_snoop_filter: hit %b way %0d against ways %b", hit_reg, hit_way_reg, d_hits);

  a_hit_locked_consistent :
  assert property (@(posedge clk) disable iff (rst)
      hit_locked_reg == (hit_reg && d_locked[hit_way_reg]))
  else $error("hyl_snoop_filter: hit_locked %b for way %0d", hit_locked_reg, hit_way_reg);

  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (rst)
      victim_found_reg |-> victim_way_reg < WAYS && !d_locked[victim_way_reg])
  else $error("hyl_snoop_filter: victim way %0d is locked", victim_way_reg);

  a_victim_when_unlocked :
  assert property (@(posedge clk) disable iff (rst) victim_found_reg == (d_valid && d_locked != '1))
  else $error("hyl_snoop_filter: victim_found %b with locked ways %b", victim_found_reg, d_locked);

  a_free_is_victim :
  assert property (@(posedge clk) disable iff (rst) free_found_reg |-> victim_found_reg)
  else $error("hyl_snoop_filter: free way without a victim");

  a_control_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {init_done, hit_reg, hit_locked_reg, free_found_reg, victim_found_reg}
  ))
  else $error("hyl_snoop_filter: unknown control output");

endmodule

bind hyl_snoop_filter hyl_snoop_filter_chk #(
    .SET_W(SET_W),
    .WAYS (WAYS),
    .WAY_W(WAY_W)
) u_hyl_snoop_filter_chk (
    .clk             (clk),
    .rst             (rst),
    .init_done       (init_done),
    .lookup_valid    (lookup_valid),
    .lookup_set      (lookup_set),
    .lookup_locked   (lookup_locked),
    .write_entry     (write_entry),
    .write_touch     (write_touch),
    .write_reread    (write_reread),
    .write_set       (write_set),
    .write_way       (write_way),
    .write_vector    (write_vector),
    .write_excl      (write_excl),
    .s2_valid_reg    (s2_valid_reg),
    .s2_hits         (s2_hits),
    .s2_locked_reg   (s2_locked_reg),
    .hit_reg         (hit_reg),
    .hit_way_reg     (hit_way_reg),
    .hit_locked_reg  (hit_locked_reg),
    .free_found_reg  (free_found_reg),
    .victim_found_reg(victim_found_reg),
    .victim_way_reg  (victim_way_reg)
);
