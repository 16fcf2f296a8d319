`verilator_config
// Each waiver names what it covers and why.

// Packages hold the whole memory table and every encoding; each build uses part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cmb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*/cmb_cfg_pkg.sv"

// Interfaces carry full-width buses and the later units' fields; a modport user reads only its part.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// Functions of the table packages take 32-bit indices by convention.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfg/*/cmb_cfg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/cmb_pkg.sv"

// The launch interface's signal and the group port that carries the interface share the name launch;
// the port is always used as launch.<signal>, so there is no ambiguity.
lint_off -rule VARHIDDEN -file "*rtl/if/cmb_launch_if.sv"

// abort is a command name in the specification; it is a reserved word only in C++ code Verilator emits,
// which renames it.
lint_off -rule SYMRSVDWORD -file "*rtl/if/cmb_launch_if.sv"
lint_off -rule SYMRSVDWORD -file "*rtl/if/cmb_ctrl_if.sv"

// Generated scheduler test tables declare every width of the package, as the shipped tables do.
lint_off -rule UNUSEDPARAM -file "*dv/tests/cases/sched_tables/*/cmb_cfg_pkg.sv"

// The RAM wrapper takes the full-width flat port of a memory; each macro reads only the low bits of
// the address and data, only the register file takes the mask, and only the one-port macros share
// an address.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/cmb_ram.sv"

// The platform macros have no test pin and nothing else in the layout top reads mem_test, so that
// output of cmb_top is left open there.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/cmb_pnr_top.sv" -match "*'mem_test'"

// A group without spares has no chain segment; its registered chain controls then go unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/group/cmb_group.sv" -match "*chain_*"

// Window bits above a build's own spare count stay unused in a build with fewer than six spares.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fuse/cmb_fuse_walk.sv" -match "*window_mask*"
