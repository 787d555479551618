# =============================================================================
# equiv.mk : commands of the equivalence check
# =============================================================================

EQCHECK        := eqcheck
EQ_BUDGET      ?= 1800
EQ_THREADS     ?= 2
EQ_FAULT       ?=
EQ_GOLDEN_X    ?= free

# -----------------------------------------------------------------------------
# Proof runs
# -----------------------------------------------------------------------------
# Each spec is name:top:build_enum:file_list:netlist:stages. The reference is
# written from the RTL with the same libraries as synthesis, so the macros
# stay cells and are compared at their pins. Under EQ_GOLDEN_X=free the netlist
# has to agree whatever an x of the RTL holds; dont_care is the weaker claim
# that an x may take any value. With EQ_FAULT set, a copy of each
# netlist with every output driver complemented must then be found to differ.
# $(call equiv_run,out_dir,specs)
equiv_run = python3 tools/eqcheck_run.py --out $(1) --summary $(1)/summary.txt \
	--gatesyn $(SYNTH) --eqcheck $(EQCHECK) --budget $(EQ_BUDGET) --threads $(EQ_THREADS) --golden-x $(EQ_GOLDEN_X) \
	$(if $(EQ_FAULT),--fault) \
	$(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACROS)) $(foreach spec,$(2),--run '$(spec)')

# A layout run, with the staged netlists of its synthesis as hints.
# $(call eq_spec,run)
eq_spec = $(1):$(call pnr_top,$(1)):$(call pnr_enum,$(1)):$(call pnr_list,$(1)):$(call eq_routed,$(1)):$(PNR_DIR)/$(1)/synth/stages

# -----------------------------------------------------------------------------
# Synthesized units
# -----------------------------------------------------------------------------
# The units of the layout table, and the whole tops as runs eoc, eoc_small
# and cf, synthesized as for layout and proved without it. EQ_SYNTH_RUNS
# picks a subset.
EQ_SYNTH_DIR   := $(BUILD_DIR)/equiv_synth
EQ_SYNTH_TABLE := $(PNR_TABLE) eoc:$(TOP):large eoc_small:$(TOP):small cf:$(CF_TOP):cf
EQ_SYNTH_RUNS  ?= $(call table_runs,$(EQ_SYNTH_TABLE))

eq_synth_field = $(call table_field,$(EQ_SYNTH_TABLE),$(1),$(2))
eq_synth_build = $(call eq_synth_field,$(1),3)
eq_synth_enum  = $(call run_enum,$(call eq_synth_build,$(1)))
eq_synth_list  = $(RUN_LIST_$(call eq_synth_build,$(1)))
eq_synth_spec  = $(1):$(call eq_synth_field,$(1),2):$(call eq_synth_enum,$(1)):$(EQ_SYNTH_DIR)/$(1)/sources.f:$(EQ_SYNTH_DIR)/$(1)/synth/$(call eq_synth_field,$(1),2).v:$(EQ_SYNTH_DIR)/$(1)/synth/stages

.PHONY: equiv-synth equiv-synth-one

equiv-synth: filelists
	@set -e; for run in $(EQ_SYNTH_RUNS); do \
	  $(MAKE) --no-print-directory EQ_SYNTH_ONE=$$run equiv-synth-one; \
	done
	@$(call equiv_run,$(EQ_SYNTH_DIR)/proofs,$(foreach run,$(EQ_SYNTH_RUNS),$(call eq_synth_spec,$(run))))

# Synthesis and reference read one copy of the sources, taken before
# synthesis, so that edits of the RTL meanwhile cannot set them apart.
EQ_SYNTH_ONE_DIR = $(EQ_SYNTH_DIR)/$(EQ_SYNTH_ONE)

equiv-synth-one:
	@test -n "$(call eq_synth_field,$(EQ_SYNTH_ONE),2)" || { echo "equiv-synth: no run named $(EQ_SYNTH_ONE)"; exit 1; }
	@rm -rf $(EQ_SYNTH_ONE_DIR)
	@mkdir -p $(EQ_SYNTH_ONE_DIR)/synth $(EQ_SYNTH_ONE_DIR)/rtl
	@for source in $(call list_files,$(call eq_synth_list,$(EQ_SYNTH_ONE))); do \
	  cp $$source $(EQ_SYNTH_ONE_DIR)/rtl/ || exit 1; \
	  echo $(abspath $(EQ_SYNTH_ONE_DIR))/rtl/$$(basename $$source) >> $(EQ_SYNTH_ONE_DIR)/sources.f; \
	done
	@echo "synthesis of $(EQ_SYNTH_ONE)"
	@$(call pnr_synth,$(call eq_synth_field,$(EQ_SYNTH_ONE),2),$(call eq_synth_enum,$(EQ_SYNTH_ONE)),$(EQ_SYNTH_ONE_DIR)/sources.f,$(EQ_SYNTH_ONE_DIR)/synth) || \
	  { tail -20 $(EQ_SYNTH_ONE_DIR)/synth/synth.log; exit 1; }

TOOLS_REQUIRED += $(EQCHECK)
