[tasks]
b4 prove
b4_cover cover b4

[options]
mode prove
depth 1
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
b4: read_slang --top hyl_io_bursts_fv -G BURSTS=4 -G BURST_W=2 +incdir+. hyl_rr_arb.v hyl_io_order.v hyl_io_bursts.v hyl_io_bursts_fv.sv
prep -top hyl_io_bursts_fv
memory_map

[files]
hyl_io_bursts_fv.sv
../rtl/common/hyl_rr_arb.v
../rtl/io/hyl_io_order.v
../rtl/io/hyl_io_bursts.v
../rtl/include/hyl_defs.vh
