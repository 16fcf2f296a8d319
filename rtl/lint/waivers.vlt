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
