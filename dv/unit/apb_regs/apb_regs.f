+incdir+rtl/include
+define+HYL_SIM
rtl/cfg/hyl_apb_regs.v
dv/checkers/hyl_apb_regs_chk.sv
dv/unit/apb_regs/tb_apb_regs.sv
