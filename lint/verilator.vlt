`verilator_config

// The package holds the constants of every unit, and each unit reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nk_pkg.sv"

// Interfaces carry whole headers and records, and each reader takes only the fields it needs.
// Undriven interface signals are still reported.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// The register BAR is 64 KiB aligned, so the low 16 bits of its base address are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nk_ntb_top.sv" -match "*reg_bar_base*"
