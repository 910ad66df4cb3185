# Formal proofs: every task of every .sby file in this folder and the mutant
# proofs of equiv/, or a subset, one line each

BUILD_DIR ?= ../build/formal
SBY ?= sby
JOBS ?= 2

MAKEFLAGS += -j$(JOBS)

SBY_FILES := $(sort $(wildcard *.sby))

# A .sby file without tasks would be skipped without a word, so it is an error
tasks_of = $(or $(shell $(SBY) --dumptasks $(1) 2>/dev/null),$(error no tasks found in $(1), or $(SBY) failed))
ALL_TASKS := $(foreach file,$(SBY_FILES),$(addprefix $(basename $(file))@,$(call tasks_of,$(file))))

# Mutant rows proved equivalent to the RTL, one task each
EQUIV_ROWS := M021 M027 M035 M038 M048
EQUIV_TASKS := $(addprefix equiv@,$(EQUIV_ROWS))
ALL_TASKS += $(EQUIV_TASKS)

# The quick run, which CI takes: every unit at its smaller sizes, one fabric
# class, the read-data bound, the memory handler, the cheap covers and the
# mutant proofs that take seconds
QUICK_TASKS := hyl_fifo@depth1 hyl_fifo@depth2 hyl_fifo@depth3 hyl_fifo@depth4 hyl_fifo@depth8 \
	hyl_rr_arb@n4 hyl_rr_arb@n9 hyl_rr_arb@n16 hyl_rr_arb@n9_cover \
	hyl_fabric_ingress@depth2 hyl_fabric_ingress@depth4 hyl_fabric_ingress@depth4_cover \
	hyl_fabric@srsp hyl_fabric_match@progress \
	hyl_io_order@e4 hyl_io_order@e8 hyl_io_order@e4_cover hyl_io_bursts@b4 hyl_io_bursts@b4_cover \
	hyl_io_read@order_cover hyl_snoop_filter@set3 hyl_snoop_filter@set4 hyl_snoop_filter@set3_cover \
	hyl_mem_handler@safety hyl_mem_handler@reach \
	equiv@M021 equiv@M027 equiv@M038

# A subset by name: make FORMAL_TASKS="hyl_fifo@depth1 hyl_rr_arb@n4"
FORMAL_TASKS ?= $(ALL_TASKS)
UNKNOWN_TASKS := $(filter-out $(ALL_TASKS),$(FORMAL_TASKS))
ifneq ($(UNKNOWN_TASKS),)
$(error no such task: $(UNKNOWN_TASKS))
endif
TASKS := $(FORMAL_TASKS)
RESULTS := $(addprefix $(BUILD_DIR)/,$(addsuffix .result,$(TASKS)))

.PHONY: all quick equiv equiv-rev clean FORCE $(EQUIV_TASKS)

all: $(RESULTS)
	@test -n "$(RESULTS)" || { echo "formal: no proofs found"; exit 1; }
	@cat $(RESULTS)
	@echo "formal: $$(cat $(RESULTS) | grep -c '^PASS ') of $(words $(RESULTS)) passed"
	@! grep -L '^PASS ' $(RESULTS) | grep -q .

quick:
	@$(MAKE) --no-print-directory FORMAL_TASKS="$(QUICK_TASKS)" all

equiv:
	@$(MAKE) --no-print-directory FORMAL_TASKS="$(EQUIV_TASKS)" all

# A task that fails still writes its line, so the others run on
$(BUILD_DIR)/%.result: FORCE
	@mkdir -p $(BUILD_DIR)
	@./report.sh $(SBY) $(word 1,$(subst @, ,$*)) $(word 2,$(subst @, ,$*)) $(BUILD_DIR) >$@.tmp
	@mv $@.tmp $@

$(BUILD_DIR)/equiv@%.result: FORCE
	@mkdir -p $(BUILD_DIR)
	@python3 equiv/prove.py $* $(BUILD_DIR) >$@.tmp
	@mv $@.tmp $@

# Both builds' slices against an older revision, after a change that must keep
# the logic: make equiv-rev REV=<commit>
REV ?=
REV_DIR := $(BUILD_DIR)/rev

equiv-rev:
	@test -n "$(REV)" || { echo "equiv-rev: no REV given"; exit 1; }
	@rm -rf $(REV_DIR) && mkdir -p $(REV_DIR)/gold $(REV_DIR)/gate/dv
	@git -C .. archive $(REV) rtl dv/sram_models | tar -x -C $(REV_DIR)/gold
	@cp -r ../rtl $(REV_DIR)/gate/ && cp -r ../dv/sram_models $(REV_DIR)/gate/dv/
	@for build in 1 0; do \
		sed "s/@INCLUSIVE@/$$build/" equiv/slice_rev.ys >$(REV_DIR)/slice_rev_$$build.ys; \
		(cd $(REV_DIR) && TMPDIR=/tmp yosys -ql slice_rev_$$build.log slice_rev_$$build.ys); \
		if grep -q "Equivalence successfully proven" $(REV_DIR)/slice_rev_$$build.log; then \
			echo "PASS   slice INCLUSIVE=$$build equal to $(REV)"; \
		else echo "FAIL   slice INCLUSIVE=$$build, see $(REV_DIR)/slice_rev_$$build.log"; exit 1; fi; \
	done

# One row on its own: make equiv@M027
$(EQUIV_TASKS): %: $(BUILD_DIR)/%.result
	@cat $<
	@grep -q '^PASS ' $<

clean:
	rm -rf $(BUILD_DIR)
