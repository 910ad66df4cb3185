+incdir+rtl/include
+define+HYL_SIM
rtl/slice/hyl_maint_walker.v
dv/checkers/hyl_maint_walker_chk.sv
dv/unit/maint_walker/tb_maint_walker.sv
