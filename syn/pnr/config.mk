# =============================================================================
# config.mk : layout settings of every unit on ASAP7
# =============================================================================
# The unit, its netlist and its work folder come from the make call:
# DESIGN_NAME, DESIGN_NICKNAME, SYNTH_NETLIST_FILES and WORK_HOME.

LAYOUT_DIR := $(dir $(DESIGN_CONFIG))

export PLATFORM          = asap7
export SDC_FILE          = $(LAYOUT_DIR)dmp_layout.sdc

# Macros
MACROS                   = fakeram7_2048x39 fakeram7_128x64 fakeram_512x8 \
                           fakeram7_256x32 fakeram7_256x256

export ADDITIONAL_LEFS   = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

# Corners
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The 2048 x 39 ring macro (167 um) and the 256 x 32 chip buffer macro (42 um)
# are tall and narrow, so a netlist that holds one gets a core twice as tall
# as wide and more room around the macro.
TALL_MACRO              := $(if $(SYNTH_NETLIST_FILES),$(shell grep -l -e fakeram7_2048x39 -e fakeram7_256x32 $(SYNTH_NETLIST_FILES)))

export CORE_UTILIZATION  = $(if $(TALL_MACRO),30,40)
export CORE_ASPECT_RATIO = $(if $(TALL_MACRO),2,1)
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Repair
# The margins cover the step from global-route estimates to extracted wires.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20
export TNS_END_PERCENT    = 100

# Hooks
export PRE_CTS_TCL           = $(LAYOUT_DIR)pre_cts.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff.tcl
