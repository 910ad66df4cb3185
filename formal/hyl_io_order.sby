[tasks]
e4 prove
e8 prove
e4_cover cover e4

[options]
mode prove
depth 1
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
e4: read_slang --top hyl_io_order_fv -G ENTRIES=4 -G INDEX_W=2 -G ID_W=2 +incdir+. hyl_io_order.v hyl_io_order_fv.sv
e8: read_slang --top hyl_io_order_fv -G ENTRIES=8 -G INDEX_W=3 -G ID_W=3 +incdir+. hyl_io_order.v hyl_io_order_fv.sv
prep -top hyl_io_order_fv
memory_map

[files]
hyl_io_order_fv.sv
../rtl/io/hyl_io_order.v
../rtl/include/hyl_defs.vh
