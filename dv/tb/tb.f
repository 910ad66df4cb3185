+define+HYL_SIM
+incdir+dv/tb
-f rtl/hyl_llc_sim.f
+incdir+dv/tb
dv/model/hyl_ref.c
dv/model/hyl_ref_maint.c
dv/model/test_ref.c
dv/tb/hyl_ref_dpi.sv
dv/tb/hyl_commit_mon.sv
dv/tb/hyl_l2_model.sv
dv/tb/hyl_axi_mem_slave.sv
dv/tb/hyl_axi_io_master.sv
dv/tb/tb_top.sv
dv/checkers/hyl_apb_regs_chk.sv
dv/checkers/hyl_axi_mem_port_chk.sv
dv/checkers/hyl_coh_engine_chk.sv
dv/checkers/hyl_data_array_chk.sv
dv/checkers/hyl_data_buffer_chk.sv
dv/checkers/hyl_fabric_chk.sv
dv/checkers/hyl_fabric_ingress_chk.sv
dv/checkers/hyl_fifo_chk.sv
dv/checkers/hyl_io_bridge_chk.sv
dv/checkers/hyl_maint_walker_chk.sv
dv/checkers/hyl_mem_handler_chk.sv
dv/checkers/hyl_rr_arb_chk.sv
dv/checkers/hyl_snoop_filter_chk.sv
dv/checkers/hyl_tag_pipe_chk.sv
dv/checkers/hyl_tag_arb_chk.sv
dv/checkers/hyl_tracker_chk.sv

dv/checkers/hyl_fifo_fv_chk.sv
dv/checkers/hyl_rr_arb_fv_chk.sv
dv/checkers/hyl_fabric_ingress_fv_chk.sv
dv/checkers/hyl_fabric_fv_chk.sv
dv/checkers/hyl_mem_handler_fv_chk.sv
dv/checkers/hyl_io_order_fv_chk.sv
dv/checkers/hyl_io_bursts_fv_chk.sv
dv/checkers/hyl_io_read_fv_chk.sv
dv/checkers/hyl_snoop_filter_fv_chk.sv
dv/checkers/hyl_fabric_bridge_fv_chk.sv
