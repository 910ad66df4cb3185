# Simulator, synthesis, router and equivalence commands

# Simulation
# dv/run_tests.py fills in {filelist} {top} {params} {seed} {plusargs} {objdir}.
# The simulator compiles and runs in one call, so its build step only checks
# that the test compiles. The random initial state covers the whole design.
SIM_BUILD := poppy sim --lint-only -f {filelist} --top {top} {params}
SIM_RUN := poppy sim --threads 1 --stop-after-errors 20 -f {filelist} --top {top} {params} --seed {seed} {plusargs}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module hyl_llc_top

# Elaboration check of one build
# $(1) top, $(2) file list, $(3) INCLUSIVE value, $(4) macro stubs, $(5) macro names
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches -GINCLUSIVE=$(3) \
	--ours $(4) $(addprefix --blackbox ,$(5)) -f $(2)

# Synthesis at the slow corner
# $(1) top, $(2) file list, $(3) INCLUSIVE value, $(4) SDC files, $(5) unit
# table, $(6) output folder
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
# A run is ended after SYNTH_TIMEOUT seconds. Its exit status goes to
# exit.txt whatever it is, and the report fails on any status but 0, so a run
# that the kernel killed for memory (137) or that timed out (124) fails the
# target instead of leaving a cut report behind.
SYNTH_THREADS ?= 2
SYNTH_TIMEOUT ?= 7200
SYNTH = status=0; SYNTH_KEEP="$(SYNTH_KEEP)" SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(MACRO_LIBS)" \
	SYNTH_THREADS=$(SYNTH_THREADS) timeout --kill-after=60 $(SYNTH_TIMEOUT) \
	gatesyn tools/synth.tcl $(1) $(2) $(3) "$(4)" $(5) $(6) > $(6).log 2>&1 || status=$$?; \
	echo "exit $$status" > $(6)/exit.txt; \
	if [ $$status -ne 0 ]; then tail -n 20 $(6).log; \
	echo "synthesis into $(6) ended with status $$status$$(test $$status -gt 128 \
	&& echo ", signal $$((status - 128))")$$(test $$status -eq 124 && echo ", time-out")"; exit 1; fi
