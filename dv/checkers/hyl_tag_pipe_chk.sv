// Bound checker for hyl_tag_pipe
`include "hyl_defs.vh"

module hyl_tag_pipe_chk #(
    parameter int SET_W = `HYL_SET_W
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
    input logic [    `HYL_WAY_W-1:0] repl_victim_way,
    input logic [     `HYL_WAYS-1:0] d_cand_reg,
    input logic [              31:0] ent_holds,
    input logic [ `HYL_WAY_W*32-1:0] ent_way,
    input logic [`HYL_LINE_W*40-1:0] req_line,
    input logic                      init_done
);

  localparam logic [2:0] ACT_MISS = 3'd4;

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

  // A locked way is never chosen as a victim
  logic victim_locked;
  always_comb begin
    victim_locked = 1'b0;
    for (int e = 0; e < 32; e++) begin
      if (ent_holds[e] && (req_line[e*`HYL_LINE_W+:SET_W] == d_set) &&
          (ent_way[e*`HYL_WAY_W+:`HYL_WAY_W] == repl_victim_way)) begin
        victim_locked = 1'b1;
      end
    end
  end

  a_victim_candidate :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && (a_act == ACT_MISS) |-> d_cand_reg[repl_victim_way])
  else $error("hyl_tag_pipe: victim way %0d is not a candidate", repl_victim_way);

  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && (a_act == ACT_MISS) |-> !victim_locked)
  else $error("hyl_tag_pipe: victim way %0d is held by an entry", repl_victim_way);

  wire unused_ok = &{1'b0, bank_busy_reg};

endmodule

bind hyl_tag_pipe hyl_tag_pipe_chk #(
    .SET_W(SET_W)
) u_hyl_tag_pipe_chk (
    .clk             (clk),
    .rst             (rst),
    .s1_valid_reg    (s1_valid_reg),
    .s1_set          (s1_line_reg[SET_W-1:0]),
    .s2_valid_reg    (s2_valid_reg),
    .s2_set          (s2_line_reg[SET_W-1:0]),
    .d_valid_reg     (d_valid_reg),
    .d_set           (d_line_reg[SET_W-1:0]),
    .w_valid_reg     (w_valid_reg),
    .w_set           (w_line_reg[SET_W-1:0]),
    .w_tag_write_reg (w_tag_write_reg),
    .w_reread_reg    (w_reread_reg),
    .w_repl_write_reg(w_repl_write_reg),
    .w_hold          (w_hold),
    .da_rd_valid     (da_rd_valid),
    .da_rd_bank      (da_rd_bank),
    .da_wr_valid     (da_wr_valid),
    .da_wr_bank      (da_wr_bank),
    .a_act           (a_act),
    .repl_victim_way (repl_victim_way),
    .d_cand_reg      (d_cand_reg),
    .ent_holds       (ent_holds),
    .ent_way         (ent_way),
    .req_line        (req_line),
    .init_done       (init_done)
);
