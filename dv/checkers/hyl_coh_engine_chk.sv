// Bound checker for hyl_coh_engine
`include "hyl_defs.vh"

module hyl_coh_engine_chk (
    input logic                              clk,
    input logic                              rst,
    input logic                              snpq_take,
    input logic                              snpq_avail,
    input logic                              job0_valid,
    input logic [        `HYL_NUM_CORES-1:0] job0_targets,
    input logic                              job1_valid,
    input logic [        `HYL_NUM_CORES-1:0] job1_targets,
    input logic [                       2:0] used_reg,
    input logic [                       2:0] held_reg,
    input logic                              m_snp_valid,
    input logic                              m_snp_ready,
    input logic [`HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit
);

  a_reserved_take :
  assert property (@(posedge clk) disable iff (rst) snpq_take |-> snpq_avail)
  else $error("hyl_coh_engine: snoop queue slot taken while none is free");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) (used_reg <= held_reg) && (held_reg <= 3'd4))
  else
    $error("hyl_coh_engine: snoop queue holds %0d jobs against %0d reserved", used_reg, held_reg);

  a_job0_targets :
  assert property (@(posedge clk) disable iff (rst) job0_valid |-> (job0_targets != '0))
  else $error("hyl_coh_engine: snoop job without a target");

  a_job1_targets :
  assert property (@(posedge clk) disable iff (rst) job1_valid |-> (job1_targets != '0))
  else $error("hyl_coh_engine: back-invalidation without a target");

  a_snoop_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_snp_valid && !m_snp_ready |=> m_snp_valid && $stable(
      m_snp_flit
  ))
  else $error("hyl_coh_engine: snoop flit changed before it was taken");

endmodule

bind hyl_coh_engine hyl_coh_engine_chk u_hyl_coh_engine_chk (
    .clk         (clk),
    .rst         (rst),
    .snpq_take   (snpq_take),
    .snpq_avail  (snpq_avail),
    .job0_valid  (job0_valid),
    .job0_targets(job0_targets),
    .job1_valid  (job1_valid),
    .job1_targets(job1_targets),
    .used_reg    (used_reg),
    .held_reg    (held_reg),
    .m_snp_valid (m_snp_valid),
    .m_snp_ready (m_snp_ready),
    .m_snp_flit  (m_snp_flit)
);
