[tasks]
safety prove
reach cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
safety: read_slang --top hyl_mem_handler_fv +incdir+. hyl_mem_handler.v hyl_mem_handler_fv.sv
reach: read_slang --top hyl_mem_handler_fv -G MAX_READS=4 +incdir+. hyl_mem_handler.v hyl_mem_handler_fv.sv
prep -top hyl_mem_handler_fv
memory_map

[files]
hyl_mem_handler_fv.sv
../rtl/mem/hyl_mem_handler.v
../rtl/include/hyl_defs.vh
