+incdir+rtl/include
+define+HYL_SIM
rtl/common/hyl_fifo.v
rtl/common/hyl_rr_arb.v
rtl/mem/hyl_mem_handler.v
rtl/mem/hyl_axi_mem_port.v
dv/checkers/hyl_fifo_chk.sv
dv/checkers/hyl_rr_arb_chk.sv
dv/checkers/hyl_mem_handler_chk.sv
dv/checkers/hyl_axi_mem_port_chk.sv
dv/unit/mem_handler/tb_mem_handler.sv

dv/checkers/hyl_fifo_fv_chk.sv
dv/checkers/hyl_rr_arb_fv_chk.sv
dv/checkers/hyl_mem_handler_fv_chk.sv