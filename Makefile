# =============================================================================
# Makefile : checks, regression, synthesis and sign-off of every block
# =============================================================================

TOP          := dmp_eoc
BUILDS       := large small
BUILD_DIR    ?= build
JOBS         ?= $(shell nproc)
ONLY         ?=
MODEL_LIST   := rtl/macros/models.f
TEST_LIST    := dv/tests/tests.list
SDC          := syn/dmp_eoc.sdc

# Values of dmp_pkg::build_e. Verilator's -G takes the encoding, not the name.
RTL_LIST_large   := rtl/dmp_eoc_large.f
RTL_LIST_small   := rtl/dmp_eoc_small.f
BUILD_ENUM_large := BUILD_LARGE
BUILD_ENUM_small := BUILD_SMALL
BUILD_BITS_large := 1'b0
BUILD_BITS_small := 1'b1

# -----------------------------------------------------------------------------
# Companion blocks
# -----------------------------------------------------------------------------
# Each has a top, a file list that must name every source of its prefix, a
# name for messages and logs, and the macro models where it holds macros.
COMPANIONS  := cf mc tt
LINT_BLOCKS := cf mc tt
CF_TOP      := dmp_cluster_finder
CF_LIST     := rtl/dmp_cluster_finder.f
MC_TOP      := dmp_concentrator
MC_LIST     := rtl/dmp_concentrator.f
TT_TOP      := dmp_track_trigger
TT_LIST     := rtl/dmp_track_trigger.f

upper = $(patsubst cf,CF,$(patsubst mc,MC,$(patsubst tt,TT,$(1))))
$(foreach block,$(COMPANIONS),$(eval TOP_$(block) := $($(call upper,$(block))_TOP)) \
  $(eval LIST_$(block) := $($(call upper,$(block))_LIST)) \
  $(eval SOURCES_$(block) := rtl/$(TOP_$(block)).sv $(wildcard rtl/dmp_$(block)_*.sv)))
NAME_cf     := cluster_finder
NAME_mc     := concentrator
NAME_tt     := track_trigger
MACROS_mc   := -f $(MODEL_LIST)
MACROS_tt   := -f $(MODEL_LIST)
EOC_SOURCES := $(filter-out $(foreach block,$(COMPANIONS),$(SOURCES_$(block))),$(wildcard rtl/*.sv))

# Builds of the run tables of synth, pnr and equiv-synth, each with its file
# list and block. A unit of the EOC without a build parameter runs as build
# any. The companion blocks have no builds and run as their block, and
# cf_layout adds the layout units of the cluster finder in syn/pnr.
RUN_LIST_any       := $(RTL_LIST_large)
RUN_LIST_cf_layout := syn/pnr/dmp_cf_table_walk.f
RUN_BLOCK_cf_layout := cf
$(foreach build,$(BUILDS) any,$(eval RUN_BLOCK_$(build) := eoc) $(eval RUN_LIST_$(build) ?= $(RTL_LIST_$(build))))
$(foreach block,$(COMPANIONS),$(eval RUN_LIST_$(block) := $(LIST_$(block))) $(eval RUN_BLOCK_$(block) := $(block)))

# SIGNOFF_BLOCKS picks the blocks of synth, pnr, equiv-synth and gatelevel.
# The name is not shortened, because the layout flow has a BLOCKS of its own.
SIGNOFF_BLOCKS ?= eoc cf mc tt

table_field = $(word $(3),$(subst :, ,$(filter $(2):%,$(1))))
table_runs  = $(foreach entry,$(1),$(if $(filter $(RUN_BLOCK_$(word 3,$(subst :, ,$(entry)))),$(SIGNOFF_BLOCKS)),$(word 1,$(subst :, ,$(entry)))))
run_enum    = $(or $(BUILD_ENUM_$(1)),-)

list_files    = $(shell sed -e 's@//.*@@' -e 's/\#.*//' $(1))
MACRO_MODELS := $(call list_files,$(MODEL_LIST))

.PHONY: all ci lint test elab synth mutants coverage formal filelists clean print-tools model pnr equiv gatelevel

all: lint test elab

include tools/tools.mk

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The regression runs in the simulator of record, and the coverage run the
# same tests in Verilator. The long target runs marked record only measure
# figures and are left to make test, to keep the run inside half an hour.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test SIMULATORS=record LONG_TESTS=skip
	$(MAKE) coverage
	$(MAKE) mutants
	$(MAKE) formal

# -----------------------------------------------------------------------------
# File lists, lint and structural check
# -----------------------------------------------------------------------------
# Every file named must exist and every RTL file must be named, so that a unit
# that lands without its list entry fails here. The sources of a companion
# block are listed in its own file list only. The structural check fails on
# latches, combinational loops, and undriven or multiply driven nets.
filelists:
	@for list in $(RTL_LIST_large) $(RTL_LIST_small) $(MODEL_LIST) $(foreach block,$(COMPANIONS),$(LIST_$(block))); do \
	  test -f $$list || { echo "missing file list $$list"; exit 1; }; \
	  for source in $$(sed -e 's@//.*@@' $$list); do \
	    test -f $$source || { echo "$$list: $$source is missing"; exit 1; }; \
	  done; \
	done
	@listed() { grep -qx "$$1" $$2 || { echo "$$2: $$1 is not listed"; exit 1; }; }; \
	for source in $(EOC_SOURCES); do listed $$source $(RTL_LIST_large); listed $$source $(RTL_LIST_small); done; \
	$(foreach block,$(COMPANIONS),for source in $(SOURCES_$(block)); do listed $$source $(LIST_$(block)); done;) \
	for source in rtl/macros/*.sv; do listed $$source $(MODEL_LIST); done
	@echo "file lists complete"

VERILATOR_LINT = verilator --lint-only -Wall dv/lint/waivers.vlt
SLANG_LINT     = slang --quiet -Wextra -Werror -f dv/lint/slang.f

lint: filelists
	@set -e; $(foreach build,$(BUILDS), \
	  echo "lint $(build): Verilator"; \
	  $(VERILATOR_LINT) -f $(RTL_LIST_$(build)) -f $(MODEL_LIST) --top-module $(TOP) "-GBUILD=$(BUILD_BITS_$(build))"; \
	  echo "lint $(build): slang"; \
	  $(SLANG_LINT) -f $(RTL_LIST_$(build)) -f $(MODEL_LIST) --top $(TOP) -G BUILD=dmp_pkg::$(BUILD_ENUM_$(build));) \
	$(foreach block,$(LINT_BLOCKS), \
	  echo "lint $(subst _, ,$(NAME_$(block))): Verilator"; \
	  $(VERILATOR_LINT) -f $(LIST_$(block)) $(MACROS_$(block)) --top-module $(TOP_$(block)); \
	  echo "lint $(subst _, ,$(NAME_$(block))): slang"; \
	  $(SLANG_LINT) -f $(LIST_$(block)) $(MACROS_$(block)) --top $(TOP_$(block));)
	@echo "lint: register header"
	@cc -std=c11 -Wall -Werror -fsyntax-only -Isw sw/regs_check.c

# $(call elab_step,name,check,log)
elab_step = echo "elab $(subst _, ,$(1))"; if ! $(2); then cat $(3); exit 1; fi; grep -i "warning" $(3) || true;

elab: filelists
	@mkdir -p $(BUILD_DIR)/elab
	@set -e; $(foreach build,$(BUILDS),$(call elab_step,$(build),$(call elab_check,$(build),$(BUILD_DIR)/elab/$(build).log),$(BUILD_DIR)/elab/$(build).log)) \
	$(foreach block,$(COMPANIONS),$(call elab_step,$(NAME_$(block)),$(call elab_check_$(if $(MACROS_$(block)),macros,top),$(TOP_$(block)),$(LIST_$(block)),$(BUILD_DIR)/elab/$(NAME_$(block)).log),$(BUILD_DIR)/elab/$(NAME_$(block)).log))

# -----------------------------------------------------------------------------
# Regression, coverage, mutants, proofs and protocol models
# -----------------------------------------------------------------------------
# Coverage fails under COVER_GOAL percent of RTL lines or branches, on a cover
# point of the test plan that no run hits, or on a failed test. The target
# tests only measure figures, and the chained tests take over ten minutes to
# build with coverage, so both are left out, and their blocks have tests of their
# own. MUTANTS names rows, by default those of the units in CI. Every task of
# every proof job must pass. The protocol models are not part of ci.
test: filelists
	$(call run_tests,$(BUILD_DIR)/test)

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

MUTANTS ?=

mutants: filelists
	dv/mutants/run.py -o $(BUILD_DIR)/mutants -j $(JOBS) $(MUTANTS)

# Proof jobs run side by side, two solver threads each, one pair of cores a job.
FORMAL_DIR      := $(BUILD_DIR)/formal
FORMAL_JOBS     := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_PARALLEL ?= $(or $(filter-out 0,$(shell expr $(JOBS) / 2)),1)

formal:
	@test -n "$(FORMAL_JOBS)" || { echo "no proof job files in dv/formal"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.failed
	@printf '%s\n' $(FORMAL_JOBS) | xargs -P $(FORMAL_PARALLEL) -I JOB sh -c 'TMPDIR=/tmp sby -f -j 2 \
	  --prefix $(FORMAL_DIR)/JOB dv/formal/JOB.sby > $(FORMAL_DIR)/JOB.log 2>&1 || touch $(FORMAL_DIR)/JOB.failed'
	@status=0; for job in $(FORMAL_JOBS); do \
	  echo "formal $$job"; \
	  test ! -f $(FORMAL_DIR)/$$job.failed || status=1; \
	  grep "DONE" $(FORMAL_DIR)/$$job.log || { tail -20 $(FORMAL_DIR)/$$job.log; status=1; }; \
	done; exit $$status

# A model passes only with exit 0, "No error found" and a state count in its
# log, within MODEL_TIME seconds.
MODEL_DIR  := $(BUILD_DIR)/model
MODEL_TIME ?= 300
MODELS     := $(basename $(notdir $(wildcard dv/model/*.m)))

model:
	@test -n "$(MODELS)" || { echo "model: no models in dv/model"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	@status=0; for name in $(MODELS); do \
	  out=$(MODEL_DIR)/$$name; \
	  if ! rumur --colour off dv/model/$$name.m --output $$out.c > $$out.gen.log 2>&1 || \
	     ! cc -std=c11 -O2 -mcx16 $$out.c -o $$out -lpthread >> $$out.gen.log 2>&1; then \
	    tail -20 $$out.gen.log; echo "model $$name: FAIL, checker did not build"; status=1; continue; \
	  fi; \
	  start=$$(date +%s); timeout $(MODEL_TIME) $$out > $$out.log 2>&1; code=$$?; \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' $$out.log | tail -1); \
	  if [ $$code -eq 0 ] && grep -q "No error found" $$out.log && [ -n "$$states" ]; then \
	    echo "model $$name: pass, $$states states, $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "model $$name: FAIL, exit $$code, see $$out.log"; status=1; \
	  fi; \
	done; exit $$status

# -----------------------------------------------------------------------------
# Synthesis and sign-off
# -----------------------------------------------------------------------------
# Layout
# Each run lays out one unit of one build from the same config and SDC, as
# name:top:build. The blocks synthesize past the cell limit of one run, so
# they are laid out unit by unit, the cluster finder with its table and walk
# as one unit. A run fails on a missing report or a miss of any figure. The
# layout, equivalence and gate-level targets are not part of ci.
PNR_DIR    := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_TABLE  := regfile:dmp_regfile:large regfile_small:dmp_regfile:small \
              extractor:dmp_edge_extractor:any deskew:dmp_deskew:any assembler:dmp_word_assembler:any \
              buffer:dmp_latency_buffer:large buffer_small:dmp_latency_buffer:small \
              matcher:dmp_trigger_matcher:large matcher_small:dmp_trigger_matcher:small \
              builder:dmp_event_builder:large builder_small:dmp_event_builder:small \
              inj_cal:dmp_inj_cal:large inj_cal_small:dmp_inj_cal:small \
              timebase:dmp_timebase:large timebase_small:dmp_timebase:small \
              xing_table:dmp_slot_store:large xing_table_small:dmp_slot_store:small \
              cf_input:dmp_cf_input:cf cf_table_walk:dmp_cf_table_walk:cf_layout cf_encode:dmp_cf_encode:cf \
              cf_output:dmp_cf_output:cf cf_regfile:dmp_cf_regfile:cf \
              mc_rx:dmp_mc_rx:mc mc_buffer:dmp_mc_chip_buffer:mc mc_trigger:dmp_mc_trigger:mc \
              mc_merge:dmp_mc_merge:mc mc_framer:dmp_mc_framer:mc mc_link:dmp_mc_link:mc \
              mc_regfile:dmp_mc_regfile:mc
PNR_RUNS   ?= $(call table_runs,$(PNR_TABLE))

pnr_top     = $(call table_field,$(PNR_TABLE),$(1),2)
pnr_build   = $(call table_field,$(PNR_TABLE),$(1),3)
pnr_enum    = $(call run_enum,$(call pnr_build,$(1)))
pnr_list    = $(RUN_LIST_$(call pnr_build,$(1)))

.PHONY: $(addprefix pnr-,$(PNR_RUNS))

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

# Equivalence
# Each routed netlist in the layout folder, of the blocks in SIGNOFF_BLOCKS or
# of PNR_RUNS, is proved equal to the RTL of its unit.
EQ_DIR      := $(BUILD_DIR)/equiv
EQ_RUNS     := $(if $(filter command line environment,$(origin PNR_RUNS)),$(PNR_RUNS),$(filter $(PNR_RUNS),$(notdir $(patsubst %/synth,%,$(wildcard $(PNR_DIR)/*/synth)))))
eq_routed    = $(PNR_DIR)/$(1)/flow/results/asap7/*/*/6_final.v

equiv: filelists
	@test -n "$(EQ_RUNS)" || { echo "equiv: no layout runs in $(PNR_DIR)"; exit 1; }
	@$(call equiv_run,$(EQ_DIR),$(foreach run,$(EQ_RUNS),$(call eq_spec,$(run))))

# Gate level
# The synthesized blocks, the EOC at its large build, run top-level tests in
# the simulator of record from unknown register values. ONLY picks tests.
gatelevel: filelists $(GL_NETLISTS)
	$(gatelevel_run)

# Synthesis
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
