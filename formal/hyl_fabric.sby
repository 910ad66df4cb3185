[tasks]
req
ursp
srsp
udat
req_cover cover req

[options]
mode prove
depth 1
cover: mode cover
cover: depth 12
cover: vcd off
timeout 600

[engines]
smtbmc bitwuzla

[script]
req: read_slang --top hyl_fabric_fv -G CLASS=0 -G DEPTH=2 +incdir+. hyl_fifo.v hyl_rr_arb.v hyl_fabric_ingress.v hyl_fabric_up.v hyl_fabric_down.v hyl_fabric_match.v hyl_fabric_ddat.v hyl_fabric.v hyl_fabric_fv.sv
ursp: read_slang --top hyl_fabric_fv -G CLASS=1 -G DEPTH=2 +incdir+. hyl_fifo.v hyl_rr_arb.v hyl_fabric_ingress.v hyl_fabric_up.v hyl_fabric_down.v hyl_fabric_match.v hyl_fabric_ddat.v hyl_fabric.v hyl_fabric_fv.sv
srsp: read_slang --top hyl_fabric_fv -G CLASS=2 -G DEPTH=2 +incdir+. hyl_fifo.v hyl_rr_arb.v hyl_fabric_ingress.v hyl_fabric_up.v hyl_fabric_down.v hyl_fabric_match.v hyl_fabric_ddat.v hyl_fabric.v hyl_fabric_fv.sv
udat: read_slang --top hyl_fabric_fv -G CLASS=3 -G DEPTH=2 +incdir+. hyl_fifo.v hyl_rr_arb.v hyl_fabric_ingress.v hyl_fabric_up.v hyl_fabric_down.v hyl_fabric_match.v hyl_fabric_ddat.v hyl_fabric.v hyl_fabric_fv.sv
prep -top hyl_fabric_fv
memory_map

[files]
hyl_fabric_fv.sv
../rtl/common/hyl_fifo.v
../rtl/common/hyl_rr_arb.v
../rtl/fabric/hyl_fabric_ingress.v
../rtl/fabric/hyl_fabric_up.v
../rtl/fabric/hyl_fabric_down.v
../rtl/fabric/hyl_fabric_match.v
../rtl/fabric/hyl_fabric_ddat.v
../rtl/fabric/hyl_fabric.v
../rtl/include/hyl_defs.vh
