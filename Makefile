# =============================================================================
# Makefile : lint, regression, structural check and synthesis
# =============================================================================

TOP          := dmp_eoc
BUILDS       := large small
BUILD_DIR    ?= build
JOBS         ?= $(shell nproc)
ONLY         ?=

RTL_LIST_large := rtl/dmp_eoc_large.f
RTL_LIST_small := rtl/dmp_eoc_small.f
CF_TOP         := dmp_cluster_finder
CF_LIST        := rtl/dmp_cluster_finder.f
CF_SOURCES     := rtl/dmp_cluster_finder.sv $(wildcard rtl/dmp_cf_*.sv)
MC_TOP         := dmp_concentrator
MC_LIST        := rtl/dmp_concentrator.f
MC_SOURCES     := rtl/dmp_concentrator.sv $(wildcard rtl/dmp_mc_*.sv)
TT_TOP         := dmp_track_trigger
TT_LIST        := rtl/dmp_track_trigger.f
TT_SOURCES     := rtl/dmp_track_trigger.sv $(wildcard rtl/dmp_tt_*.sv)
EOC_SOURCES    := $(filter-out $(CF_SOURCES) $(MC_SOURCES) $(TT_SOURCES),$(wildcard rtl/*.sv))
MODEL_LIST     := rtl/macros/models.f
TEST_LIST      := dv/tests/tests.list
SDC            := syn/dmp_eoc.sdc

# Values of dmp_pkg::build_e. Verilator's -G takes the encoding, not the name.
BUILD_ENUM_large := BUILD_LARGE
BUILD_ENUM_small := BUILD_SMALL
BUILD_BITS_large := 1'b0
BUILD_BITS_small := 1'b1

# Builds of the run tables of synth, pnr and equiv-synth, each with its file
# list and block. A unit of the EOC without a build parameter runs as build
# any, and the cluster finder, which has no builds, as build cf. Build
# cf_layout adds the layout units of the cluster finder in syn/pnr. The
# concentrator has no builds either and runs as build mc, and the track
# trigger as build tt.
RUN_LIST_large     := $(RTL_LIST_large)
RUN_LIST_small     := $(RTL_LIST_small)
RUN_LIST_any       := $(RTL_LIST_large)
RUN_LIST_cf        := $(CF_LIST)
RUN_LIST_cf_layout := syn/pnr/dmp_cf_table_walk.f
RUN_BLOCK_large     := eoc
RUN_BLOCK_small     := eoc
RUN_BLOCK_any       := eoc
RUN_BLOCK_cf        := cf
RUN_BLOCK_cf_layout := cf
RUN_LIST_mc        := $(MC_LIST)
RUN_BLOCK_mc       := mc
RUN_LIST_tt        := $(TT_LIST)
RUN_BLOCK_tt       := tt

# SIGNOFF_BLOCKS picks the blocks of synth, pnr, equiv-synth and gatelevel,
# for example SIGNOFF_BLOCKS=cf. The layout flow has a variable BLOCKS of its
# own, which a command line passes on to it, so the name is not shortened.
SIGNOFF_BLOCKS ?= eoc cf mc tt

table_field = $(word $(3),$(subst :, ,$(filter $(2):%,$(1))))
table_runs  = $(foreach entry,$(1),$(if $(filter $(RUN_BLOCK_$(word 3,$(subst :, ,$(entry)))),$(SIGNOFF_BLOCKS)),$(word 1,$(subst :, ,$(entry)))))
run_enum    = $(or $(BUILD_ENUM_$(1)),-)

list_files    = $(shell sed -e 's@//.*@@' -e 's/\#.*//' $(1))
MACRO_MODELS := $(call list_files,$(MODEL_LIST))

include tools/tools.mk

VERILATOR_LINT = verilator --lint-only -Wall dv/lint/waivers.vlt
SLANG_LINT     = slang --quiet -Wextra -Werror -f dv/lint/slang.f

.PHONY: all ci lint test elab synth mutants coverage formal filelists clean print-tools model

all: lint test elab

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The regression runs in the simulator of record, and the coverage run then
# builds and runs the same tests in Verilator, so each test still runs in
# both simulators.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test SIMULATORS=record
	$(MAKE) coverage
	$(MAKE) mutants
	$(MAKE) formal

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
# Every file named must exist and every RTL file must be named, so that a unit
# that lands without its list entry fails here. The sources of the cluster
# finder and of the concentrator are listed in their own file lists only.
filelists:
	@for list in $(RTL_LIST_large) $(RTL_LIST_small) $(MODEL_LIST) $(CF_LIST) $(MC_LIST) $(TT_LIST); do \
	  test -f $$list || { echo "missing file list $$list"; exit 1; }; \
	  for source in $$(sed -e 's@//.*@@' $$list); do \
	    test -f $$source || { echo "$$list: $$source is missing"; exit 1; }; \
	  done; \
	done
	@for source in $(EOC_SOURCES); do \
	  for list in $(RTL_LIST_large) $(RTL_LIST_small); do \
	    grep -qx "$$source" $$list || { echo "$$list: $$source is not listed"; exit 1; }; \
	  done; \
	done
	@for source in $(CF_SOURCES); do \
	  grep -qx "$$source" $(CF_LIST) || { echo "$(CF_LIST): $$source is not listed"; exit 1; }; \
	done
	@for source in $(MC_SOURCES); do \
	  grep -qx "$$source" $(MC_LIST) || { echo "$(MC_LIST): $$source is not listed"; exit 1; }; \
	done
	@for source in $(TT_SOURCES); do \
	  grep -qx "$$source" $(TT_LIST) || { echo "$(TT_LIST): $$source is not listed"; exit 1; }; \
	done
	@for source in rtl/macros/*.sv; do \
	  grep -qx "$$source" $(MODEL_LIST) || { echo "$(MODEL_LIST): $$source is not listed"; exit 1; }; \
	done
	@echo "file lists complete"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: filelists
	@set -e; $(foreach build,$(BUILDS), \
	  echo "lint $(build): Verilator"; \
	  $(VERILATOR_LINT) -f $(RTL_LIST_$(build)) -f $(MODEL_LIST) --top-module $(TOP) \
	    "-GBUILD=$(BUILD_BITS_$(build))"; \
	  echo "lint $(build): slang"; \
	  $(SLANG_LINT) -f $(RTL_LIST_$(build)) -f $(MODEL_LIST) --top $(TOP) \
	    -G BUILD=dmp_pkg::$(BUILD_ENUM_$(build));)
	@echo "lint cluster finder: Verilator"
	@$(VERILATOR_LINT) -f $(CF_LIST) --top-module $(CF_TOP)
	@echo "lint cluster finder: slang"
	@$(SLANG_LINT) -f $(CF_LIST) --top $(CF_TOP)
	@echo "lint concentrator: Verilator"
	@$(VERILATOR_LINT) -f $(MC_LIST) -f $(MODEL_LIST) --top-module $(MC_TOP)
	@echo "lint concentrator: slang"
	@$(SLANG_LINT) -f $(MC_LIST) -f $(MODEL_LIST) --top $(MC_TOP)
	@echo "lint: register header"
	@cc -std=c11 -Wall -Werror -fsyntax-only -Isw sw/regs_check.c

# -----------------------------------------------------------------------------
# Regression
# -----------------------------------------------------------------------------
test: filelists
	$(call run_tests,$(BUILD_DIR)/test)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Verilator runs the test list with line, branch and user coverage. The
# summary fails under COVER_GOAL percent of RTL lines or branches, or on a
# cover point of the test plan that no run hits. Failed tests fail it too. The
# target tests only measure figures and are left out to keep the run short.
# So is the chained test of the EOC and the cluster finder, whose build with
# coverage takes over ten minutes; both blocks are covered by their own tests.
COVER_DIR     := $(BUILD_DIR)/coverage
COVER_GOAL    ?= 90
COVER_ONLY    ?= ^(?!.*(target|chain))
COVER_OPTIONS := --coverage-line --coverage-user dv/coverage/coverage.vlt

coverage: filelists
	@rm -rf $(COVER_DIR)/data $(COVER_DIR)/logs $(COVER_DIR)/report
	@status=0; \
	$(call cover_tests,$(COVER_DIR),$(COVER_OPTIONS),$(or $(ONLY),$(COVER_ONLY))) || status=1; \
	python3 dv/coverage/summary.py --data $(COVER_DIR)/data --logs $(COVER_DIR)/logs \
	  --out $(COVER_DIR)/report --exclusions dv/coverage/exclusions.tsv \
	  --plan doc/verification.rst --goal $(COVER_GOAL) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# MUTANTS names rows to run, by default those of the units in CI.
MUTANTS ?=

mutants: filelists
	dv/mutants/run.sh -o $(BUILD_DIR)/mutants -j $(JOBS) $(MUTANTS)

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------
# Every task of every job file must pass. A failed, undecided or timed-out task
# fails the target.
FORMAL_DIR  := $(BUILD_DIR)/formal
FORMAL_JOBS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

formal:
	@test -n "$(FORMAL_JOBS)" || { echo "no proof job files in dv/formal"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@status=0; for job in $(FORMAL_JOBS); do \
	  echo "formal $$job"; \
	  TMPDIR=/tmp sby -f -j 2 --prefix $(FORMAL_DIR)/$$job dv/formal/$$job.sby \
	    > $(FORMAL_DIR)/$$job.log 2>&1 || status=1; \
	  grep "DONE" $(FORMAL_DIR)/$$job.log || { tail -20 $(FORMAL_DIR)/$$job.log; status=1; }; \
	done; exit $$status

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------
# The Murphi models of the uplink protocol are checked with rumur. An error, a
# deadlock, a failed liveness property or a run past five minutes fails the
# target. Not part of ci.
model:
	dv/model/run.sh -o $(BUILD_DIR)/model -t 300

# -----------------------------------------------------------------------------
# Structural check
# -----------------------------------------------------------------------------
# Latches, combinational loops, undriven and multiply driven nets fail.
elab: filelists
	@mkdir -p $(BUILD_DIR)/elab
	@set -e; $(foreach build,$(BUILDS), \
	  echo "elab $(build)"; \
	  if ! $(call elab_check,$(build),$(BUILD_DIR)/elab/$(build).log); then \
	    cat $(BUILD_DIR)/elab/$(build).log; exit 1; \
	  fi; \
	  grep -i "warning" $(BUILD_DIR)/elab/$(build).log || true;)
	@echo "elab cluster finder"
	@if ! $(call elab_check_top,$(CF_TOP),$(CF_LIST),$(BUILD_DIR)/elab/cluster_finder.log); then \
	  cat $(BUILD_DIR)/elab/cluster_finder.log; exit 1; \
	fi
	@grep -i "warning" $(BUILD_DIR)/elab/cluster_finder.log || true
	@echo "elab concentrator"
	@if ! $(call elab_check_macros,$(MC_TOP),$(MC_LIST),$(BUILD_DIR)/elab/concentrator.log); then \
	  cat $(BUILD_DIR)/elab/concentrator.log; exit 1; \
	fi
	@grep -i "warning" $(BUILD_DIR)/elab/concentrator.log || true
	@echo "elab track trigger"
	@if ! $(call elab_check_macros,$(TT_TOP),$(TT_LIST),$(BUILD_DIR)/elab/track_trigger.log); then \
	  cat $(BUILD_DIR)/elab/track_trigger.log; exit 1; \
	fi
	@grep -i "warning" $(BUILD_DIR)/elab/track_trigger.log || true

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Each run lays out one unit of one build from the same config and SDC, as
# name:top:build. Units without a build parameter are the same in both
# builds and run once (build any). The cluster finder and the concentrator
# synthesize past the cell limit of one run, so they are laid out unit by unit
# too, the cluster finder with its table and walk as one unit. A run fails on a missing report or a miss of any
# figure, and the summary prints every run. Not part of ci.
PNR_DIR    := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_TABLE  := regfile:dmp_regfile:large \
              regfile_small:dmp_regfile:small \
              extractor:dmp_edge_extractor:any \
              deskew:dmp_deskew:any \
              assembler:dmp_word_assembler:any \
              buffer:dmp_latency_buffer:large \
              buffer_small:dmp_latency_buffer:small \
              matcher:dmp_trigger_matcher:large \
              matcher_small:dmp_trigger_matcher:small \
              builder:dmp_event_builder:large \
              builder_small:dmp_event_builder:small \
              inj_cal:dmp_inj_cal:large \
              inj_cal_small:dmp_inj_cal:small \
              timebase:dmp_timebase:large \
              timebase_small:dmp_timebase:small \
              xing_table:dmp_slot_store:large \
              xing_table_small:dmp_slot_store:small \
              cf_input:dmp_cf_input:cf \
              cf_table_walk:dmp_cf_table_walk:cf_layout \
              cf_encode:dmp_cf_encode:cf \
              cf_output:dmp_cf_output:cf \
              cf_regfile:dmp_cf_regfile:cf \
              mc_rx:dmp_mc_rx:mc \
              mc_buffer:dmp_mc_chip_buffer:mc \
              mc_trigger:dmp_mc_trigger:mc \
              mc_merge:dmp_mc_merge:mc \
              mc_framer:dmp_mc_framer:mc \
              mc_link:dmp_mc_link:mc \
              mc_regfile:dmp_mc_regfile:mc
PNR_RUNS   ?= $(call table_runs,$(PNR_TABLE))

pnr_top     = $(call table_field,$(PNR_TABLE),$(1),2)
pnr_build   = $(call table_field,$(PNR_TABLE),$(1),3)
pnr_enum    = $(call run_enum,$(call pnr_build,$(1)))
pnr_list    = $(RUN_LIST_$(call pnr_build,$(1)))

include tools/pnr.mk

.PHONY: pnr $(addprefix pnr-,$(PNR_RUNS))

pnr: filelists
	@status=0; for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-$$run || status=1; \
	done; \
	python3 syn/pnr/summary.py $(PNR_DIR) $(PNR_RUNS) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@test -n "$(call pnr_top,$*)" || { echo "pnr: no run named $*"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/flow
	@echo "pnr $*: synthesis of $(call pnr_top,$*)"
	@date +%s > $(PNR_DIR)/$*/start
	@$(call pnr_synth,$(call pnr_top,$*),$(call pnr_enum,$*),$(call pnr_list,$*),$(PNR_DIR)/$*/synth) || \
	  { tail -20 $(PNR_DIR)/$*/synth/synth.log; exit 1; }
	@echo "pnr $*: layout"
	@$(call pnr_flow,$*,$(call pnr_top,$*),$(PNR_DIR)/$*/synth/$(call pnr_top,$*).v,$(PNR_DIR)/$*/flow) || \
	  { tail -30 $(PNR_DIR)/$*/flow/flow.log; date +%s > $(PNR_DIR)/$*/end; exit 1; }
	@date +%s > $(PNR_DIR)/$*/end
	@python3 syn/pnr/summary.py $(PNR_DIR) $*

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# Each routed netlist of the layout is proved equal to the RTL of its unit,
# with the macros compared at their pins. The runs are those in the layout
# folder of the blocks in SIGNOFF_BLOCKS, or PNR_RUNS. A missing netlist, a
# difference, no answer or a time-out fails the run. Not part of ci.
EQ_DIR      := $(BUILD_DIR)/equiv
EQ_RUNS     := $(if $(filter command line environment,$(origin PNR_RUNS)),$(PNR_RUNS),$(filter $(PNR_RUNS),$(notdir $(patsubst %/synth,%,$(wildcard $(PNR_DIR)/*/synth)))))
eq_routed    = $(PNR_DIR)/$(1)/flow/results/asap7/*/*/6_final.v

include tools/equiv.mk

.PHONY: equiv

equiv: filelists
	@test -n "$(EQ_RUNS)" || { echo "equiv: no layout runs in $(PNR_DIR)"; exit 1; }
	@$(call equiv_run,$(EQ_DIR),$(foreach run,$(EQ_RUNS),$(call eq_spec,$(run))))

# -----------------------------------------------------------------------------
# Gate level
# -----------------------------------------------------------------------------
# The synthesized large build of the EOC and the synthesized cluster finder
# run top-level tests in the simulator of record, from unknown register
# values, with the platform's cell models and the macro models.
# SIGNOFF_BLOCKS picks the blocks and ONLY the tests. The netlist of make
# synth is reused while it is newer than the RTL. The target is not part of
# CI.
.PHONY: gatelevel

include tools/gatelevel.mk

gatelevel: filelists $(GL_NETLISTS)
	$(gatelevel_run)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Each run synthesizes one block at one build, as name:top:build in the
# builds of the layout table. SYNTH_RUNS picks runs by name.
SYNTH_TABLE := large:$(TOP):large small:$(TOP):small cf:$(CF_TOP):cf mc:$(MC_TOP):mc \
               tt:$(TT_TOP):tt
SYNTH_RUNS  ?= $(call table_runs,$(SYNTH_TABLE))

synth_top   = $(call table_field,$(SYNTH_TABLE),$(1),2)
synth_build = $(call table_field,$(SYNTH_TABLE),$(1),3)

synth: filelists
	@set -e; $(foreach run,$(SYNTH_RUNS), \
	  test -n "$(call synth_top,$(run))" || { echo "synth: no run named $(run)"; exit 1; }; \
	  mkdir -p $(BUILD_DIR)/synth/$(run); \
	  echo "synth $(run)"; \
	  if ! $(call synth_run,$(call synth_top,$(run)),$(call run_enum,$(call synth_build,$(run))),$(RUN_LIST_$(call synth_build,$(run))),$(BUILD_DIR)/synth/$(run)); then \
	    tail -20 $(BUILD_DIR)/synth/$(run)/synth.log; exit 1; \
	  fi; \
	  $(call synth_summary,$(BUILD_DIR)/synth/$(run)); \
	  cat $(BUILD_DIR)/synth/$(run)/summary.txt;)

clean:
	rm -rf $(BUILD_DIR)

print-tools:
	@echo $(TOOLS_REQUIRED)
