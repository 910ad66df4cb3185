# The tag and line functions are included by the tag pipeline modules, so
# their rows are proved on the whole tag pipeline. Small register arrays are
# mapped to flops, because the induction cannot reason about memories.
# Non-inclusive build at full size. The filter pipeline is the same in both
# copies, so it is cut out: its outputs become inputs shared by the two and its
# inputs are compared like outputs. The parser still resolves every module
# under the black box, so the macro models are found with -y.
read_slang --top hyl_tag_pipe -G INCLUSIVE=0 --blackboxed-module hyl_filter_pipe -y gold/dv/sram_models +incdir+gold/rtl/include gold/rtl/common/hyl_rr_arb.v gold/rtl/slice/hyl_tag_arb.v gold/rtl/common/hyl_sram_sp.v gold/rtl/slice/hyl_snoop_filter.v gold/rtl/slice/hyl_filter_ctl.v gold/rtl/slice/hyl_victim_writer.v gold/rtl/slice/hyl_filter_pipe.v gold/rtl/slice/hyl_tag_front.v gold/rtl/slice/hyl_tag_lookup.v gold/rtl/slice/hyl_tag_write.v gold/rtl/slice/hyl_tag_pipe.v
prep -top hyl_tag_pipe
flatten
memory_map
expose -evert hyl_tag_pipe/t:hyl_filter_pipe
opt_clean
rename hyl_tag_pipe gold
design -stash gold

read_slang --top hyl_tag_pipe -G INCLUSIVE=0 --blackboxed-module hyl_filter_pipe -y gate/dv/sram_models +incdir+gate/rtl/include gate/rtl/common/hyl_rr_arb.v gate/rtl/slice/hyl_tag_arb.v gate/rtl/common/hyl_sram_sp.v gate/rtl/slice/hyl_snoop_filter.v gate/rtl/slice/hyl_filter_ctl.v gate/rtl/slice/hyl_victim_writer.v gate/rtl/slice/hyl_filter_pipe.v gate/rtl/slice/hyl_tag_front.v gate/rtl/slice/hyl_tag_lookup.v gate/rtl/slice/hyl_tag_write.v gate/rtl/slice/hyl_tag_pipe.v
prep -top hyl_tag_pipe
flatten
memory_map
expose -evert hyl_tag_pipe/t:hyl_filter_pipe
opt_clean
rename hyl_tag_pipe gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
select -assert-none t:hyl_filter_pipe
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
