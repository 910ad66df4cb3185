[tasks]
n4 prove
n9 prove
n16 prove
n9_cover cover n9

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n4: read_slang --top hyl_rr_arb_fv -G N=4 +incdir+. hyl_rr_arb.v hyl_rr_arb_fv.sv
n9: read_slang --top hyl_rr_arb_fv -G N=9 +incdir+. hyl_rr_arb.v hyl_rr_arb_fv.sv
n16: read_slang --top hyl_rr_arb_fv -G N=16 +incdir+. hyl_rr_arb.v hyl_rr_arb_fv.sv
prep -top hyl_rr_arb_fv
memory_map

[files]
hyl_rr_arb_fv.sv
../rtl/common/hyl_rr_arb.v
../rtl/include/hyl_defs.vh
