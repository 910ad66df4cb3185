# The slice of one build against the same slice of an older revision, for a
# change that must keep the logic. The tracker, data array, buffer and memory
# handler are cut out, so their outputs become inputs shared by the two copies
# and their inputs are compared like outputs. The SRAM macros are black boxes.
read_verilog -lib gold/dv/sram_models/*.v
design -save macros
read_slang --top hyl_slice -G INCLUSIVE=@INCLUSIVE@ -D SYNTHESIS --blackboxed-module hyl_tracker --blackboxed-module hyl_data_array --blackboxed-module hyl_data_buffer --blackboxed-module hyl_mem_handler -y gold/rtl/slice -y gold/rtl/common -y gold/rtl/mem +incdir+gold/rtl/include gold/rtl/slice/hyl_slice.v
prep -top hyl_slice
memory_map
expose -evert hyl_slice/t:hyl_* hyl_slice/t:fakeram*
opt_clean -purge
rename hyl_slice gold
design -stash gold

design -load macros
read_slang --top hyl_slice -G INCLUSIVE=@INCLUSIVE@ -D SYNTHESIS --blackboxed-module hyl_tracker --blackboxed-module hyl_data_array --blackboxed-module hyl_data_buffer --blackboxed-module hyl_mem_handler -y gate/rtl/slice -y gate/rtl/common -y gate/rtl/mem +incdir+gate/rtl/include gate/rtl/slice/hyl_slice.v
prep -top hyl_slice
memory_map
expose -evert hyl_slice/t:hyl_* hyl_slice/t:fakeram*
opt_clean -purge
rename hyl_slice gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
