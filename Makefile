# Chengde-MBIST: lint, test and elaboration of every shipped build.

BUILDS ?= chip tb_one tb_mix pnr

# Units whose mutants run in CI: those whose own tests pass
MUTANT_UNITS ?= addr_gen bg_gen access sched regs group collar diag fuse ra
SEED   ?= 1
COVERAGE_JOBS ?= $(shell nproc)

include tools/tools.mk

# Synthesis and timing (make synth BUILD=..., make synth-unit UNIT=... PARAMS=...)
include tools/synth.mk

# Layout of the reduced build (make pnr)
include tools/pnr.mk

.PHONY: all lint lint-format test elab formal formal-full formal-quick model-test mutants coverage clean

all: lint test elab

# The layout build's top holds the macros, read from their simulation models
build_top   = $(if $(filter pnr,$(1)),cmb_pnr_top,cmb_top)
build_lists = -F rtl/$(1).f $(if $(filter pnr,$(1)),-F dv/macro/models.f)

RTL_SOURCES = $(shell find rtl -name '*.sv' | sort)

# RTL is kept in the formatter's output under rtl/lint/verible.flags
lint-format:
	@bad=0; for f in $(RTL_SOURCES); do \
	  verible-verilog-format --flagfile=rtl/lint/verible.flags $$f | cmp -s - $$f || { echo "not formatted: $$f"; bad=1; }; \
	done; [ $$bad = 0 ] && echo "lint: every RTL file in the formatter's output"

lint: lint-format
	@$(foreach b,$(BUILDS), \
	  echo "lint $(b): verilator" && \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt $(call build_lists,$(b)) --top-module $(call build_top,$(b)) && \
	  echo "lint $(b): slang" && \
	  slang -q $(call build_lists,$(b)) --top $(call build_top,$(b)) &&) true

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p build/elab
	$(call elab_build,$*)

model-test:
	dv/model/test/run.sh

# Proofs share one queue of at most FORMAL_JOBS tasks; the longest go first
FORMAL_JOBS ?= 2
FORMAL_SBY = dv/formal/sched/sched.sby dv/formal/ra/pass.sby dv/formal/ra/ra.sby dv/formal/addr_gen/addr_gen.sby
# ra.sby has no long tasks, and a file without a task of the tag fails the run
FORMAL_FULL_SBY = dv/formal/sched/sched.sby dv/formal/ra/pass.sby dv/formal/addr_gen/addr_gen.sby

formal:
	dv/formal/run_proofs -j $(FORMAL_JOBS) -t ci build/formal $(FORMAL_SBY)

formal-full:
	dv/formal/run_proofs -j $(FORMAL_JOBS) -t full build/formal $(FORMAL_FULL_SBY)

formal-quick:
	dv/formal/run_proofs -j $(FORMAL_JOBS) -t quick build/formal dv/formal/ra/ra.sby dv/formal/addr_gen/addr_gen.sby

test: model-test formal-quick
	dv/bin/run_tests

mutants:
	dv/mutants/run $(MUTANT_UNITS)

# Verilator tests with line, branch and user coverage; the report runs even
# when a test failed, and fails on it
coverage:
	@dv/bin/run_tests --coverage -j $(COVERAGE_JOBS); status=$$?; \
	  dv/coverage/report || exit 1; exit $$status

clean:
	rm -rf build
