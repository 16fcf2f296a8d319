`verilator_config
// Each waiver names what it covers and why.

// Packages hold the whole memory table and every encoding; each build uses part of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/cmb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/cfg/*/cmb_cfg_pkg.sv"

// Interfaces carry full-width buses and the later units' fields; a modport user reads only its part.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*.sv"

// Functions of the table packages take 32-bit indices by convention.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cfg/*/cmb_cfg_pkg.sv"
