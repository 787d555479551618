# =============================================================================
# pnr.mk : commands of the unit synthesis and the layout flow
# =============================================================================

PNR_OPENROAD   := /usr/local/bin/laypnr
PNR_CORES      ?= 4

# -----------------------------------------------------------------------------
# Unit synthesis
# -----------------------------------------------------------------------------
# One unit as top, at its build or with its defaults, with the staged netlists
# kept for the equivalence check. $(call pnr_synth,top,build_enum,list,dir)
pnr_synth = TMPDIR=/tmp $(SYNTH) tools/synth.tcl unit $(1) $(2) $(3) $(SDC) $(4) \
	$(SYNTH_LIBS) $(SYNTH_MACROS) > $(4)/synth.log 2>&1

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The stock flow runs in the run's own work folder with the router as its
# OpenROAD executable. $(call pnr_flow,run,top,netlist,work_dir)
pnr_flow = $(MAKE) --no-print-directory -C $(4) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) \
	SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4)) \
	OPENROAD_EXE=$(PNR_OPENROAD) NUM_CORES=$(PNR_CORES) > $(4)/flow.log 2>&1

