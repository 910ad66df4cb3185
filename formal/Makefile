# Formal proofs: every task of every .sby file in this folder, one line each

BUILD_DIR ?= ../build/formal
SBY ?= sby
JOBS ?= 2

MAKEFLAGS += -j$(JOBS)

SBY_FILES := $(sort $(wildcard *.sby))

# A .sby file without tasks would be skipped without a word, so it is an error
tasks_of = $(or $(shell $(SBY) --dumptasks $(1) 2>/dev/null),$(error no tasks found in $(1), or $(SBY) failed))
TASKS := $(foreach file,$(SBY_FILES),$(addprefix $(basename $(file))@,$(call tasks_of,$(file))))
RESULTS := $(addprefix $(BUILD_DIR)/,$(addsuffix .result,$(TASKS)))

.PHONY: all clean FORCE

all: $(RESULTS)
	@test -n "$(RESULTS)" || { echo "formal: no proofs found"; exit 1; }
	@cat $(RESULTS)
	@echo "formal: $$(cat $(RESULTS) | grep -c '^PASS ') of $(words $(RESULTS)) passed"
	@! grep -L '^PASS ' $(RESULTS) | grep -q .

# A task that fails still writes its line, so the others run on
$(BUILD_DIR)/%.result: FORCE
	@mkdir -p $(BUILD_DIR)
	@./report.sh $(SBY) $(word 1,$(subst @, ,$*)) $(word 2,$(subst @, ,$*)) $(BUILD_DIR) >$@.tmp
	@mv $@.tmp $@

clean:
	rm -rf $(BUILD_DIR)
