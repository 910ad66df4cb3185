[tasks]
depth2 prove
depth4 prove
depth4_cover cover depth4

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang --top hyl_fabric_ingress_fv -G DEPTH=2 +incdir+. hyl_fifo.v hyl_fabric_ingress.v hyl_fabric_ingress_fv.sv
depth4: read_slang --top hyl_fabric_ingress_fv -G DEPTH=4 +incdir+. hyl_fifo.v hyl_fabric_ingress.v hyl_fabric_ingress_fv.sv
prep -top hyl_fabric_ingress_fv
memory_map

[files]
hyl_fabric_ingress_fv.sv
../rtl/common/hyl_fifo.v
../rtl/fabric/hyl_fabric_ingress.v
../rtl/include/hyl_defs.vh
