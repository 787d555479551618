# =============================================================================
# gatelevel.mk : gate-level tests of the synthesized large build
# =============================================================================

GL_DIR       := $(BUILD_DIR)/gatelevel
GL_FILES     := dv/gl/gl.f
GL_TESTS     := dv/gl/tests.list
GL_SYNTH_DIR := $(BUILD_DIR)/synth/large
GL_SYNTH     := $(GL_SYNTH_DIR)/$(TOP).v
GL_NETLIST   := $(GL_DIR)/$(TOP)_netlist.v
GL_TIMEOUT   ?= 1200
GL_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS     := $(sort $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GL_CELL_DIR)/empty.v

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
# The large build is synthesized again only when an input is newer than its
# netlist. A failed run leaves no netlist behind.
GL_SYNTH_INPUTS := $(RTL_LIST_large) $(call list_files,$(RTL_LIST_large)) $(SDC) tools/synth.tcl

$(GL_SYNTH): $(GL_SYNTH_INPUTS)
	@mkdir -p $(GL_SYNTH_DIR)
	@echo "synth large"
	@if ! $(call synth_run,large,$(GL_SYNTH_DIR)); then \
	  rm -f $@; tail -20 $(GL_SYNTH_DIR)/synth.log; exit 1; \
	fi
	@$(call synth_summary,$(GL_SYNTH_DIR))
	@test -s $@ || { echo "synthesis wrote no netlist $@"; exit 1; }

# The testbench instantiates dmp_eoc with its BUILD parameter, so the
# netlist's top is renamed and held by the shell in dv/gl.
$(GL_NETLIST): $(GL_SYNTH)
	@mkdir -p $(GL_DIR)
	@sed '0,/^module $(TOP)(/s//module $(TOP)_netlist(/' $< > $@.tmp
	@test "$$(grep -c '^module ' $@.tmp)" = 1 && grep -q '^module $(TOP)_netlist(' $@.tmp || \
	  { rm -f $@.tmp; echo "$<: expected one module $(TOP)"; exit 1; }
	@mv $@.tmp $@

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
gatelevel_run = python3 tools/gatelevel_run.py $(GL_TESTS) --files $(GL_FILES) --netlist $(GL_NETLIST) \
	$(foreach cell,$(GL_CELLS),--library $(cell)) --out $(GL_DIR) --jobs $(JOBS) \
	--timeout $(GL_TIMEOUT) $(if $(ONLY),--only '$(ONLY)')
