`verilator_config

// The package holds the constants of every unit, and each unit reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nk_pkg.sv"
