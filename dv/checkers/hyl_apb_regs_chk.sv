// Bound checker for hyl_apb_regs
`include "hyl_defs.vh"

module hyl_apb_regs_chk (
    input logic                        clk,
    input logic                        rst,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [ `HYL_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                31:0] s_apb_pwdata,
    input logic [                31:0] s_apb_prdata,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        irq,
    input logic [`HYL_COS_MASKS_W-1:0] cfg_cos_masks,
    input logic [       `HYL_WAYS-1:0] cfg_io_mask,
    input logic [                 1:0] cfg_repl_mode,
    input logic                        cfg_mask_update,
    input logic [                 2:0] irq_status_reg,
    input logic [                 2:0] irq_enable_reg,
    input logic                        maint_start,
    input logic                        maint_busy_reg,
    input logic                        maint_done_reg,
    input logic                        maint_finish,
    input logic [               149:0] maint_operands
);

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;

  // Master's side of APB
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (rst) s_apb_penable |-> s_apb_psel)
  else $error("hyl_apb_regs: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst) setup |=> access)
  else $error("hyl_apb_regs: setup phase not followed by an access phase");

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (rst) setup ##1 access |-> $stable(
      {s_apb_paddr, s_apb_pwrite, s_apb_pwdata}
  ))
  else $error("hyl_apb_regs: address or data changed between setup and access");

  a_access_ends :
  assert property (@(posedge clk) disable iff (rst) access && s_apb_pready |=> !s_apb_penable)
  else $error("hyl_apb_regs: PENABLE held after a completed transfer");

  // Slave's side
  a_ready_out_of_reset :
  assert property (@(posedge clk) s_apb_pready == !rst)
  else $error("hyl_apb_regs: PREADY wrong for the reset state");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> access && s_apb_pready)
  else $error("hyl_apb_regs: PSLVERR outside an access phase");

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (rst) !(access && !s_apb_pwrite) |-> s_apb_prdata == 32'd0)
  else $error("hyl_apb_regs: PRDATA driven outside a read");

  // Configuration is always usable
  genvar g;
  generate
    for (g = 0; g < `HYL_NUM_COS; g = g + 1) begin : g_cos
      a_cos_mask_nonzero :
      assert property (@(posedge clk) disable iff (rst) cfg_cos_masks[g*`HYL_WAYS+:`HYL_WAYS] != '0)
      else $error("hyl_apb_regs: class %0d mask is zero", g);
    end
  endgenerate

  a_io_mask_ways :
  assert property (@(posedge clk) disable iff (rst) $countones(
      cfg_io_mask
  ) >= 1 && $countones(
      cfg_io_mask
  ) <= 2)
  else $error("hyl_apb_regs: I/O mask %h does not hold one or two ways", cfg_io_mask);

  a_repl_mode :
  assert property (@(posedge clk) disable iff (rst) cfg_repl_mode != 2'd3)
  else $error("hyl_apb_regs: reserved insertion mode");

  // A mask changes only with the update pulse, which lasts one cycle
  a_mask_change_pulses :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$stable(
      {cfg_cos_masks, cfg_io_mask}
  ) |-> cfg_mask_update)
  else $error("hyl_apb_regs: a mask changed without cfg_mask_update");

  a_update_one_cycle :
  assert property (@(posedge clk) disable iff (rst) cfg_mask_update |=> !cfg_mask_update)
  else $error("hyl_apb_regs: cfg_mask_update longer than one cycle");

  a_irq :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status_reg & irq_enable_reg))
  else $error("hyl_apb_regs: irq disagrees with status and enable");

  // Maintenance: one start pulse per operation, operands frozen while busy
  a_maint_start_pulse :
  assert property (@(posedge clk) disable iff (rst) maint_start |-> maint_busy_reg && !$past(
      maint_busy_reg
  ))
  else $error("hyl_apb_regs: maintenance start without a new operation");

  a_maint_busy_rises_with_start :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && maint_busy_reg && !$past(
      maint_busy_reg
  ) |-> maint_start)
  else $error("hyl_apb_regs: maintenance busy without a start pulse");

  a_maint_operands_stable :
  assert property (@(posedge clk) disable iff (rst) maint_busy_reg && $past(
      maint_busy_reg
  ) |-> $stable(
      maint_operands
  ))
  else $error("hyl_apb_regs: maintenance operands changed during an operation");

  a_maint_done_on_finish :
  assert property (@(posedge clk) disable iff (rst) maint_finish |=> !maint_busy_reg &&
      maint_done_reg && irq_status_reg[2])
  else $error("hyl_apb_regs: maintenance finish did not set done and the interrupt");

  a_maint_finish_busy :
  assert property (@(posedge clk) disable iff (rst) maint_finish |-> maint_busy_reg)
  else $error("hyl_apb_regs: maintenance finish while idle");

endmodule

bind hyl_apb_regs hyl_apb_regs_chk u_hyl_apb_regs_chk (
    .clk(clk),
    .rst(rst),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .cfg_cos_masks(cfg_cos_masks),
    .cfg_io_mask(cfg_io_mask),
    .cfg_repl_mode(cfg_repl_mode),
    .cfg_mask_update(cfg_mask_update),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .maint_start(maint_start),
    .maint_busy_reg(maint_busy_reg),
    .maint_done_reg(maint_done_reg),
    .maint_finish(maint_finish),
    .maint_operands({
      maint_flush_reg,
      maint_range_reg,
      maint_first_set_reg,
      maint_last_set_reg,
      maint_llc_ways_reg,
      maint_filter_ways_reg,
      maint_first_line_reg,
      maint_last_line_reg
    })
);
