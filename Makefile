# Chengde-MBIST: lint, test and elaboration of every shipped build.

BUILDS ?= chip tb_one tb_mix tb_deep tb_quad tb_rom tb_pair tb_tran tb_ecc pnr

# Units whose mutants run in CI: those whose own tests pass
MUTANT_UNITS ?= addr_gen bg_gen access sched regs group collar rom diag fuse ra top
SEED   ?= 1
COVERAGE_JOBS ?= $(shell nproc)

include tools/tools.mk

# Synthesis and timing (make synth BUILD=..., make synth-unit UNIT=... PARAMS=...)
include tools/synth.mk

# Layout of the reduced build (make pnr)
include tools/pnr.mk

.PHONY: all lint lint-format test elab formal formal-full formal-quick model-test mutants coverage chip-sim clean

all: lint test elab

# The layout build's top holds the macros, read from their simulation models
build_top   = $(if $(filter pnr,$(1)),cmb_pnr_top,cmb_top)
build_lists = -F rtl/$(1).f $(if $(filter pnr,$(1)),-F dv/macro/models.f)

RTL_SOURCES = $(shell find rtl -name '*.sv' | sort)

# The chip build's Verilator lint takes about 8 GB; HEAVY_LOCK (a flock
# command, for example) goes in front of it on a shared machine
HEAVY_LOCK ?=

# RTL is kept in the formatter's output under rtl/lint/verible.flags
lint-format:
	@bad=0; for f in $(RTL_SOURCES); do \
	  verible-verilog-format --flagfile=rtl/lint/verible.flags $$f | cmp -s - $$f || { echo "not formatted: $$f"; bad=1; }; \
	done; [ $$bad = 0 ] && echo "lint: every RTL file in the formatter's output"

# One target for each build and checker, so that make -j overlaps the chip
# build's Verilator lint (single-threaded, about 500 s) with all the others
LINT_BUILDS = $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint: lint-format $(LINT_BUILDS)

lint-verilator-%:
	@$(if $(filter chip,$*),$(HEAVY_LOCK)) verilator --lint-only -Wall rtl/lint/waivers.vlt $(call build_lists,$*) --top-module $(call build_top,$*) > build/lint/verilator-$*.log 2>&1; \
	  status=$$?; cat build/lint/verilator-$*.log; echo "lint $*: verilator $$([ $$status = 0 ] && echo clean || echo failed)"; exit $$status

lint-slang-%:
	@slang -q $(call build_lists,$*) --top $(call build_top,$*) > build/lint/slang-$*.log 2>&1; \
	  status=$$?; cat build/lint/slang-$*.log; echo "lint $*: slang $$([ $$status = 0 ] && echo clean || echo failed)"; exit $$status

$(LINT_BUILDS): | build/lint

build/lint:
	@mkdir -p $@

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

# CI runs make formal after the tests, which holds every quick proof, so it
# calls make test with TEST_PROOFS empty
TEST_PROOFS ?= formal-quick

test: model-test $(TEST_PROOFS)
	dv/bin/run_tests

mutants:
	dv/mutants/run $(MUTANT_UNITS)

# Line, branch and cover points of the Verilator tests. A test that make test
# ran on the same tree is taken from its record, so only missing runs simulate.
# The report runs even when a test failed, and fails on it.
coverage:
	@dv/bin/run_tests --coverage -j $(COVERAGE_JOBS); status=$$?; \
	  dv/coverage/report || exit 1; exit $$status

# The chip build in the four-state simulator, outside CI: the cCFst
# issue-efficiency run on full-depth spad and cache, and the chip test in three
# parts that are separate simulations (make -j 2 chip-sim runs two at a time).
# Each run writes run.log in build/chip-sim/NAME and fails without its pass
# line. CHIP_ARGS gives the chip tests +PROG=1 (MATS+) or +BUDGET=N. A chip
# part peaks at about 8 GB, so HEAVY_LOCK goes in front of it as well.
CHIP_SIM_DIR ?= build/chip-sim
CHIP_ARGS ?=
CHIP_SIM_THREADS ?= 4

define chip_sim_run
	@rm -rf $(CHIP_SIM_DIR)/$(1) && mkdir -p $(CHIP_SIM_DIR)/$(1)
	@echo "chip-sim: $(1)"
	@cd $(CHIP_SIM_DIR)/$(1) && SIM_THREADS=$(CHIP_SIM_THREADS) $(if $(filter tb_chip,$(2)),$(HEAVY_LOCK)) /usr/bin/time -f "wall_seconds %e peak_memory_kb %M" \
	  $(CURDIR)/tools/sim -F $(CURDIR)/dv/tb/$(2).f --top tb_top --seed $(SEED) $(3) > run.log 2>&1; \
	  grep -h -e "^FIGURE" -e "^wall_seconds" -e "^errors:" run.log; grep -q "^TEST PASSED" run.log
endef

.PHONY: chip-sim-deep chip-sim-load chip-sim-repair chip-sim-burn
chip-sim: chip-sim-deep chip-sim-load chip-sim-repair chip-sim-burn

chip-sim-deep:
	$(call chip_sim_run,deep_ccfst,tb_deep,+TEST=word_efficiency +SELECTS=8 +WATCHDOG=20000000)

chip-sim-load:
	$(call chip_sim_run,chip_load,tb_chip,+TEST=chip_load $(CHIP_ARGS))

chip-sim-repair:
	$(call chip_sim_run,chip_repair,tb_chip,+TEST=chip_repair $(CHIP_ARGS))

chip-sim-burn:
	$(call chip_sim_run,chip_burn,tb_chip,+TEST=chip_burn $(CHIP_ARGS))

clean:
	rm -rf build
