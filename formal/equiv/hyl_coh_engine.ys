# Inclusive build: the whole slice at its default sizes. The other units and
# the SRAM macros are cut out, so their outputs become inputs shared by the two
# copies and their inputs are compared like outputs. Nets that drive nothing are
# purged, or a mutated net that only reaches a tie-off would be compared by name.
# SYNTHESIS leaves out the SRAM wrappers' test hook.
read_verilog -lib gold/dv/sram_models/*.v
design -save macros
read_slang --top hyl_slice -G INCLUSIVE=1 -D SYNTHESIS --blackboxed-module hyl_tracker --blackboxed-module hyl_repl --blackboxed-module hyl_data_array --blackboxed-module hyl_data_buffer --blackboxed-module hyl_mem_handler --blackboxed-module hyl_maint_walker -y gold/rtl/slice -y gold/rtl/common -y gold/rtl/mem +incdir+gold/rtl/include gold/rtl/slice/hyl_slice.v
prep -top hyl_slice
memory_map
expose -evert hyl_slice/t:hyl_* hyl_slice/t:fakeram*
opt_clean -purge
select -assert-none hyl_slice/c:* hyl_slice/t:$* %d
rename hyl_slice gold
design -stash gold

design -load macros
read_slang --top hyl_slice -G INCLUSIVE=1 -D SYNTHESIS --blackboxed-module hyl_tracker --blackboxed-module hyl_repl --blackboxed-module hyl_data_array --blackboxed-module hyl_data_buffer --blackboxed-module hyl_mem_handler --blackboxed-module hyl_maint_walker -y gate/rtl/slice -y gate/rtl/common -y gate/rtl/mem +incdir+gate/rtl/include gate/rtl/slice/hyl_slice.v
prep -top hyl_slice
memory_map
expose -evert hyl_slice/t:hyl_* hyl_slice/t:fakeram*
opt_clean -purge
select -assert-none hyl_slice/c:* hyl_slice/t:$* %d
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

# The slice above leaves out the non-inclusive branch, so the engine is
# compared on its own in that build
design -reset
read_slang --top hyl_coh_engine -G INCLUSIVE=0 -y gold/rtl/slice +incdir+gold/rtl/include gold/rtl/slice/hyl_coh_engine.v
prep -top hyl_coh_engine
memory_map
opt_clean -purge
rename hyl_coh_engine gold
design -stash gold

read_slang --top hyl_coh_engine -G INCLUSIVE=0 -y gate/rtl/slice +incdir+gate/rtl/include gate/rtl/slice/hyl_coh_engine.v
prep -top hyl_coh_engine
memory_map
opt_clean -purge
rename hyl_coh_engine gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
