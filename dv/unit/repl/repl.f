+incdir+rtl/include
+define+HYL_SIM
rtl/slice/hyl_repl.v
dv/unit/repl/tb_repl.sv
