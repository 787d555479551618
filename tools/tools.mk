# =============================================================================
# tools.mk : commands of the team's synthesis, layout, simulation and proofs
# =============================================================================

SYNTH          := gatesyn
EQCHECK        := eqcheck
SIM_RECORD     := poppy
PNR_OPENROAD   := /usr/local/bin/laypnr
PNR_CORES      ?= 4
ASAP7_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
TOOLS_REQUIRED := $(SYNTH) $(SIM_RECORD) $(EQCHECK)

# Structural check and synthesis
# The macro models are read as trusted sources and kept as black boxes.
# Synthesis takes the slow corner and RVT cells, with the macros last because
# the first library sets the units. A build_enum of - leaves the top's
# parameters at their defaults, and a unit run keeps its staged netlists for
# the equivalence check.
ELAB_MACROS   = $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))
SYNTH_LIBS   := $(sort $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))
SYNTH_MACROS := $(addprefix $(ASAP7_LIB_DIR)/,fakeram7_2048x39.lib fakeram7_128x64.lib fakeram_512x8.lib \
	fakeram7_256x32.lib fakeram7_256x256.lib)

# $(call elab_check,build,log), and for a top without builds, with or without
# macros, $(call elab_check_macros,top,file_list,log) or elab_check_top
elab_check        = $(SYNTH) lint --top $(TOP) --rules chip --no-latches \
	-G BUILD=dmp_pkg::$(BUILD_ENUM_$(1)) $(ELAB_MACROS) -f $(RTL_LIST_$(1)) > $(2) 2>&1
elab_check_top    = $(SYNTH) lint --top $(1) --rules chip --no-latches -f $(2) > $(3) 2>&1
elab_check_macros = $(SYNTH) lint --top $(1) --rules chip --no-latches $(ELAB_MACROS) -f $(2) > $(3) 2>&1

# $(call synth_run,top,build_enum,file_list,out_dir) and pnr_synth for a unit
synth_run     = TMPDIR=/tmp $(SYNTH) tools/synth.tcl full $(1) $(2) $(3) \
	$(SDC) $(4) $(SYNTH_LIBS) $(SYNTH_MACROS) > $(4)/synth.log 2>&1
pnr_synth     = TMPDIR=/tmp $(SYNTH) tools/synth.tcl unit $(1) $(2) $(3) \
	$(SDC) $(4) $(SYNTH_LIBS) $(SYNTH_MACROS) > $(4)/synth.log 2>&1
synth_summary = python3 tools/synth_summary.py $(1)/synth.log > $(1)/summary.txt

# The stock flow runs in the run's own work folder with the router as its
# OpenROAD executable. $(call pnr_flow,run,top,netlist,work_dir)
pnr_flow = $(MAKE) --no-print-directory -C $(4) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) \
	SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4)) \
	OPENROAD_EXE=$(PNR_OPENROAD) NUM_CORES=$(PNR_CORES) > $(4)/flow.log 2>&1

# Regression
# SIMULATORS picks a subset, and the word record stands for the simulator of
# record. TIMEOUT is in seconds per build or run. LONG_TESTS=skip leaves out
# the long target runs marked record. Coverage is counted in Verilator only.
# $(call cover_tests,out_dir,options,only)
SIMULATORS     ?= poppy verilator
TIMEOUT        ?=
LONG_TESTS     ?= run

run_tests = python3 tools/run_tests.py $(TEST_LIST) --out $(1) --jobs $(JOBS) $(if $(ONLY),--only '$(ONLY)') \
	$(if $(filter skip,$(LONG_TESTS)),--skip-long) \
	--simulators '$(patsubst record,$(SIM_RECORD),$(SIMULATORS))' $(if $(TIMEOUT),--timeout $(TIMEOUT)) \
	--results $(1)/results.tsv
cover_tests = python3 tools/run_tests.py $(TEST_LIST) --out $(1) --jobs $(JOBS) $(if $(3),--only '$(3)') \
	--simulators verilator --verilator-options '$(2)' --coverage $(1)/data \
	$(if $(TIMEOUT),--timeout $(TIMEOUT)) --results $(1)/results.tsv

# Equivalence
# Each spec is name:top:build_enum:file_list:netlist:stages. EQ_GOLDEN_X and
# EQ_FAULT are described in README.rst.
EQ_BUDGET      ?= 1800
EQ_THREADS     ?= 2
EQ_FAULT       ?=
EQ_GOLDEN_X    ?= free

# $(call equiv_run,out_dir,specs), and eq_spec for a layout run
equiv_run = python3 tools/eqcheck_run.py --out $(1) --summary $(1)/summary.txt \
	--gatesyn $(SYNTH) --eqcheck $(EQCHECK) --budget $(EQ_BUDGET) --threads $(EQ_THREADS) --golden-x $(EQ_GOLDEN_X) \
	$(if $(EQ_FAULT),--fault) \
	$(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACROS)) $(foreach spec,$(2),--run '$(spec)')
eq_spec = $(1):$(call pnr_top,$(1)):$(call pnr_enum,$(1)):$(call pnr_list,$(1)):$(call eq_routed,$(1)):$(PNR_DIR)/$(1)/synth/stages

# The units of the layout table, and the whole tops as runs eoc, eoc_small,
# cf and mc, synthesized as for layout and proved without it. EQ_SYNTH_RUNS
# picks a subset. Synthesis and reference read one copy of the sources, taken
# before synthesis, so that edits of the RTL meanwhile cannot set them apart.
EQ_SYNTH_DIR    := $(BUILD_DIR)/equiv_synth
EQ_SYNTH_TABLE   = $(PNR_TABLE) eoc:$(TOP):large eoc_small:$(TOP):small cf:$(CF_TOP):cf mc:$(MC_TOP):mc
EQ_SYNTH_RUNS   ?= $(call table_runs,$(EQ_SYNTH_TABLE))
EQ_SYNTH_ONE_DIR = $(EQ_SYNTH_DIR)/$(EQ_SYNTH_ONE)
eq_synth_field   = $(call table_field,$(EQ_SYNTH_TABLE),$(1),$(2))
eq_synth_enum    = $(call run_enum,$(call eq_synth_field,$(1),3))
eq_synth_spec    = $(1):$(call eq_synth_field,$(1),2):$(call eq_synth_enum,$(1)):$(EQ_SYNTH_DIR)/$(1)/sources.f:$(EQ_SYNTH_DIR)/$(1)/synth/$(call eq_synth_field,$(1),2).v:$(EQ_SYNTH_DIR)/$(1)/synth/stages

.PHONY: equiv-synth equiv-synth-one

equiv-synth: filelists
	@set -e; for run in $(EQ_SYNTH_RUNS); do \
	  $(MAKE) --no-print-directory EQ_SYNTH_ONE=$$run equiv-synth-one; \
	done
	@$(call equiv_run,$(EQ_SYNTH_DIR)/proofs,$(foreach run,$(EQ_SYNTH_RUNS),$(call eq_synth_spec,$(run))))

equiv-synth-one:
	@test -n "$(call eq_synth_field,$(EQ_SYNTH_ONE),2)" || { echo "equiv-synth: no run named $(EQ_SYNTH_ONE)"; exit 1; }
	@rm -rf $(EQ_SYNTH_ONE_DIR)
	@mkdir -p $(EQ_SYNTH_ONE_DIR)/synth $(EQ_SYNTH_ONE_DIR)/rtl
	@for source in $(call list_files,$(RUN_LIST_$(call eq_synth_field,$(EQ_SYNTH_ONE),3))); do \
	  cp $$source $(EQ_SYNTH_ONE_DIR)/rtl/ || exit 1; \
	  echo $(abspath $(EQ_SYNTH_ONE_DIR))/rtl/$$(basename $$source) >> $(EQ_SYNTH_ONE_DIR)/sources.f; \
	done
	@echo "synthesis of $(EQ_SYNTH_ONE)"
	@$(call pnr_synth,$(call eq_synth_field,$(EQ_SYNTH_ONE),2),$(call eq_synth_enum,$(EQ_SYNTH_ONE)),$(EQ_SYNTH_ONE_DIR)/sources.f,$(EQ_SYNTH_ONE_DIR)/synth) || \
	  { tail -20 $(EQ_SYNTH_ONE_DIR)/synth/synth.log; exit 1; }

# Gate level
# Each block's netlist comes from one synth run, the large build for the EOC,
# and is synthesized again only when an input is newer. The testbench
# instantiates the block by its own name, so the netlist's top is renamed and
# held by a shell in dv/gl.
GL_DIR        := $(BUILD_DIR)/gatelevel
GL_TIMEOUT    ?= 1200
GL_CELL_DIR   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS      := $(sort $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GL_CELL_DIR)/empty.v
GL_ALL_BLOCKS := eoc cf mc
GL_BLOCKS     := $(filter $(GL_ALL_BLOCKS),$(SIGNOFF_BLOCKS))
GL_TOP_eoc    := $(TOP)
GL_TOP_cf     := $(CF_TOP)
GL_TOP_mc     := $(MC_TOP)
GL_BUILD_eoc  := large
gl_build       = $(or $(GL_BUILD_$(1)),$(1))
gl_synth_dir   = $(BUILD_DIR)/synth/$(call gl_build,$(1))
gl_netlist     = $(GL_DIR)/$(GL_TOP_$(1))_netlist.v
GL_NETLISTS   := $(foreach block,$(GL_BLOCKS),$(call gl_netlist,$(block)))

define gl_rules
$(call gl_synth_dir,$(1))/$(GL_TOP_$(1)).v: $(RUN_LIST_$(call gl_build,$(1))) $(call list_files,$(RUN_LIST_$(call gl_build,$(1)))) $(SDC) tools/synth.tcl
	@mkdir -p $(call gl_synth_dir,$(1))
	@echo "synth $(call gl_build,$(1))"
	@if ! $(call synth_run,$(GL_TOP_$(1)),$(call run_enum,$(call gl_build,$(1))),$(RUN_LIST_$(call gl_build,$(1))),$(call gl_synth_dir,$(1))); then \
	  rm -f $$@; tail -20 $(call gl_synth_dir,$(1))/synth.log; exit 1; \
	fi
	@$(call synth_summary,$(call gl_synth_dir,$(1)))
	@test -s $$@ || { echo "synthesis wrote no netlist $$@"; exit 1; }

$(call gl_netlist,$(1)): $(call gl_synth_dir,$(1))/$(GL_TOP_$(1)).v
	@mkdir -p $(GL_DIR)
	@sed '0,/^module $(GL_TOP_$(1))(/s//module $(GL_TOP_$(1))_netlist(/' $$< > $$@.tmp
	@test "$$$$(grep -c '^module ' $$@.tmp)" = 1 && grep -q '^module $(GL_TOP_$(1))_netlist(' $$@.tmp || \
	  { rm -f $$@.tmp; echo "$$<: expected one module $(GL_TOP_$(1))"; exit 1; }
	@mv $$@.tmp $$@
endef
$(foreach block,$(GL_ALL_BLOCKS),$(eval $(call gl_rules,$(block))))

gatelevel_run = python3 tools/run_tests.py dv/gl/tests.list --out $(GL_DIR) --jobs $(JOBS) --timeout $(GL_TIMEOUT) \
	$(if $(ONLY),--only '$(ONLY)') --results $(GL_DIR)/results.tsv \
	$(foreach block,$(GL_BLOCKS),--netlist $(block)=$(call gl_netlist,$(block))) $(foreach cell,$(GL_CELLS),--library $(cell))
