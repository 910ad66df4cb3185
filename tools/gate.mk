# Top-level tests on a synthesized netlist of the top at reduced capacity

GATE_DIR ?= $(BUILD_DIR)/gate
GATE_SET_W ?= 5
GATE_TIMEOUT ?= 14400

# Nets of each slice that the testbench's commit monitor reads. Linking names
# a net after the port that drives it, so the names below the slice count too.
GATE_HOOKS := commit_valid commit_entry commit_line commit_txn commit_agent commit_grant \
	commit_presence commit_excl commit_llc_dirty alloc_valid alloc_entry retire_valid retire_entry
GATE_HOOK_NETS := $(foreach hook,$(GATE_HOOKS),*.u_slice.$(hook) *.u_slice.$(hook)[* \
	*.u_slice.*.$(hook) *.u_slice.*.$(hook)[*)

# Defines of the gate-level synthesis, under which the RTL keeps its
# verification hooks
GATE_DEFINES ?= HYL_GATE_HOOKS

# Synthesis of the top, flat, with the hook nets kept
# $(1) build, $(2) output folder
GATE_SYNTH = status=0; SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(MACRO_LIBS)" SYNTH_THREADS=$(SYNTH_THREADS) \
	GATE_HOOK_NETS="$(GATE_HOOK_NETS)" GATE_DEFINES="$(GATE_DEFINES)" timeout --kill-after=60 $(GATE_TIMEOUT) \
	gatesyn tools/gate_synth.tcl $(TOP) $(FILELIST) INCLUSIVE=$(inclusive_$(1)),SET_W=$(GATE_SET_W) \
	$(SDC) $(2) > $(2).log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then tail -n 20 $(2).log; \
	echo "synthesis into $(2) ended with status $$status"; exit 1; fi

# One test from X with the kit's cell models, without timing
# $(1) file list, $(2) INCLUSIVE value, $(3) seed, $(4) plusargs, $(5) log
GATE_SIM = timeout --kill-after=60 $(GATE_TIMEOUT) poppy sim -nospecify --threads 1 \
	--stop-after-errors 20 -f $(1) --top tb_top -GINCLUSIVE=$(2) -GSET_W=$(GATE_SET_W) --seed $(3) $(4) > $(5) 2>&1
