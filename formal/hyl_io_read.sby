[tasks]
order prove
order_cover cover order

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
read_slang --top hyl_io_read_fv --ignore-initial +incdir+. fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v hyl_fifo.v hyl_rr_arb.v hyl_sram_1r1w.v hyl_io_burst_decode.v hyl_io_addr_next.v hyl_io_credit.v hyl_io_read.v hyl_io_read_fv.sv
prep -top hyl_io_read_fv
memory_map

[files]
hyl_io_read_fv.sv
../rtl/common/hyl_fifo.v
../rtl/common/hyl_rr_arb.v
../rtl/common/hyl_sram_1r1w.v
../rtl/io/hyl_io_burst_decode.v
../rtl/io/hyl_io_addr_next.v
../rtl/io/hyl_io_credit.v
../rtl/io/hyl_io_read.v
../rtl/include/hyl_defs.vh
../rtl/include/hyl_sram_macros.vh
../dv/sram_models/fakeregfile_128x64.v
../dv/sram_models/fakeregfile_32x46.v
../dv/sram_models/fakeregfile_64x64.v
