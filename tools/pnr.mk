# Layout of one slice: synthesis, the stock flow on laypnr, sign-off checks
# and the equivalence check of the routed netlist

comma := ,
space := $(empty) $(empty)

# Build of the slice: make pnr PNR_BUILD=noninc
PNR_BUILD ?= inc
PNR_DIR ?= $(BUILD_DIR)/pnr/$(PNR_BUILD)
PNR_CORES ?= 4
PNR_TOP := hyl_slice
PNR_PARAMETERS ?= SLICE_ID=0,INCLUSIVE=$(inclusive_$(PNR_BUILD)),SET_W=5
PNR_CONFIG := syn/config.mk
PNR_SDC := syn/hyl_slice.sdc

PNR_ROOT := $(abspath $(PNR_DIR))
PNR_SYNTH_DIR := $(PNR_ROOT)/synth
PNR_NETLIST := $(PNR_SYNTH_DIR)/$(PNR_TOP).v
PNR_FLOW_DIR := $(PNR_ROOT)/flow
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_EQ_DIR := $(PNR_ROOT)/eqcheck

# Synthesis reads every macro of the platform. The macros that its netlist
# holds are listed in PNR_MACRO_LIST, which the flow reads as SLICE_MACROS.
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
PNR_MACRO_LIBS := $(MACRO_LIBS)
PNR_MACRO_LIST := $(PNR_ROOT)/macros.txt

# Synthesis at the slow corner, with the flow's technology and cell LEF
PNR_SYNTH = SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(PNR_MACRO_LIBS)" SYNTH_THREADS=$(PNR_CORES) \
	TECH_LEF=$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
	SC_LEF=$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	MACRO_LEFS="$(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)" \
	gatesyn tools/pnr_synth.tcl $(PNR_TOP) $(FILELIST) $(PNR_PARAMETERS) $(PNR_SDC) $(PNR_SYNTH_DIR) \
	> $(PNR_ROOT)/synth.log 2>&1 || { tail -n 20 $(PNR_ROOT)/synth.log; exit 1; }

# The stock flow with laypnr in place of openroad
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(PNR_FLOW_DIR) \
	NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(shell command -v laypnr) \
	SYNTH_NETLIST_FILES=$(PNR_NETLIST) SLICE_MACROS="$$(cat $(PNR_MACRO_LIST))" SLICE_BUILD=$(PNR_BUILD)

# Sign-off figures of the routed design, from syn/pnr_signoff.tcl
PNR_SIGNOFF = $(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc run \
	RUN_SCRIPT=$(abspath syn/pnr_signoff.tcl) RUN_LOG_NAME_STEM=7_signoff \
	SIGNOFF_REPORT=$(PNR_ROOT)/signoff.txt

# Equivalence of the routed netlist with the RTL. eqcheck refuses inputs in
# its working folder and paths through links, so the inputs are copied one
# folder below it.
PNR_REF = gatesyn ref --top $(PNR_TOP) $(addprefix -G,$(subst $(comma), ,$(PNR_PARAMETERS))) \
	$(addprefix --lib ,$(firstword $(SYNTH_CELL_LIBS)) $(PNR_MACRO_LIBS)) \
	--findings $(PNR_EQ_DIR)/in/ref.findings -o $(PNR_EQ_DIR)/in/ref.v -f $(FILELIST)
PNR_EQUIV = (cd $(PNR_EQ_DIR) && eqcheck --config job.yaml)
PNR_EQ_JOB = sed "s|^liberty_files: LIBS|liberty_files: ['$(subst $(space),'$(comma) ',$(strip $(SYNTH_CELL_LIBS) $(PNR_MACRO_LIBS)))']|" \
	tools/pnr_eqcheck.yaml > $(PNR_EQ_DIR)/job.yaml

# Reset from unknown state on a netlist ($(1)): the kit's cell models without
# timing, the macros' own models and the slice's reset testbench
PNR_GATE_TB ?= dv/gate/tb_slice_reset.sv
ASAP7_CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
PNR_GATE_SIM = poppy sim -nospecify --threads 1 --seed 1 --top $(basename $(notdir $(PNR_GATE_TB))) \
	+incdir+rtl/include $(ASAP7_CELL_MODELS) $$(printf 'dv/sram_models/%s.v ' $$(cat $(PNR_MACRO_LIST))) \
	$(1) $(PNR_GATE_TB)
