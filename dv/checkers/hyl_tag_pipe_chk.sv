// Bound checker for hyl_tag_pipe
`include "hyl_defs.vh"

module hyl_tag_pipe_chk #(
    parameter int SET_W = `HYL_SET_W,
    parameter int INCLUSIVE = 1
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      s1_valid_reg,
    input logic [         SET_W-1:0] s1_set,
    input logic                      s2_valid_reg,
    input logic [         SET_W-1:0] s2_set,
    input logic                      d_valid_reg,
    input logic [         SET_W-1:0] d_set,
    input logic                      w_valid_reg,
    input logic [         SET_W-1:0] w_set,
    input logic                      w_tag_write_reg,
    input logic                      w_reread_reg,
    input logic                      w_repl_write_reg,
    input logic                      w_hold,
    input logic                      da_rd_valid,
    input logic [               1:0] da_rd_bank,
    input logic                      da_wr_valid,
    input logic [               1:0] da_wr_bank,
    input logic [               2:0] a_act,
    input logic                      a_mem_read,
    input logic                      a_repl_valid,
    input logic [               1:0] a_repl_op,
    input logic [     `HYL_ID_W-1:0] d_id,
    input logic [    `HYL_WAY_W-1:0] repl_victim_way,
    input logic [     `HYL_WAYS-1:0] d_cand_reg,
    input logic [              31:0] ent_holds,
    input logic [ `HYL_WAY_W*32-1:0] ent_way,
    input logic [`HYL_LINE_W*40-1:0] req_line,
    input logic                      init_done,
    input logic                      initializing,
    input logic [               3:0] tag_we,
    input logic [   `HYL_PASS_W-1:0] d_kind,
    input logic                      d_head,
    input logic                      d_snp_data,
    input logic                      d_snp_dirty,
    input logic [               1:0] d_sf_state,
    input logic                      d_sf_own_in_llc,
    input logic                      a_llc_write
);

  localparam logic [`HYL_PASS_W-1:0] PASS_REQ = 3'd0;
  localparam logic [`HYL_PASS_W-1:0] PASS_SNPDONE = 3'd2;
  localparam logic [`HYL_PASS_W-1:0] PASS_FILL = 3'd3;
  localparam logic [1:0] SF_EVICT = 2'd3;

  localparam logic [2:0] ACT_MISS = 3'd4;
  localparam logic [1:0] REPL_VICTIM = 2'd1;

  // Same-set rule: a pass entering S1 shares its set with no pass ahead of it
  a_same_set :
  assert property (@(posedge clk) disable iff (rst)
      s1_valid_reg |-> !(s2_valid_reg && (s2_set == s1_set)) &&
      !(d_valid_reg && (d_set == s1_set)) &&
      !(w_valid_reg && (w_set == s1_set)))
  else $error("hyl_tag_pipe: pass entered on set %0h while another is in flight", s1_set);

  // One access per tag bank per cycle
  wire w_uses_bank = w_valid_reg && (w_tag_write_reg || (!w_hold && (w_reread_reg || w_repl_write_reg)));
  a_tag_bank :
  assert property (@(posedge clk) disable iff (rst)
      !(s1_valid_reg && w_uses_bank && (s1_set[1:0] == w_set[1:0])))
  else $error("hyl_tag_pipe: tag bank %0d used by S1 and the write stage", s1_set[1:0]);

  a_no_pass_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s1_valid_reg)
  else $error("hyl_tag_pipe: pass during the array clear");

  // Data banks: a command at T holds its bank in T+1 and T+2, and commands of
  // one kind are at least two cycles apart
  logic [3:0] bank_busy_reg;
  logic [3:0] bank_busy_next_reg;
  logic       read_last_reg;
  logic       write_last_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      bank_busy_reg      <= '0;
      bank_busy_next_reg <= '0;
      read_last_reg      <= 1'b0;
      write_last_reg     <= 1'b0;
    end else begin
      bank_busy_reg      <= bank_busy_next_reg | (da_rd_valid ? 4'(1) << da_rd_bank : 4'd0) |
          (da_wr_valid ? 4'(1) << da_wr_bank : 4'd0);
      bank_busy_next_reg <= (da_rd_valid ? 4'(1) << da_rd_bank : 4'd0) |
          (da_wr_valid ? 4'(1) << da_wr_bank : 4'd0);
      read_last_reg <= da_rd_valid;
      write_last_reg <= da_wr_valid;
    end
  end

  a_data_bank_read :
  assert property (@(posedge clk) disable iff (rst) da_rd_valid |-> !bank_busy_next_reg[da_rd_bank])
  else $error("hyl_tag_pipe: data bank %0d read while busy", da_rd_bank);

  a_data_bank_write :
  assert property (@(posedge clk) disable iff (rst) da_wr_valid |-> !bank_busy_next_reg[da_wr_bank])
  else $error("hyl_tag_pipe: data bank %0d written while busy", da_wr_bank);

  a_data_bank_same_cycle :
  assert property (@(posedge clk) disable iff (rst) !(da_rd_valid && da_wr_valid && (da_rd_bank == da_wr_bank)))
  else $error("hyl_tag_pipe: data bank %0d read and written in one cycle", da_rd_bank);

  a_read_spacing :
  assert property (@(posedge clk) disable iff (rst) da_rd_valid |-> !read_last_reg)
  else $error("hyl_tag_pipe: data reads in consecutive cycles");

  a_write_spacing :
  assert property (@(posedge clk) disable iff (rst) da_wr_valid |-> !write_last_reg)
  else $error("hyl_tag_pipe: data writes in consecutive cycles");

  // A locked way is never chosen as a victim for a fill. In the non-inclusive
  // build a pass may replace the way its own entry holds.
  logic victim_locked;
  always_comb begin
    victim_locked = 1'b0;
    for (int e = 0; e < 32; e++) begin
      if (ent_holds[e] && (req_line[e*`HYL_LINE_W+:SET_W] == d_set) &&
          (ent_way[e*`HYL_WAY_W+:`HYL_WAY_W] == repl_victim_way) &&
          ((INCLUSIVE != 0) || (e != int'(d_id)))) begin
        victim_locked = 1'b1;
      end
    end
  end

  // Every miss that picks a victim way, including a full-line I/O write,
  // which reads no memory, and not an I/O read, which allocates nothing
  wire fill_miss = d_valid_reg && (a_act == ACT_MISS) && a_repl_valid && (a_repl_op == REPL_VICTIM);
  wire unused_mem_read = a_mem_read;

  a_victim_candidate :
  assert property (@(posedge clk) disable iff (rst) fill_miss |-> d_cand_reg[repl_victim_way])
  else $error("hyl_tag_pipe: victim way %0d is not a candidate", repl_victim_way);

  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (rst) fill_miss |-> !victim_locked)
  else $error("hyl_tag_pipe: victim way %0d is held by an entry", repl_victim_way);

  // Non-inclusive build: dirty data of a filter victim under back-invalidation
  // goes into the victim's own LLC way, which its lock keeps in the LLC
  a_victim_data_has_way :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && (d_kind == PASS_SNPDONE) && (d_sf_state == SF_EVICT) && d_snp_data &&
      d_snp_dirty |-> d_sf_own_in_llc)
  else $error("hyl_tag_pipe: dirty data of a filter victim whose line left the LLC");

  // A back-invalidation is never left for a new first pass
  a_no_request_while_evicting :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && (d_kind == PASS_REQ) |-> d_sf_state != SF_EVICT)
  else $error("hyl_tag_pipe: request pass of an entry in the middle of a filter eviction");

  // Requests and maintenance transactions join their line's list when they
  // are allocated and ask for passes only at its head, so the action tables
  // never see a request pass behind another entry of its line
  a_request_pass_is_head :
  assert property (@(posedge clk) disable iff (rst) d_valid_reg && (d_kind == PASS_REQ) |-> d_head)
  else $error("hyl_tag_pipe: request pass of entry %0d that is not its line's head", d_id);

  a_victim_data_placed :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && (d_kind == PASS_FILL) && (d_sf_state == SF_EVICT) |-> a_llc_write == d_sf_own_in_llc)
  else $error("hyl_tag_pipe: filter victim's data placement does not follow its LLC way");

  // Held pass in the write stage. The data write of a pass is known in decide
  // only, so we carry it one cycle to line up with the write stage.
  logic w_llc_write_reg;

  always_ff @(posedge clk) begin
    if (rst) w_llc_write_reg <= 1'b0;
    else w_llc_write_reg <= d_valid_reg && a_llc_write;
  end

  wire held_write = w_valid_reg && w_hold && (w_tag_write_reg || w_llc_write_reg);

  a_held_writes_nothing :
  assert property (@(posedge clk) disable iff (rst)
      w_valid_reg && w_hold |-> !da_wr_valid && (initializing || tag_we == '0))
  else $error("hyl_tag_pipe: held pass on set %0h wrote (data %0d, tag banks %b)", w_set,
              da_wr_valid, tag_we);

  c_held_write :
  cover property (@(posedge clk) disable iff (rst) held_write);

  // Hits of c_held_write, counted and printed under +held_count
  bit     held_count_on;
  longint held_writes;

  initial begin
    held_count_on = $test$plusargs("held_count");
    held_writes   = 0;
  end

  always @(posedge clk) if (held_count_on && !rst && held_write) held_writes++;

  final if (held_count_on) $display("COVER %m.c_held_write hits=%0d", held_writes);

  wire unused_ok = &{1'b0, bank_busy_reg};

endmodule

bind hyl_tag_pipe hyl_tag_pipe_chk #(
    .SET_W    (SET_W),
    .INCLUSIVE(INCLUSIVE)
) u_hyl_tag_pipe_chk (
    .clk             (clk),
    .rst             (rst),
    .s1_valid_reg    (s1_stage_valid),
    .s1_set          (s1_line[SET_W-1:0]),
    .s2_valid_reg    (s2_valid),
    .s2_set          (s2_set),
    .d_valid_reg     (d_valid),
    .d_set           (d_set),
    .w_valid_reg     (w_valid),
    .w_set           (w_set),
    .w_tag_write_reg (u_write.w_tag_write_reg),
    .w_reread_reg    (u_write.w_reread_reg),
    .w_repl_write_reg(u_write.w_repl_write_reg),
    .w_hold          (w_hold),
    .da_rd_valid     (da_rd_valid),
    .da_rd_bank      (da_rd_bank),
    .da_wr_valid     (da_wr_valid),
    .da_wr_bank      (da_wr_bank),
    .a_act           (a_act),
    .a_mem_read      (a_mem_read),
    .a_repl_valid    (a_repl_valid),
    .a_repl_op       (a_repl_op),
    .d_id            (d_id),
    .repl_victim_way (repl_victim_way),
    .d_cand_reg      (repl_cand),
    .ent_holds       (ent_holds),
    .ent_way         (ent_way),
    .req_line        (req_line),
    .init_done       (init_done),
    .initializing    (u_write.initializing),
    .tag_we          (tag_we),
    .d_kind          (d_kind),
    .d_head          (d_head),
    .d_snp_data      (d_snp_data),
    .d_snp_dirty     (d_snp_dirty),
    .d_sf_state      (d_sf_state),
    .d_sf_own_in_llc (d_sf_own_in_llc),
    .a_llc_write     (a_llc_write)
);
