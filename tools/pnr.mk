# Layout of the reduced build, included by the Makefile: gatesyn, then laypnr
# under the stock OpenROAD flow, eqcheck of the routed netlist, and Poppy on
# the synthesized netlist.

pnr_default_goal := $(.DEFAULT_GOAL)

PNR_DIR      ?= build/pnr
PNR_CORES    ?= 3
PNR_THREADS  ?= 3
# Prefix for the memory-heavy steps, for example a lock that the machine's
# users share (HEAVY_LOCK="flock /tmp/heavy.lock")
HEAVY_LOCK   ?=
PNR_TOP       = cmb_pnr_top
PNR_MACROS    = fakeram7_256x32 fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
PNR_MACRO_LIBS = $(foreach macro,$(PNR_MACROS),$(ASAP7_NLDM)/$(macro).lib)
PNR_KEEP      = $(SYN_KEEP) cmb_top

PNR_SYN      = $(PNR_DIR)/syn
PNR_NETLIST  = $(PNR_SYN)/$(PNR_TOP).v
PNR_FLOW     = $(PNR_DIR)/flow
PNR_RESULTS  = $(PNR_FLOW)/results/asap7/cmb_pnr/base
PNR_REPORTS  = $(PNR_FLOW)/reports/asap7/cmb_pnr/base
PNR_LOGS     = $(PNR_FLOW)/logs/asap7/cmb_pnr/base

.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-gate-sim

# The steps one after the other, each stopping the run when it fails
pnr:
	$(MAKE) pnr-synth
	$(MAKE) pnr-layout
	$(MAKE) pnr-check
	$(MAKE) pnr-equiv
	$(MAKE) pnr-gate-sim

# Synthesis of the layout top. cmb_top keeps its own module, so that the
# gate-level test can put the netlist in the top-level testbench. The macro
# libraries come last because the first library sets the time unit.
pnr-synth: synth-libs
	$(call syn_run_pnr)

define syn_run_pnr
	@rm -rf $(PNR_SYN) && mkdir -p $(PNR_SYN)
	@echo "synth: $(PNR_TOP) from rtl/pnr.f, reports in $(PNR_SYN)"
	@start=$$(date +%s); \
	TMPDIR=/tmp $(HEAVY_LOCK) gatesyn tools/synth.tcl top=$(PNR_TOP) list=rtl/pnr.f sdc=syn/pnr/cmb_pnr.sdc \
	  out=$(PNR_SYN) "libs=$(SYN_LIBS) $(PNR_MACRO_LIBS)" "lefs=$(SYN_LEFS)" "keep=$(PNR_KEEP)" \
	  stages=$(PNR_SYN)/stages threads=$(PNR_THREADS) > $(PNR_SYN)/synth.log 2>&1; \
	status=$$?; \
	if [ ! -s $(PNR_SYN)/summary.txt ]; then \
	  grep -E "ERROR|Error" $(PNR_SYN)/synth.log | head -20; \
	  echo "result fail: no summary, see $(PNR_SYN)/synth.log" >> $(PNR_SYN)/summary.txt; \
	  status=1; \
	fi; \
	$(call syn_sdc_check,$(PNR_SYN)/synth.log,$(PNR_SYN)/summary.txt) \
	echo "wall_seconds $$(( $$(date +%s) - start ))" >> $(PNR_SYN)/summary.txt; \
	grep -o "\[FLOW-040\] .*" $(PNR_SYN)/synth.log | sed "s/^.FLOW-040. /estimate /" >> $(PNR_SYN)/summary.txt; \
	cat $(PNR_SYN)/summary.txt; \
	exit $$status
endef

# Layout in the stock flow with laypnr in place of openroad. The flow runs in
# build/pnr/flow and stops at the final netlist and GDS.
pnr-layout:
	@command -v laypnr >/dev/null || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_FLOW) && mkdir -p $(PNR_FLOW)
	@echo "layout: $(PNR_TOP) in $(PNR_FLOW), log in $(PNR_FLOW)/flow.log"
	@start=$$(date +%s); \
	TMPDIR=/tmp $(HEAVY_LOCK) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(abspath $(PNR_FLOW)) \
	  OPENROAD_EXE=$$(command -v laypnr) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  NUM_CORES=$(PNR_CORES) finish > $(PNR_FLOW)/flow.log 2>&1; \
	status=$$?; \
	echo "wall_seconds $$(( $$(date +%s) - start ))" > $(PNR_FLOW)/time.txt; \
	tail -20 $(PNR_FLOW)/flow.log; cat $(PNR_FLOW)/time.txt; \
	exit $$status

# Sign-off checks of the routed layout (syn/pnr/check.tcl) in the flow's
# environment: unrouted nets, router DRC, setup and hold at both corners.
pnr-check:
	@test -s $(PNR_RESULTS)/6_final.odb || { echo "pnr: no routed layout, run make pnr-layout"; exit 1; }
	@rm -f $(PNR_REPORTS)/check.txt
	@$(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(abspath $(PNR_FLOW)) OPENROAD_EXE=$$(command -v laypnr) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) RUN_SCRIPT=$(abspath syn/pnr/check.tcl) \
	  RUN_LOG_NAME_STEM=check run > $(PNR_FLOW)/check.log 2>&1 || true
	@test -s $(PNR_REPORTS)/check.txt || { tail -20 $(PNR_FLOW)/check.log; echo "pnr: the check wrote no report"; exit 1; }
	@cat $(PNR_REPORTS)/check.txt
	@grep -q "^result pass" $(PNR_REPORTS)/check.txt

# Equivalence of the routed netlist to the RTL, run by eqcheck in build/pnr
# with its inputs one folder below. The reference from gatesyn ref holds x
# where the RTL reads past an array's end (the findings list them), so those
# bits are don't-care. pnr-equiv proves it in two steps whose claims chain:
# the synthesized netlist against the RTL, with the synthesis stages as hints,
# and the routed netlist against the synthesized one, gate for gate.
# pnr-equiv-whole tries the routed netlist against the RTL in one job.
PNR_EQ        = $(PNR_DIR)/eq
PNR_EQ_BUDGET ?= 1800
PNR_EQ_THREADS ?= 3
PNR_EQ_LIBS   = $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(foreach name,$(SYN_LIB_NAMES),$(SYN_LIB_DIR)/$(name).lib) $(PNR_MACRO_LIBS)
pnr_comma := ,
pnr_quote_list = [$(subst $(syn_space),$(pnr_comma)$(syn_space),$(strip $(patsubst %,'%',$(1))))]

.PHONY: pnr-equiv pnr-equiv-ref pnr-equiv-net pnr-equiv-synth pnr-equiv-route pnr-equiv-whole

pnr-equiv: pnr-equiv-synth pnr-equiv-route

pnr-equiv-ref: synth-libs
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run make pnr-synth"; exit 1; }
	@test -d $(PNR_SYN)/stages || { echo "pnr: no synthesis stages, run make pnr-synth"; exit 1; }
	@mkdir -p $(PNR_EQ)
	cp $(PNR_NETLIST) $(PNR_EQ)/syn.v
	gatesyn ref --top $(PNR_TOP) $(addprefix --lib ,$(PNR_EQ_LIBS)) -o $(PNR_EQ)/ref.v \
	  --findings $(PNR_EQ)/findings.txt -F rtl/pnr.f > $(PNR_EQ)/ref.log 2>&1 || { tail -20 $(PNR_EQ)/ref.log; exit 1; }

pnr-equiv-net: synth-libs
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run make pnr-synth"; exit 1; }
	@test -s $(PNR_RESULTS)/6_final.v || { echo "pnr: no routed netlist, run make pnr-layout"; exit 1; }
	@mkdir -p $(PNR_EQ)
	cp $(PNR_NETLIST) $(PNR_EQ)/syn.v
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/net.v

# Job file of one check: name, golden files, candidate files, lines of its own
define pnr_eq_job
	@printf '%s\n' \
	  "input_paths:" \
	  "  - $(2)" \
	  "  - $(3)" \
	  "verilog_design1_top: '$(PNR_TOP)'" \
	  "verilog_design2_top: '$(PNR_TOP)'" \
	  "liberty_files: $(call pnr_quote_list,$(abspath $(PNR_EQ_LIBS)))" \
	  "clock: ['clk', 'tck']" \
	  "control_rule: off" \
	  $(4) \
	  "threads: $(PNR_EQ_THREADS)" \
	  "budget_wall_s: $(PNR_EQ_BUDGET)" \
	  "report_json: 'eq/$(1).json'" \
	  "log_file: 'eq/$(1).log'" > $(PNR_EQ)/$(1).yaml
	@echo "equivalence $(1): eqcheck --config eq/$(1).yaml in $(PNR_DIR)"
	@cd $(PNR_DIR) && start=$$(date +%s); $(HEAVY_LOCK) eqcheck --config eq/$(1).yaml > eq/$(1).out 2>&1; \
	  status=$$?; tail -5 eq/$(1).out; \
	  echo "eqcheck $(1): exit $$status after $$(( $$(date +%s) - start )) s" | tee eq/$(1).result; exit $$status
endef

pnr-equiv-synth: pnr-equiv-ref
	$(call pnr_eq_job,synth,['eq/ref.v'$(pnr_comma) 'eq/ref.v.boxes'],['eq/syn.v'$(pnr_comma) 'eq/ref.v.boxes'],"mode: replace" "golden_x: dont_care" "coarse_cells: true" "hints: ['syn/stages']")

pnr-equiv-route: pnr-equiv-net
	$(call pnr_eq_job,route,'eq/syn.v','eq/net.v',"mode: replace")

pnr-equiv-whole: pnr-equiv-ref pnr-equiv-net
	$(call pnr_eq_job,whole,['eq/ref.v'$(pnr_comma) 'eq/ref.v.boxes'],['eq/net.v'$(pnr_comma) 'eq/ref.v.boxes'],"mode: replace" "golden_x: dont_care" "coarse_cells: true" "hints: ['syn/stages']")

# The synthesized netlist in the layout testbench, from unknown state, with
# the platform's cell models without their timing.
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
pnr-gate-sim:
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST), run make pnr-synth"; exit 1; }
	@mkdir -p $(PNR_DIR)/gate_sim
	poppy sim --timescale 1ns/1ps -nospecify rtl/pkg/cmb_pkg.sv rtl/cfg/pnr/cmb_cfg_pkg.sv \
	  $(PNR_CELL_MODELS) $(PNR_NETLIST) -F dv/macro/models.f dv/tb/cmb_tb_apb.sv dv/tb/pnr/tb_pnr.sv \
	  --top tb_pnr --seed 1 > $(PNR_DIR)/gate_sim/sim.log 2>&1; \
	  status=$$?; tail -5 $(PNR_DIR)/gate_sim/sim.log; \
	  grep -q "TEST PASSED" $(PNR_DIR)/gate_sim/sim.log && exit $$status; exit 1

.DEFAULT_GOAL := $(pnr_default_goal)
