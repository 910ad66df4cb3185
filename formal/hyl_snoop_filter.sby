[tasks]
set3 prove
set4 prove
set3_cover cover set3

[options]
mode prove
depth 1
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
set3: read_slang --top hyl_snoop_filter_fv -G SET_W=3 +incdir+. hyl_sram_sp.v hyl_snoop_filter.v hyl_snoop_filter_fv.sv
set4: read_slang --top hyl_snoop_filter_fv -G SET_W=4 +incdir+. hyl_sram_sp.v hyl_snoop_filter.v hyl_snoop_filter_fv.sv
prep -top hyl_snoop_filter_fv
memory_map

[files]
hyl_snoop_filter_fv.sv
../rtl/common/hyl_sram_sp.v
../rtl/slice/hyl_snoop_filter.v
../rtl/include/hyl_defs.vh
../rtl/include/hyl_sram_macros.vh
