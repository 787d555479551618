# =============================================================================
# gatelevel.mk : gate-level tests of the synthesized blocks
# =============================================================================

GL_DIR       := $(BUILD_DIR)/gatelevel
GL_TIMEOUT   ?= 1200
GL_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS     := $(sort $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GL_CELL_DIR)/empty.v

# -----------------------------------------------------------------------------
# Blocks
# -----------------------------------------------------------------------------
# Each block runs its own list with its own testbench files on the netlist of
# one synth run, the large build for the EOC.
GL_ALL_BLOCKS := eoc cf mc
GL_BLOCKS     := $(filter $(GL_ALL_BLOCKS),$(SIGNOFF_BLOCKS))

GL_TESTS_eoc  := dv/gl/tests.list
GL_FILES_eoc  := dv/gl/gl.f
GL_TOP_eoc    := $(TOP)
GL_BUILD_eoc  := large

GL_TESTS_cf   := dv/gl/cf_tests.list
GL_FILES_cf   := dv/gl/cf_gl.f
GL_TOP_cf     := $(CF_TOP)
GL_BUILD_cf   := cf

GL_TESTS_mc   := dv/gl/mc_tests.list
GL_FILES_mc   := dv/gl/mc_gl.f
GL_TOP_mc     := $(MC_TOP)
GL_BUILD_mc   := mc

gl_synth_dir = $(BUILD_DIR)/synth/$(GL_BUILD_$(1))
gl_synth     = $(call gl_synth_dir,$(1))/$(GL_TOP_$(1)).v
gl_netlist   = $(GL_DIR)/$(GL_TOP_$(1))_netlist.v

GL_NETLISTS  := $(foreach block,$(GL_BLOCKS),$(call gl_netlist,$(block)))

# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------
# A block is synthesized again only when an input is newer than its netlist,
# and a failed run leaves no netlist behind. The testbench instantiates the
# block by its own name, so the netlist's top is renamed and held by a shell
# in dv/gl.
define gl_rules
$(call gl_synth,$(1)): $(RUN_LIST_$(GL_BUILD_$(1))) $(call list_files,$(RUN_LIST_$(GL_BUILD_$(1)))) $(SDC) tools/synth.tcl
	@mkdir -p $(call gl_synth_dir,$(1))
	@echo "synth $(GL_BUILD_$(1))"
	@if ! $(call synth_run,$(GL_TOP_$(1)),$(call run_enum,$(GL_BUILD_$(1))),$(RUN_LIST_$(GL_BUILD_$(1))),$(call gl_synth_dir,$(1))); then \
	  rm -f $$@; tail -20 $(call gl_synth_dir,$(1))/synth.log; exit 1; \
	fi
	@$(call synth_summary,$(call gl_synth_dir,$(1)))
	@test -s $$@ || { echo "synthesis wrote no netlist $$@"; exit 1; }

$(call gl_netlist,$(1)): $(call gl_synth,$(1))
	@mkdir -p $(GL_DIR)
	@sed '0,/^module $(GL_TOP_$(1))(/s//module $(GL_TOP_$(1))_netlist(/' $$< > $$@.tmp
	@test "$$$$(grep -c '^module ' $$@.tmp)" = 1 && grep -q '^module $(GL_TOP_$(1))_netlist(' $$@.tmp || \
	  { rm -f $$@.tmp; echo "$$<: expected one module $(GL_TOP_$(1))"; exit 1; }
	@mv $$@.tmp $$@
endef

$(foreach block,$(GL_ALL_BLOCKS),$(eval $(call gl_rules,$(block))))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
gatelevel_run = python3 tools/gatelevel_run.py \
	$(foreach block,$(GL_BLOCKS),--block $(block):$(GL_TESTS_$(block)):$(GL_FILES_$(block)):$(call gl_netlist,$(block))) \
	$(foreach cell,$(GL_CELLS),--library $(cell)) --out $(GL_DIR) --jobs $(JOBS) \
	--timeout $(GL_TIMEOUT) $(if $(ONLY),--only '$(ONLY)')
