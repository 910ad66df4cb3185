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
    input logic [`HYL_CORE_W+`HYL_SNP_W-1:0] m_snp_flit,
    input logic [           `HYL_PASS_W-1:0] d_kind,
    input logic [          `HYL_AGENT_W-1:0] d_agent,
    input logic [                       2:0] d_op,
    input logic [            `HYL_ACT_W-1:0] a_act,
    input logic                              a_snoop,
    input logic                              a_need_snpq,
    input logic                              a_mem_read,
    input logic                              a_lock,
    input logic                              a_vict,
    input logic                              a_sf_write,
    input logic                              a_sf_reread,
    input logic                              a_tag_write,
    input logic                              d_hit,
    input logic                              d_vict_valid,
    input logic                              d_vict_dirty,
    input logic                              d_sf_vict_in_llc,
    input logic                              d_sf_vict_at_fill,
    input logic                              d_sf_vict_excl,
    input logic                              a_need_wb,
    input logic                              a_commit,
    input logic [        `HYL_NUM_CORES-1:0] d_cv,
    input logic                              d_excl,
    input logic [           `HYL_CORE_W-1:0] d_fwd,
    input logic                              d_sf_hit
);

  localparam logic [`HYL_ACT_W-1:0] ACT_SNOOP = 3'd3;
  localparam logic [`HYL_ACT_W-1:0] ACT_MISS = 3'd4;

  // Holders that the transaction table snoops before any fallback, from the
  // filter's presence (never set in the inclusive build, whose misses have
  // no holders)
  logic [`HYL_NUM_CORES-1:0] requester;
  logic [`HYL_NUM_CORES-1:0] others;
  logic core_read;
  logic must_snoop;
  always_comb begin
    requester = (d_agent < `HYL_NUM_CORES) ? (`HYL_NUM_CORES'(1) << d_agent) : '0;
    others = d_sf_hit ? (d_cv & ~requester) : '0;
    core_read = (d_agent < `HYL_NUM_CORES) && ((d_op == `HYL_REQ_READ_SHARED) ||
        (d_op == `HYL_REQ_READ_UNIQUE) || (d_op == `HYL_REQ_UPGRADE));
    if (d_op == `HYL_REQ_READ_SHARED) must_snoop = (d_excl && (others != '0)) || others[d_fwd];
    else if (d_op == `HYL_REQ_UPGRADE) must_snoop = (others != '0) && !(d_sf_hit && d_cv[d_agent]);
    else must_snoop = others != '0;
  end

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

  // Every job the write stage or the victim stage pushes has a queue slot. A
  // maintenance transaction snoops from its victim-like miss.
  a_own_snoop_reserved :
  assert property (@(posedge clk) disable iff (rst)
      a_snoop |-> a_need_snpq &&
      ((a_act == ACT_SNOOP) || ((a_act == ACT_MISS) && (d_agent == `HYL_MAINT_AGENT))))
  else $error("hyl_coh_engine: own snoop without a snoop queue slot");

  a_back_invalidation_reserved :
  assert property (@(posedge clk) disable iff (rst) a_sf_reread |-> a_need_snpq && !a_snoop)
  else $error("hyl_coh_engine: filter victim read back without a snoop queue slot");

  // A memory read is for a fill, so the way it fills is held, or for an I/O
  // read, which allocates nothing
  a_fill_holds_way :
  assert property (@(posedge clk) disable iff (rst)
      a_mem_read |-> (a_act == ACT_MISS) && (a_lock || (d_op == `HYL_REQ_IO_READ)))
  else $error("hyl_coh_engine: memory read without a held way");

  // A filter victim is read back by a request's first decision only, which
  // then writes neither the filter nor the LLC tags
  a_filter_victim_pass :
  assert property (@(posedge clk) disable iff (rst)
      a_sf_reread |-> ((a_act == ACT_MISS) || (a_act == ACT_SNOOP)) && !a_sf_write && !a_tag_write)
  else $error("hyl_coh_engine: filter victim read back by a %0d pass", d_kind);

  // A miss reads memory beside a filter victim's SnpInv unless the victim is
  // outside the LLC and held exclusive beside a dirty fill way, because both
  // lines would then need the entry's one writeback buffer entry
  a_overlap_one_victim :
  assert property (@(posedge clk) disable iff (rst)
      a_sf_reread && a_mem_read |-> !d_hit &&
      (d_sf_vict_in_llc || !d_sf_vict_excl || !(d_vict_valid && d_vict_dirty)))
  else $error("hyl_coh_engine: memory read beside a filter victim that shares its buffer entry");

  a_overlap_reserves_wb :
  assert property (@(posedge clk) disable iff (rst)
      a_sf_reread && a_mem_read && d_sf_vict_excl |-> a_vict && a_need_wb)
  else
    $error("hyl_coh_engine: exclusive filter victim overlapped without a writeback buffer entry");

  // The write stage does not gate the commit with the tracker's hold
  a_held_no_commit :
  assert property (@(posedge clk) disable iff (rst) (a_need_wb || a_need_snpq) |-> !a_commit)
  else $error("hyl_coh_engine: a pass that can be held carries a commit");

  // A core's read reads memory only as the fallback of the SNPDONE pass
  // that follows its own snoops
  a_snoop_before_memory :
  assert property (@(posedge clk) disable iff (rst)
      a_mem_read && core_read && must_snoop |-> d_kind == `HYL_PASS_SNPDONE)
  else $error("hyl_coh_engine: memory read of a line that cores hold, before their snoops");

  a_victim_in_miss :
  assert property (@(posedge clk) disable iff (rst) a_vict |-> (a_act == ACT_MISS))
  else $error("hyl_coh_engine: victim work outside a miss");

  a_snoop_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_snp_valid && !m_snp_ready |=> m_snp_valid && $stable(
      m_snp_flit
  ))
  else $error("hyl_coh_engine: snoop flit changed before it was taken");

endmodule

bind hyl_coh_engine hyl_coh_engine_chk u_hyl_coh_engine_chk (
    .clk              (clk),
    .rst              (rst),
    .snpq_take        (snpq_take),
    .snpq_avail       (snpq_avail),
    .job0_valid       (job0_valid),
    .job0_targets     (job0_targets),
    .job1_valid       (job1_valid),
    .job1_targets     (job1_targets),
    .used_reg         (used_reg),
    .held_reg         (held_reg),
    .m_snp_valid      (m_snp_valid),
    .m_snp_ready      (m_snp_ready),
    .m_snp_flit       (m_snp_flit),
    .d_kind           (d_kind),
    .d_agent          (d_agent),
    .d_op             (d_op),
    .a_act            (a_act),
    .a_snoop          (a_snoop),
    .a_need_snpq      (a_need_snpq),
    .a_mem_read       (a_mem_read),
    .a_lock           (a_lock),
    .a_vict           (a_vict),
    .a_sf_write       (a_sf_write),
    .a_sf_reread      (a_sf_reread),
    .a_tag_write      (a_tag_write),
    .d_hit            (d_hit),
    .d_vict_valid     (d_vict_valid),
    .d_vict_dirty     (d_vict_dirty),
    .d_sf_vict_in_llc (d_sf_vict_in_llc),
    .d_sf_vict_at_fill(d_sf_vict_at_fill),
    .d_sf_vict_excl   (d_sf_vict_excl),
    .a_need_wb        (a_need_wb),
    .a_commit         (a_commit),
    .d_cv             (d_cv),
    .d_excl           (d_excl),
    .d_fwd            (d_fwd),
    .d_sf_hit         (d_sf_hit)
);

// The read events that the slice raises at request commits
module hyl_read_events_chk #(
    parameter NUM_IDS = 1 << `HYL_ID_W
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 alloc_valid,
    input logic [`HYL_ID_W-1:0] alloc_entry,
    input logic [`HYL_ID_W-1:0] w_id,
    input logic                 read_hit,
    input logic                 read_miss
);

  // Entries that have counted since their allocation
  logic [NUM_IDS-1:0] counted;
  always_ff @(posedge clk) begin
    if (rst) begin
      counted <= '0;
    end else begin
      if (read_hit || read_miss) counted[w_id] <= 1'b1;
      if (alloc_valid) counted[alloc_entry] <= 1'b0;
    end
  end

  a_read_event_once :
  assert property (@(posedge clk) disable iff (rst)
      read_hit || read_miss |-> !(read_hit && read_miss) && !counted[w_id])
  else $error("hyl_slice: entry %0d counted in READ_HIT or READ_MISS twice", w_id);

endmodule

bind hyl_slice hyl_read_events_chk u_hyl_read_events_chk (
    .clk        (clk),
    .rst        (rst),
    .alloc_valid(alloc_valid),
    .alloc_entry(alloc_entry),
    .w_id       (w_id),
    .read_hit   (evt[`HYL_EVT_READ_HIT]),
    .read_miss  (evt[`HYL_EVT_READ_MISS])
);
