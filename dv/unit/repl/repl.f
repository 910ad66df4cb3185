+incdir+rtl/include
rtl/slice/hyl_repl.v
dv/unit/repl/tb_repl.sv
