# Simulator, synthesis, router and equivalence commands

# Simulation
# dv/run_tests.py fills in {filelist} {top} {params} {seed} {plusargs} {objdir}.
# The simulator compiles and runs in one call, so its build step only checks
# that the test compiles. The random initial state covers the whole design.
SIM_BUILD := poppy sim --lint-only --build-threads 1 -f {filelist} --top {top} {params}
SIM_RUN := poppy sim --threads 1 --build-threads 1 --stop-after-errors 20 -f {filelist} --top {top} {params} --seed {seed} {plusargs}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module hyl_llc_top

# Elaboration check of one build
# $(1) top, $(2) file list, $(3) INCLUSIVE value, $(4) macro stubs, $(5) macro names
# The netlist that --elab writes must hold nothing of the code under HYL_SIM:
# no task or event, no system call or delay, and none of the names declared
# there outside a task body (SIM_NAMES reads them from the RTL next to the file
# list). The writer starts its always @* blocks with an initial of its own
# (_go_), which is let through. A netlist that is missing or cut short fails,
# and so does an empty list of names, because the check would then look for
# nothing.
ELAB_DIR = $(BUILD_DIR)/elab
ELAB_CHECK = netlist=$(ELAB_DIR)/$(1)-$(3).v; names=$(ELAB_DIR)/$(1)-$(3).names; \
	mkdir -p $(ELAB_DIR) && rm -f $$netlist $$names $$netlist.found $$netlist.constructs || exit 1; \
	gatesyn lint --top $(1) --rules chip --no-latches -GINCLUSIVE=$(3) \
	--ours $(4) $(addprefix --blackbox ,$(5)) -f $(2) --elab $$netlist || exit 1; \
	test -s $$netlist && grep -q '^module ' $$netlist && test "$$(tail -n 1 $$netlist)" = endmodule \
	|| { echo "elab: $$netlist is missing or incomplete"; exit 1; }; \
	$(call SIM_NAMES,$(dir $(2))) > $$names; \
	test -s $$names || { echo "elab: no simulation-only names found below $(dir $(2))"; exit 1; }; \
	status=0; grep -n -w -F -f $$names $$netlist > $$netlist.found || status=$$?; \
	test $$status -le 1 || { echo "elab: cannot search $$netlist"; exit 1; }; \
	status=0; grep -n -E '^[[:space:]]*(event|task|function|initial|fork|wait|force|real|realtime|time)\b|\$$[a-z_]+[[:space:]]*[(;]|\#[[:space:]]*[0-9(]|->' \
	$$netlist > $$netlist.constructs || status=$$?; \
	test $$status -le 1 || { echo "elab: cannot search $$netlist"; exit 1; }; \
	status=0; grep -v -E "^[0-9]+:[[:space:]]*initial _go_ <= 1'h0;$$" $$netlist.constructs >> $$netlist.found || status=$$?; \
	test $$status -le 1 || { echo "elab: cannot search $$netlist"; exit 1; }; \
	if [ -s $$netlist.found ]; then head -n 20 $$netlist.found; \
	echo "elab: $$netlist holds simulation-only code ($$(wc -l < $$netlist.found) lines)"; exit 1; fi; \
	echo "elab: $$netlist holds none of the $$(wc -l < $$names) simulation-only names"

# Names declared under `ifdef HYL_SIM in the .v and .vh files below $(1):
# tasks, functions, events and variables, but not the locals of a task body
SIM_NAMES = find $(1) -name '*.v' -o -name '*.vh' | sort | xargs awk ' \
	FNR == 1 { depth = 0; body = 0 } \
	/^[ \t]*`ifdef[ \t]+HYL_SIM([ \t]|$$)/ && !depth { depth = 1; next } \
	depth && /^[ \t]*`if(n)?def/ { depth++; next } \
	depth == 1 && /^[ \t]*`els/ { depth = 0; next } \
	depth && /^[ \t]*`endif/ { depth--; next } \
	!depth { next } \
	{ line = $$0; sub(/\/\/.*/, "", line) } \
	line ~ /^[ \t]*end(task|function)/ { body = 0; next } \
	line ~ /^[ \t]*(task|function)[ \t]/ { sub(/^[ \t]*(task|function)[ \t]+((automatic|static)[ \t]+)?/, "", line); \
		gsub(/\[[^]]*\]/, "", line); sub(/^[ \t]*(integer|signed|reg)?[ \t]*/, "", line); \
		match(line, /^[A-Za-z_][A-Za-z0-9_]*/); if (RLENGTH > 0) print substr(line, 1, RLENGTH); body = 1; next } \
	body { next } \
	line ~ /^[ \t]*(event|integer|real|realtime|time|reg|wire|localparam)[ \t]/ { \
		sub(/^[ \t]*[a-z]+[ \t]+/, "", line); gsub(/\[[^]]*\]/, "", line); sub(/^(signed|unsigned)[ \t]+/, "", line); \
		sub(/;.*/, "", line); count = split(line, parts, ","); \
		for (i = 1; i <= count; i++) { name = parts[i]; sub(/=.*/, "", name); gsub(/[ \t]/, "", name); \
			if (name ~ /^[A-Za-z_][A-Za-z0-9_]*$$/) print name } }' | sort -u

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
