[tasks]
safety
progress
reach cover

[options]
safety: mode prove
safety: depth 1
progress: mode prove
progress: depth 3
progress: vcd off
cover: mode cover
cover: depth 20
cover: vcd off
timeout 600

[engines]
safety: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc yices

[script]
safety: read_slang --top hyl_fabric_match_fv +incdir+. hyl_rr_arb.v hyl_fabric_match.v hyl_fabric_ddat.v hyl_fabric_match_fv.sv
progress: read_slang --top hyl_fabric_match_fv -G PROGRESS=1 -G DEST_DEPTH=8 +incdir+. hyl_rr_arb.v hyl_fabric_match.v hyl_fabric_ddat.v hyl_fabric_match_fv.sv
reach: read_slang --top hyl_fabric_match_fv +incdir+. hyl_rr_arb.v hyl_fabric_match.v hyl_fabric_ddat.v hyl_fabric_match_fv.sv
prep -top hyl_fabric_match_fv
memory_map

[files]
hyl_fabric_match_fv.sv
../rtl/common/hyl_rr_arb.v
../rtl/fabric/hyl_fabric_match.v
../rtl/fabric/hyl_fabric_ddat.v
../rtl/include/hyl_defs.vh
