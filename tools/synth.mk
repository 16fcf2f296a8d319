# Synthesis and timing at the ASAP7 slow corner (RVT, SS), included by the Makefile

# Keep the including Makefile's default goal, wherever the include stands
syn_default_goal := $(.DEFAULT_GOAL)

BUILD       ?= tb_mix
UNIT        ?= cmb_collar
PARAMS      ?=
SYN_DIR     ?= build/syn
SYN_LIST    ?= rtl/$(BUILD).f
SYN_THREADS ?= $(shell nproc)
SYN_UNIT_SDC ?= syn/unit.sdc
SYN_MAX_FANOUT ?=
SYN_FIGURES ?=
SYN_SPLIT_DIR = $(SYN_DIR)/$(BUILD)_split
SYN_GROUPS  ?= $(shell sed -n 's/.*NUM_GROUPS *= *\([0-9][0-9]*\);.*/\1/p' rtl/cfg/$(BUILD)/cmb_cfg_pkg.sv)

ASAP7_DIR   = $(FLOW_HOME)/platforms/asap7
ASAP7_NLDM  = $(ASAP7_DIR)/lib/NLDM
SYN_LIB_DIR ?= $(SYN_DIR)/lib

# The sequential library comes first because it sets the time unit (ps).
SYN_LIB_NAMES = asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                asap7sc7p5t_OA_RVT_SS_nldm_211120
SYN_LIBS = $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
           $(foreach name,$(SYN_LIB_NAMES),$(SYN_LIB_DIR)/$(name).lib)
SYN_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
           $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# Units whose hierarchy stays in the netlist and in the per-unit slack table
SYN_KEEP = cmb_tap cmb_jtag_bridge cmb_apb_slave cmb_regs cmb_prog_store \
           cmb_reg_arbiter cmb_results_window cmb_prog_rom cmb_scheduler \
           cmb_sched_plan cmb_sched_launch cmb_group cmb_group_seq cmb_seq_context \
           cmb_collar cmb_addr_gen cmb_bg_gen cmb_compare cmb_ra \
           cmb_fail_fifo cmb_fail_collect cmb_diag_log cmb_repair_reg cmb_fuse_ctrl \
           $(SYN_ROM_KEEP)

# The ROM collar is elaborated only in builds with ROMs, whose instance tables
# hold golden signatures, and synthesis refuses to keep a module it did not build
SYN_ROM_KEEP = $(if $(shell grep -s -l "golden = DATA_W'" rtl/cfg/$(BUILD)/cmb_cfg_pkg.sv),cmb_rom_collar cmb_misr)

syn_empty :=
syn_space := $(syn_empty) $(syn_empty)
SYN_UNIT_TAG = $(UNIT)$(if $(strip $(PARAMS)),_$(subst =,,$(subst $(syn_space),_,$(strip $(PARAMS)))))

# Synthesis only warns about a constraint that names nothing or that it cannot
# run (SDC-002) and goes on without it, so such a run fails
syn_sdc_check = if grep -q "SDC-002" $(1); then grep "SDC-002" $(1) | head -20; \
  sed -i "s/^result pass$$/result fail: constraints not applied (SDC-002)/" $(2); status=1; fi;

# syn_run: top, file list, constraints, output folder, parameters, black
# boxes. The summary gets the wall time, the peak memory and the layout
# estimate from the log. The run fails on a latch, an untimed clock, negative
# setup slack or a stop in synthesis, after every report is written.
define syn_run
	@rm -rf $(4) && mkdir -p $(4)
	@echo "synth: $(1) $(5) from $(2), reports in $(4)"
	@start=$$(date +%s); \
	TMPDIR=/tmp /usr/bin/time -f "peak_memory_mb %M" -o $(4)/memory.txt \
	  gatesyn tools/synth.tcl top=$(1) list=$(2) sdc=$(3) out=$(4) \
	  "libs=$(SYN_LIBS)" "lefs=$(SYN_LEFS)" "keep=$(SYN_KEEP)" "params=$(5)" \
	  "blackbox=$(6)" "max_fanout=$(SYN_MAX_FANOUT)" "figures=$(SYN_FIGURES)" threads=$(SYN_THREADS) > $(4)/synth.log 2>&1; \
	status=$$?; \
	if [ ! -s $(4)/summary.txt ]; then \
	  grep -E "ERROR|Error" $(4)/synth.log | head -20; \
	  echo "result fail: no summary, see $(4)/synth.log" >> $(4)/summary.txt; \
	  status=1; \
	fi; \
	$(call syn_sdc_check,$(4)/synth.log,$(4)/summary.txt) \
	echo "wall_seconds $$(( $$(date +%s) - start ))" >> $(4)/summary.txt; \
	awk '/^peak_memory_mb/ {print $$1, int($$2 / 1024)}' $(4)/memory.txt >> $(4)/summary.txt; \
	grep -o "\[FLOW-040\] .*" $(4)/synth.log | sed "s/^.FLOW-040. /estimate /" >> $(4)/summary.txt; \
	cat $(4)/summary.txt; \
	if [ -s $(4)/units.txt ]; then echo "worst units:"; sort -g -k2 $(4)/units.txt | head -10; fi; \
	exit $$status
endef

.PHONY: synth synth-unit synth-split synth-split-top synth-boxed synth-join synth-libs synth-check

synth-check:
	@command -v gatesyn >/dev/null || { echo "synth: gatesyn is not on PATH"; exit 1; }
	@test -x /usr/bin/time || { echo "synth: /usr/bin/time is missing"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f $(SYN_LIST) || { echo "synth: no file list $(SYN_LIST)"; exit 1; }

synth-libs: synth-check $(foreach name,$(SYN_LIB_NAMES),$(SYN_LIB_DIR)/$(name).lib)

# The flow keeps these libraries compressed; synthesis reads plain copies.
$(SYN_LIB_DIR)/%.lib: $(ASAP7_NLDM)/%.lib.gz
	@mkdir -p $(SYN_LIB_DIR)
	gunzip -c $< > $@.part && mv $@.part $@

synth: synth-libs
	$(call syn_run,cmb_top,$(SYN_LIST),syn/cmb.sdc,$(SYN_DIR)/$(BUILD),)

synth-unit: synth-libs
	$(call syn_run,$(UNIT),$(SYN_LIST),$(SYN_UNIT_SDC),$(SYN_DIR)/unit/$(SYN_UNIT_TAG),$(PARAMS))

# The build in parts, one process after the other: every group alone under
# group.sdc, then the top with the groups as black boxes under cmb.sdc. The
# figures are summed into SYN_SPLIT_DIR/summary.txt and units.txt, and the
# top part is then timed against the groups' budgets (synth-boxed).
synth-split: synth-libs
	@test -n "$(SYN_GROUPS)" || { echo "synth: no NUM_GROUPS in rtl/cfg/$(BUILD)"; exit 1; }
	@status=0; \
	for group in $$(seq 0 $$(( $(SYN_GROUPS) - 1 ))); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=cmb_group PARAMS=GROUP=$$group \
	    BUILD=$(BUILD) SYN_LIST=$(SYN_LIST) SYN_UNIT_SDC=syn/group.sdc \
	    SYN_DIR=$(SYN_SPLIT_DIR) SYN_LIB_DIR=$(SYN_LIB_DIR) SYN_THREADS=$(SYN_THREADS) \
	    "SYN_MAX_FANOUT=$(SYN_MAX_FANOUT)" "SYN_FIGURES=$(SYN_FIGURES)" || status=1; \
	done; \
	$(MAKE) --no-print-directory synth-split-top BUILD=$(BUILD) SYN_LIST=$(SYN_LIST) \
	  SYN_DIR=$(SYN_DIR) SYN_LIB_DIR=$(SYN_LIB_DIR) SYN_THREADS=$(SYN_THREADS) || status=1; \
	tools/synth-sum $(SYN_SPLIT_DIR) $(SYN_GROUPS) || status=1; \
	$(MAKE) --no-print-directory synth-boxed BUILD=$(BUILD) SYN_DIR=$(SYN_DIR) \
	  SYN_LIB_DIR=$(SYN_LIB_DIR) || status=1; \
	exit $$status

synth-split-top: synth-libs
	$(call syn_run,cmb_top,$(SYN_LIST),syn/cmb.sdc,$(SYN_SPLIT_DIR)/top,,cmb_group)

# syn_time: folder holding cmb_top.v, libraries, broadcast registers, verdict. Static
# timing of a netlist of cmb_top under cmb.sdc with the reset network ideal,
# the worst path across each group's border in borders.txt, and the fan-out
# and worst path of each broadcast register in sources.txt.
SYN_RESET_REGISTER = u_reset_sync.stage?1?*

# Registers that drive the groups from the central units, and the group
# registers that take each of them on to the collars
SYN_BROADCASTS = u_fuse_ctrl.*chain_shift?_* u_fuse_ctrl.capture?_* u_fuse_ctrl.update?_* \
                 u_scheduler.test_start?_* u_scheduler.u_launch.launch_ctx* \
                 u_scheduler.u_launch.launch_collars* u_scheduler.u_launch.launch_session* \
                 u_prog_store.rsp_elem* \
                 g_group*.u_group.chain_shift?_* g_group*.u_group.chain_capture?_* \
                 g_group*.u_group.chain_update?_* g_group*.u_group.clear?_*

define syn_time
	@start=$$(date +%s); \
	parts=$$(for g in $$(seq 0 $$(( $(SYN_GROUPS) - 1 ))); do printf 'g_group?%s?.u_group ' $$g; done); \
	TMPDIR=/tmp /usr/bin/time -f "peak_memory_mb %M" -o $(1)/memory.txt \
	  gatesyn tools/synth-time.tcl top=cmb_top netlist=$(1)/cmb_top.v sdc=syn/cmb.sdc \
	  out=$(1) "libs=$(2)" "lefs=$(SYN_LEFS)" "parts=$$parts" "ideal=$(SYN_RESET_REGISTER)" \
	  "sources=$(3)" verdict=$(4) > $(1)/time.log 2>&1; \
	status=$$?; \
	if [ ! -s $(1)/summary.txt ]; then \
	  grep -E "ERROR|Error" $(1)/time.log | head -20; \
	  echo "result fail: no summary, see $(1)/time.log" >> $(1)/summary.txt; \
	  status=1; \
	fi; \
	$(call syn_sdc_check,$(1)/time.log,$(1)/summary.txt) \
	echo "wall_seconds $$(( $$(date +%s) - start ))" >> $(1)/summary.txt; \
	awk '/^peak_memory_mb/ {print $$1, int($$2 / 1024)}' $(1)/memory.txt >> $(1)/summary.txt; \
	cat $(1)/summary.txt; \
	if [ -s $(1)/units.txt ]; then echo "worst units:"; sort -g -k2 $(1)/units.txt | head -10; fi; \
	exit $$status
endef

# The top part of synth-split timed again with a model of each group at its
# instance, which gives every group pin the time that the group's own run
# measured there (tools/synth-boxlib), so that each path between a group and
# the central units or another group is checked as the sum of its halves.
# Reports in SYN_SPLIT_DIR/boxed.
SYN_BOX_DIR = $(SYN_SPLIT_DIR)/boxed

synth-boxed: synth-libs
	@test -n "$(SYN_GROUPS)" || { echo "synth: no NUM_GROUPS in rtl/cfg/$(BUILD)"; exit 1; }
	@rm -rf $(SYN_BOX_DIR) && mkdir -p $(SYN_BOX_DIR)
	tools/synth-boxlib $(SYN_SPLIT_DIR) $(SYN_GROUPS) $(SYN_BOX_DIR)/cmb_group.lib
	tools/synth-join $(SYN_SPLIT_DIR) $(SYN_GROUPS) $(SYN_BOX_DIR)/cmb_top.v --boxes
	$(call syn_time,$(SYN_BOX_DIR),$(SYN_LIBS) $(SYN_BOX_DIR)/cmb_group.lib,,whole)

# The parts of synth-split joined into one netlist of cmb_top and timed whole,
# so that every path between a group and the central units, and every net from
# the central units to the collars, is timed with its real loads. Reports in
# SYN_SPLIT_DIR/joined.
# SYN_JOIN_REAL (for example 0,1,2,3) joins only those groups and keeps the
# others as the boxes of synth-boxed, in a share of the memory.
SYN_JOIN_REAL ?=
SYN_JOIN_DIR = $(SYN_SPLIT_DIR)/joined$(if $(SYN_JOIN_REAL),_$(subst $(syn_comma),_,$(SYN_JOIN_REAL)))
syn_comma := ,

synth-join: synth-libs
	@test -n "$(SYN_GROUPS)" || { echo "synth: no NUM_GROUPS in rtl/cfg/$(BUILD)"; exit 1; }
	@rm -rf $(SYN_JOIN_DIR) && mkdir -p $(SYN_JOIN_DIR)
	$(if $(SYN_JOIN_REAL),tools/synth-boxlib $(SYN_SPLIT_DIR) $(SYN_GROUPS) $(SYN_JOIN_DIR)/cmb_group.lib --except $(SYN_JOIN_REAL))
	tools/synth-join $(SYN_SPLIT_DIR) $(SYN_GROUPS) $(SYN_JOIN_DIR)/cmb_top.v $(if $(SYN_JOIN_REAL),--real $(SYN_JOIN_REAL))
	$(call syn_time,$(SYN_JOIN_DIR),$(SYN_LIBS)$(if $(SYN_JOIN_REAL), $(SYN_JOIN_DIR)/cmb_group.lib),$(SYN_BROADCASTS),borders)

.DEFAULT_GOAL := $(syn_default_goal)
