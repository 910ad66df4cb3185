[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top hyl_tracker_entry -G IS_WB=0 +incdir+. gold.v
rename hyl_tracker_entry gold_entry
read_slang --top hyl_tracker_entry -G IS_WB=0 +incdir+. gate.v
rename hyl_tracker_entry gate_entry
read_slang --top hyl_tracker_entry -G IS_WB=1 +incdir+. gold.v
rename hyl_tracker_entry gold_slot
read_slang --top hyl_tracker_entry -G IS_WB=1 +incdir+. gate.v
rename hyl_tracker_entry gate_slot
proc
miter -equiv -flatten -make_outputs gold_entry gate_entry miter_entry
miter -equiv -flatten -make_outputs gold_slot gate_slot miter_slot
read_verilog -formal -sv -I. tracker_entry_equiv.sv
prep -top tracker_entry_equiv
flatten
setundef -undriven -anyseq

[files]
gold.v gold/rtl/slice/hyl_tracker_entry.v
gate.v gate/rtl/slice/hyl_tracker_entry.v
hyl_defs.vh gold/rtl/include/hyl_defs.vh
harness/tracker_entry_equiv.sv
