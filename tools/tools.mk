# Commands of the team's own tools, included by the Makefile.

# Elaboration check: reads a whole build and refuses latches, combinational
# loops, undriven and multiply driven nets.
ELAB = gatesyn lint --rules chip --no-latches --portable
# The layout build's macros are read from their models as trusted files.
elab_models = $(if $(filter pnr,$(1)),$(foreach model,$(shell cat dv/macro/models.f),--ours dv/macro/$(model)))
define elab_build
	$(ELAB) --top $(call build_top,$(1)) $(call elab_models,$(1)) -F rtl/$(1).f > build/elab/$(1).log 2>&1 || { cat build/elab/$(1).log; exit 1; }
	@echo "elab $(1): clean"
endef
