# Layout of one slice at reduced capacity (OpenROAD-flow-scripts, asap7)

export DESIGN_NAME = hyl_slice
export DESIGN_NICKNAME = hyl_slice
export PLATFORM = asap7

# Synthesis runs ahead of the flow, and the make target hands its netlist in
# through SYNTH_NETLIST_FILES
export SDC_FILE = $(DESIGN_DIR)/hyl_slice.sdc

# Macros of the slice. The make target passes those that the synthesized
# netlist holds, and the list below is the inclusive build's at 32 sets.
SLICE_MACROS ?= fakeram7_256x256 fakeram7_256x32 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(SLICE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SLICE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners. The macros have a single Liberty view, so it stands
# in for both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The non-inclusive slice has about a third more cells around
# the same data macros. At 45% its global route overflowed in the channel
# between the data banks and the fill buffer, and at 40% detailed routing
# left shorts near that channel, so it gets a larger core.
SLICE_BUILD ?= inc
export CORE_UTILIZATION = $(if $(filter noninc,$(SLICE_BUILD)),36,45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Timing repair covers every failing endpoint
export TNS_END_PERCENT = 100
