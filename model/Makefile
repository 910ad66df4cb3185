# Murphi models of the coherence protocol, the core link credits and the tag pipeline

BUILD_DIR ?= $(abspath $(CURDIR)/../build/model)
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -std=c11 -O2 -mcx16
THREADS ?= 2
TIME_LIMIT ?= 300

MODELS := hyl_protocol hyl_credits hyl_pipeline
BUILDS := inclusive noninclusive
RUNS := $(foreach m,$(MODELS),$(foreach b,$(BUILDS),$(m)-$(b))) \
  $(foreach b,$(BUILDS),hyl_protocol-$(b)-io hyl_protocol-$(b)-maintenance) \
  hyl_pipeline-inclusive-banks

# A run name is model-build or model-build-configuration, and each
# configuration sets one constant of the model
CONFIG_io := IO_RUN
CONFIG_maintenance := MAINTENANCE_RUN
CONFIG_banks := SPLIT_DATA_BANKS

# Superseded rules, each expected to fail, as model:build:rule or
# model:build:rule:configuration
OLD_RULES := \
  hyl_protocol:inclusive:OLD_WB_BUFFER_CLEAN \
  hyl_protocol:noninclusive:OLD_WB_BUFFER_CLEAN \
  hyl_protocol:inclusive:OLD_SNPONCE_CHANGES_PRESENCE:io \
  hyl_protocol:inclusive:OLD_VICTIM_KEPT_ON_READ_ERROR \
  hyl_protocol:noninclusive:OLD_SNOOP_DATA_INTO_REPLACED_WAY \
  hyl_protocol:noninclusive:OLD_VICTIM_DATA_INTO_OWN_FILL_WAY \
  hyl_protocol:inclusive:OLD_IOREADY_WITHOUT_ERROR:io \
  hyl_protocol:inclusive:OLD_SNPONCE_BUFFER_ANSWERS_I:io \
  hyl_credits:inclusive:OLD_READ_DATA_WAITS_FOR_EVICTION \
  hyl_pipeline:inclusive:OLD_NO_WAKE_MATCH_IN_FLIGHT \
  hyl_pipeline:inclusive:OLD_IO_COMMIT_IN_ORDER \
  hyl_pipeline:inclusive:OLD_NO_AGE_ORDER

.PHONY: all old clean
.SECONDEXPANSION:
all: $(addprefix $(BUILD_DIR)/,$(addsuffix .pass,$(RUNS)))

old: $(addprefix $(BUILD_DIR)/,$(addsuffix .caught,$(subst :,-,$(OLD_RULES))))

$(BUILD_DIR):
	mkdir -p $@

# Variant source: the build constant, and the old rule and configuration
# constants given set true
define variant
	@sed -e 's/^  INCLUSIVE : .*;/  INCLUSIVE : $(if $(filter inclusive,$(2)),true,false);/' \
	    $(foreach k,$(3),-e 's/^  $(k) : false;/  $(k) : true;/') $(1).m > $(4)
	@grep -q '^  INCLUSIVE : $(if $(filter inclusive,$(2)),true,false);' $(4)
	@$(foreach k,$(3),grep -q '^  $(k) : true;' $(4) && ) true
endef

# The protocol model checks progress with a liveness property. The credit and
# pipeline models restart after each round of traffic, so a stuttering state
# is a deadlock there.
deadlock = $(if $(findstring hyl_protocol,$(1)),stuck,stuttering)

define verifier
	@$(RUMUR) --quiet --deadlock-detection $(call deadlock,$(1)) --threads $(THREADS) \
	  --counterexample-trace full --output $(1).c $(1).m
	@$(CC) $(CFLAGS) -o $(1) $(1).c -lpthread
endef

$(BUILD_DIR)/%.pass: $$(word 1,$$(subst -, ,$$*)).m Makefile | $(BUILD_DIR)
	$(call variant,$(word 1,$(subst -, ,$*)),$(word 2,$(subst -, ,$*)),$(CONFIG_$(word 3,$(subst -, ,$*))),$(BUILD_DIR)/$*.m)
	$(call verifier,$(BUILD_DIR)/$*)
	@rm -f $@; start=$$(date +%s.%N); \
	timeout $(TIME_LIMIT) $(BUILD_DIR)/$* > $(BUILD_DIR)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s.%N); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(BUILD_DIR)/$*.log); \
	secs=$$(awk "BEGIN { print $$end - $$start }"); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $(BUILD_DIR)/$*.log && [ -n "$$states" ]; then \
	  printf '%-38s pass  %10s states  %6.1f s\n' $* $$states $$secs | tee $@; \
	else \
	  printf '%-38s FAIL  exit %s, see %s\n' $* $$rc $(BUILD_DIR)/$*.log; exit 1; \
	fi

$(BUILD_DIR)/%.caught: $$(word 1,$$(subst -, ,$$*)).m Makefile | $(BUILD_DIR)
	$(call variant,$(word 1,$(subst -, ,$*)),$(word 2,$(subst -, ,$*)),$(word 3,$(subst -, ,$*)) $(CONFIG_$(word 4,$(subst -, ,$*))),$(BUILD_DIR)/$*.m)
	$(call verifier,$(BUILD_DIR)/$*)
	@rm -f $@; timeout $(TIME_LIMIT) $(BUILD_DIR)/$* > $(BUILD_DIR)/$*.log 2>&1; rc=$$?; \
	what=$$(grep -m1 -A2 'error trace for' $(BUILD_DIR)/$*.log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$rc -ne 124 ] && grep -q 'error(s) found' $(BUILD_DIR)/$*.log; then \
	  printf '%s caught: %s\n' $* "$$what" | tee $@; \
	else \
	  printf '%s NOT CAUGHT (exit %s), see %s\n' $* $$rc $(BUILD_DIR)/$*.log; exit 1; \
	fi

clean:
	rm -rf $(BUILD_DIR)
