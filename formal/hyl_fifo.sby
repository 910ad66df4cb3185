[tasks]
depth1
depth2
depth3
depth4
depth8

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
depth1: read_slang --top hyl_fifo_fv -G DEPTH=1 +incdir+. hyl_fifo.v hyl_fifo_fv.sv
depth2: read_slang --top hyl_fifo_fv -G DEPTH=2 +incdir+. hyl_fifo.v hyl_fifo_fv.sv
depth3: read_slang --top hyl_fifo_fv -G DEPTH=3 +incdir+. hyl_fifo.v hyl_fifo_fv.sv
depth4: read_slang --top hyl_fifo_fv -G DEPTH=4 +incdir+. hyl_fifo.v hyl_fifo_fv.sv
depth8: read_slang --top hyl_fifo_fv -G DEPTH=8 +incdir+. hyl_fifo.v hyl_fifo_fv.sv
prep -top hyl_fifo_fv

[files]
hyl_fifo_fv.sv
../rtl/common/hyl_fifo.v
../rtl/include/hyl_defs.vh
