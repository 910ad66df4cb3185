// Bound checker for hyl_fifo
module hyl_fifo_chk #(
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_ready,
    input logic               m_valid,
    input logic               m_ready,
    input logic [COUNT_W-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  a_count_max :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH)
  else $error("hyl_fifo: count %0d above depth %0d", count, DEPTH);

  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0))
  else $error("hyl_fifo: m_valid disagrees with count");

  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (rst) s_ready == (count != DEPTH))
  else $error("hyl_fifo: s_ready disagrees with count");

  logic               after_reset;
  logic [COUNT_W-1:0] count_before;
  logic               push_before;
  logic               pop_before;

  always_ff @(posedge clk) begin
    after_reset  <= !rst;
    count_before <= count;
    push_before  <= push;
    pop_before   <= pop;
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (rst)
      after_reset |-> count == count_before + push_before - pop_before)
  else $error("hyl_fifo: count did not follow push and pop");

endmodule

bind hyl_fifo hyl_fifo_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_hyl_fifo_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count  (count)
);
