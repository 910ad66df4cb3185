# Hauyne LLC: lint, tests, elaboration check, synthesis and model checking

BUILD_DIR ?= build
FLOW_HOME ?= /opt/orfs/flow
JOBS ?= $(shell nproc)
# A wall-clock limit on each build and run, far above the longest test with
# every core busy; a hang is caught first by the testbench's cycle watchdog
TEST_TIMEOUT ?= 1800
# A subset while working: make test TESTS="t_smoke tb_tracker"
TESTS ?=
VERILATOR_JOBS ?= 2

TOP := hyl_llc_top
FILELIST := rtl/hyl_llc.f
WAIVERS := rtl/lint_waivers.vlt
SDC := syn/hyl_llc.sdc

# Shipped builds and their INCLUSIVE value
BUILDS := inc noninc
inclusive_inc := 1
inclusive_noninc := 0

# SRAM macros, read as black boxes
MACRO_LIBS := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)
MACROS := $(basename $(notdir $(MACRO_LIBS)))
MACRO_STUBS := $(abspath $(BUILD_DIR))/macros/macros.v

# Modules that synthesis keeps whole, for their flop counts
SYNTH_KEEP ?= hyl_slice

# Every row of the mutant table runs in CI (make mutants MUTANT_UNITS= MUTANT_IDS=M007 runs one)
MUTANT_UNITS ?= $(shell tail -n +2 dv/mutants/mutants.tsv | cut -f2 | sort -u)
MUTANT_IDS ?=

include tools/tools.mk
include tools/pnr.mk
include tools/gate.mk

# Verilator in place of the simulator: make test SIMULATOR=verilator
ifeq ($(SIMULATOR),verilator)
SIM_BUILD := verilator --binary --quiet --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -j $(VERILATOR_JOBS) \
	--Mdir {objdir} --top-module {top} -f {filelist} {params}
SIM_RUN := {objdir}/V{top} +verilator+seed+{seed} {plusargs}
SIM_RANDOM_INIT := +verilator+rand+reset+2
endif
export SIM_BUILD SIM_RUN SIM_RANDOM_INIT

# slang waivers are the lines "// slang -Wno-NAME: reason" of the waiver file
SLANG_WAIVERS = $(shell sed -n 's|^// slang \(-Wno-[a-z0-9-]*\):.*|\1|p' $(WAIVERS) 2>/dev/null)

.PHONY: all lint test regress elab model synth pnr pnr-all gate-test mutants coverage formal formal-quick clean
.PHONY: $(addprefix gate-test-,$(BUILDS))
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS))

all: lint test elab

$(MACRO_STUBS): $(MACRO_LIBS)
	@test -n "$(MACRO_LIBS)" || { echo "no macro Liberty files in $(FLOW_HOME)"; exit 1; }
	@echo "macro stubs: $@"
	@mkdir -p $(@D)
	@yosys -q -p "$(foreach lib,$^,read_liberty -lib $(lib);) write_verilog -blackboxes $@"

# Both builds at once, since each Verilator run takes about a minute
lint:
	$(MAKE) --no-print-directory -j 2 -O $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: $(FILELIST) $(WAIVERS) $(MACRO_STUBS)
	verilator --lint-only --quiet -Wall --top-module $(TOP) -GINCLUSIVE=$(inclusive_$*) \
		$(WAIVERS) $(MACRO_STUBS) -f $(FILELIST)
	slang -q -Wextra -Werror $(SLANG_WAIVERS) --top $(TOP) -G INCLUSIVE=$(inclusive_$*) \
		$(MACRO_STUBS) -f $(FILELIST)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: $(FILELIST) $(MACRO_STUBS)
	$(call ELAB_CHECK,$(TOP),$(FILELIST),$(inclusive_$*),$(MACRO_STUBS),$(MACROS))

# The reference model's own test runs first, since its closing line is not the suite's
test: $(BUILD_DIR)/test_ref
	$(BUILD_DIR)/test_ref
	python3 dv/run_tests.py --build-dir $(BUILD_DIR)/test --jobs $(JOBS) \
		--timeout $(TEST_TIMEOUT) --order dv/tests/durations.txt $(addprefix --only ,$(TESTS))

REF_SOURCES := dv/model/hyl_ref.c dv/model/hyl_ref_maint.c

$(BUILD_DIR)/test_ref: $(REF_SOURCES) dv/model/hyl_ref.h dv/model/test_ref.c
	mkdir -p $(@D)
	cc -std=c99 -O2 -Wall -DHYL_REF_UNIT_TEST -Idv/model -o $@ $(REF_SOURCES) dv/model/test_ref.c

# Random regression, outside CI: every random test on many seeds in both builds.
# A test the testbench does not know fails like any other. Seeds go in the
# outer loop, so a run cut short has covered every test and build alike.
REGRESS_TESTS ?= t_random_private t_random_shared t_random_io
REGRESS_SEEDS ?= 50
REGRESS_FIRST_SEED ?= 1001
REGRESS_CYCLES ?= 100000
REGRESS_JOBS ?= 2
REGRESS_TIMEOUT ?= 3600
REGRESS_LIST := $(BUILD_DIR)/regress/regress.list

regress:
	mkdir -p $(BUILD_DIR)/regress
	for seed in $$(seq $(REGRESS_FIRST_SEED) $$(( $(REGRESS_FIRST_SEED) + $(REGRESS_SEEDS) - 1 ))); do \
		for test in $(REGRESS_TESTS); do for build in $(BUILDS); do \
			echo "$$test $$build $$seed +traffic_cycles=$(REGRESS_CYCLES)"; \
		done; done; done > $(REGRESS_LIST)
	python3 dv/run_tests.py --list $(REGRESS_LIST) --build-dir $(BUILD_DIR)/regress \
		--jobs $(REGRESS_JOBS) --timeout $(REGRESS_TIMEOUT)

model:
	$(MAKE) -C model BUILD_DIR=$(abspath $(BUILD_DIR))/model

# Both builds, each synthesized twice: as built, with wide nets left to
# layout, and with the design rules of layout repair, which buffers them.
# syn/synth_report.py prints slack by unit and flops against the
# specification's 8,000 a slice, and fails on a missing or unreadable report.
SYNTH_UNITS := syn/units.tsv
SYNTH_REPAIR_SDC := syn/hyl_llc_repair.sdc
SYNTH_RUNS := $(BUILDS) $(addsuffix -repair,$(BUILDS))
# Each run takes about 6.5 GB (tools/README.rst)
SYNTH_JOBS ?= 2
.PHONY: $(addprefix synth-run-,$(SYNTH_RUNS))

# Every run goes on when another fails, and the report then names each run
# that did not finish.
synth:
	status=0; $(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) $(addprefix synth-run-,$(SYNTH_RUNS)) || status=1; \
	python3 syn/synth_report.py --units $(SYNTH_UNITS) --dir $(BUILD_DIR)/synth $(BUILDS) || status=1; \
	exit $$status

$(addprefix synth-,$(BUILDS)): synth-%:
	status=0; $(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) synth-run-$* synth-run-$*-repair || status=1; \
	python3 syn/synth_report.py --units $(SYNTH_UNITS) --dir $(BUILD_DIR)/synth $* || status=1; \
	exit $$status

$(addprefix synth-run-,$(BUILDS)): synth-run-%: $(FILELIST) $(SDC) $(SYNTH_UNITS)
	rm -rf $(BUILD_DIR)/synth/$* && mkdir -p $(BUILD_DIR)/synth/$* && date +%s > $(BUILD_DIR)/synth/$*/started
	$(call SYNTH,$(TOP),$(FILELIST),$(inclusive_$*),$(SDC),$(SYNTH_UNITS),$(BUILD_DIR)/synth/$*)
	echo "wall $$(( $$(date +%s) - $$(cat $(BUILD_DIR)/synth/$*/started) ))" > $(BUILD_DIR)/synth/$*/wall.txt

$(addprefix synth-run-,$(addsuffix -repair,$(BUILDS))): synth-run-%-repair: $(FILELIST) $(SDC) $(SYNTH_REPAIR_SDC) $(SYNTH_UNITS)
	rm -rf $(BUILD_DIR)/synth/$*-repair && mkdir -p $(BUILD_DIR)/synth/$*-repair \
		&& date +%s > $(BUILD_DIR)/synth/$*-repair/started
	$(call SYNTH,$(TOP),$(FILELIST),$(inclusive_$*),$(SDC) $(SYNTH_REPAIR_SDC),$(SYNTH_UNITS),$(BUILD_DIR)/synth/$*-repair)
	echo "wall $$(( $$(date +%s) - $$(cat $(BUILD_DIR)/synth/$*-repair/started) ))" > $(BUILD_DIR)/synth/$*-repair/wall.txt

# One slice at reduced capacity (tools/pnr.mk) of the build PNR_BUILD (inc by
# default), placed, routed, timed at both corners and proved equal to its
# RTL. Every figure is written before any is judged, and one that is missing
# fails.
PNR_FIGURES := WC_setup_wns WC_hold_wns BC_setup_wns BC_hold_wns \
	WC_setup_tns WC_hold_tns BC_setup_tns BC_hold_tns unrouted_nets drc_violations equivalence_faults \
	synthesized_reset_faults routed_reset_faults

pnr: $(FILELIST) $(PNR_CONFIG) $(PNR_SDC) syn/pnr_signoff.tcl
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR) && date +%s > $(PNR_ROOT)/started
	$(PNR_SYNTH)
	grep -ohE '\bfake(ram7?|regfile)_[0-9]+x[0-9]+\b' $(PNR_NETLIST) | sort -u | tr '\n' ' ' > $(PNR_MACRO_LIST)
	@echo "macros: $$(cat $(PNR_MACRO_LIST))"
	$(PNR_FLOW) finish
	$(PNR_SIGNOFF)
	rm -rf $(PNR_EQ_DIR) && mkdir -p $(PNR_EQ_DIR)/in
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_DIR)/in/net.v
	cp -r $(PNR_SYNTH_DIR)/stages $(PNR_EQ_DIR)/in/stages
	$(PNR_EQ_JOB)
	$(PNR_REF)
	status=0; $(PNR_EQUIV) || status=$$?; echo "equivalence_faults $$status" >> $(PNR_ROOT)/signoff.txt
	status=0; $(call PNR_GATE_SIM,$(PNR_NETLIST)) || status=$$?; \
		echo "synthesized_reset_faults $$status" >> $(PNR_ROOT)/signoff.txt
	status=0; $(call PNR_GATE_SIM,$(PNR_RESULTS)/6_final.v) || status=$$?; \
		echo "routed_reset_faults $$status" >> $(PNR_ROOT)/signoff.txt
	echo "run_time_s $$(( $$(date +%s) - $$(cat $(PNR_ROOT)/started) ))" >> $(PNR_ROOT)/signoff.txt
	@cat $(PNR_ROOT)/signoff.txt
	@awk -v figures="$(PNR_FIGURES)" '{value[$$1] = $$2} \
		END {failed = 0; count = split(figures, names, " "); \
		for (i = 1; i <= count; i++) { \
			if (!(names[i] in value)) {print "pnr: no figure for " names[i]; failed = 1} \
			else if (value[names[i]] + 0 != 0) {print "pnr: " names[i] " is " value[names[i]]; failed = 1} } \
		exit failed}' $(PNR_ROOT)/signoff.txt

# Both builds, one after the other, because a layout takes up to 9 GB
pnr-all:
	status=0; for build in $(BUILDS); do \
		$(MAKE) --no-print-directory pnr PNR_BUILD=$$build || status=1; \
	done; exit $$status

# Top-level tests on a synthesized netlist of the whole top at SET_W = 5
# (tools/gate.mk), outside CI. Each test runs with the first line of
# dv/tests/tests.list that names it in the build.
GATE_TESTS ?= t_smoke t_hit_latency t_random_shared

gate-test:
	status=0; for build in $(BUILDS); do \
		$(MAKE) --no-print-directory gate-test-$$build || status=1; \
	done; exit $$status

$(addprefix gate-test-,$(BUILDS)): gate-test-%: $(FILELIST) $(SDC) dv/gate/gate_shim.py dv/tb/tb.f
	rm -rf $(GATE_DIR)/$* && mkdir -p $(GATE_DIR)/$*
	$(call GATE_SYNTH,$*,$(GATE_DIR)/$*/synth)
	python3 dv/gate/gate_shim.py --netlist $(GATE_DIR)/$*/synth/$(TOP).v --defines rtl/include/hyl_defs.vh \
		--inclusive $(inclusive_$*) --out-netlist $(GATE_DIR)/$*/netlist.v --out-shim $(GATE_DIR)/$*/shim.sv
	{ echo +incdir+rtl/include; printf '%s\n' $(ASAP7_CELL_MODELS) dv/sram_models/*.v; \
		echo $(GATE_DIR)/$*/netlist.v; echo $(GATE_DIR)/$*/shim.sv; \
		grep -v -e '^-f ' -e '^dv/checkers/' dv/tb/tb.f; } > $(GATE_DIR)/$*/gate.f
	status=0; for test in $(GATE_TESTS); do \
		line=$$(awk -v test=$$test -v build=$* '$$1 == test && $$2 == build {print; exit}' dv/tests/tests.list); \
		if [ -z "$$line" ]; then echo "gate-test: no line for $$test in $*"; status=1; continue; fi; \
		set -- $$line; seed=$$3; shift 3; log=$(GATE_DIR)/$*/$$test.log; start=$$(date +%s); result=0; \
		$(call GATE_SIM,$(GATE_DIR)/$*/gate.f,$(inclusive_$*),$$seed,+test=$$test +seed=$$seed "$$@",$$log) \
			|| result=$$?; \
		if [ $$result -eq 0 ] && ! grep -q "TEST PASSED" $$log; then result=1; fi; \
		echo "$$test $* seed $$seed exit $$result time $$(( $$(date +%s) - start )) s" \
			| tee -a $(GATE_DIR)/$*/results.txt; \
		if [ $$result -ne 0 ]; then tail -n 20 $$log; status=1; fi; \
	done; exit $$status

mutants: dv/mutants/mutants.tsv
	python3 dv/mutants/run.py --table $< --units "$(MUTANT_UNITS)" --ids "$(MUTANT_IDS)" \
		--build-dir $(BUILD_DIR)/mutants --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

# Two of its builds at once take about 11 GB (doc/coverage.rst)
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	python3 dv/coverage.py --build-dir $(BUILD_DIR)/cov --jobs $(COVERAGE_JOBS)

formal:
	$(MAKE) -C formal BUILD_DIR=$(abspath $(BUILD_DIR))/formal

# The subset of the proofs that CI runs, in under five minutes
formal-quick:
	$(MAKE) -C formal BUILD_DIR=$(abspath $(BUILD_DIR))/formal-quick quick

clean:
	rm -rf $(BUILD_DIR) obj_dir
