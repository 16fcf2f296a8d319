# Commands of the team's own tools, included by the Makefile.

# Elaboration check: reads a whole build and refuses latches, combinational
# loops, undriven and multiply driven nets.
ELAB = gatesyn lint --rules chip --no-latches --portable
define elab_build
	$(ELAB) --top cmb_top -F rtl/$(1).f > build/elab/$(1).log 2>&1 || { cat build/elab/$(1).log; exit 1; }
	@echo "elab $(1): clean"
endef
