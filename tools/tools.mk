# =============================================================================
# tools.mk : commands of the team's synthesis and simulation tools
# =============================================================================

SYNTH          := gatesyn
ASAP7_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# -----------------------------------------------------------------------------
# Structural check
# -----------------------------------------------------------------------------
# The macro models are read as trusted sources and kept as black boxes.
ELAB_MACROS     = $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

# $(call elab_check,build,log)
elab_check = $(SYNTH) lint --top $(TOP) --rules chip --no-latches \
	-G BUILD=dmp_pkg::$(BUILD_ENUM_$(1)) $(ELAB_MACROS) -f $(RTL_LIST_$(1)) > $(2) 2>&1

# $(call elab_check_top,top,file_list,log) for a top without builds or macros
elab_check_top = $(SYNTH) lint --top $(1) --rules chip --no-latches -f $(2) > $(3) 2>&1

# $(call elab_check_macros,top,file_list,log) for a top without builds, with macros
elab_check_macros = $(SYNTH) lint --top $(1) --rules chip --no-latches $(ELAB_MACROS) -f $(2) > $(3) 2>&1

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Slow corner, RVT, macros last because the first library sets the units.
SYNTH_LIBS     := $(sort $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))
SYNTH_MACROS   := $(addprefix $(ASAP7_LIB_DIR)/,fakeram7_2048x39.lib fakeram7_128x64.lib fakeram_512x8.lib \
	fakeram7_256x32.lib fakeram7_256x256.lib)

# A build_enum of - leaves the top's parameters at their defaults.
# $(call synth_run,top,build_enum,file_list,out_dir)
synth_run = TMPDIR=/tmp $(SYNTH) tools/synth.tcl full $(1) $(2) $(3) \
	$(SDC) $(4) $(SYNTH_LIBS) $(SYNTH_MACROS) > $(4)/synth.log 2>&1

synth_summary = python3 tools/synth_summary.py $(1)/synth.log > $(1)/summary.txt

# -----------------------------------------------------------------------------
# Regression
# -----------------------------------------------------------------------------
# SIMULATORS picks a subset, and the word record stands for the simulator of
# record. TIMEOUT is in seconds per build or run.
SIM_RECORD     := poppy
SIMULATORS     ?= poppy verilator
TIMEOUT        ?=

run_tests = python3 tools/run_tests.py $(TEST_LIST) --out $(1) --jobs $(JOBS) $(if $(ONLY),--only '$(ONLY)') \
	--simulators '$(patsubst record,$(SIM_RECORD),$(SIMULATORS))' $(if $(TIMEOUT),--timeout $(TIMEOUT)) \
	--results $(1)/results.tsv

# Coverage is counted in Verilator only. $(call cover_tests,out_dir,options,only)
cover_tests = python3 tools/run_tests.py $(TEST_LIST) --out $(1) --jobs $(JOBS) $(if $(3),--only '$(3)') \
	--simulators verilator --verilator-options '$(2)' --coverage $(1)/data \
	$(if $(TIMEOUT),--timeout $(TIMEOUT)) --results $(1)/results.tsv

TOOLS_REQUIRED := $(SYNTH) poppy
