`verilator_config

// Only the design is instrumented. The testbenches, the bound checkers (rtl/*/*_chk.sv and
// the formal proofs' simulation twins, formal/sim/*_chk.sv) and the standard package would
// slow every run and are left out of the figures anyway. Covergroups are counted wherever
// they are.
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"
coverage_off -file "*verilated_std.sv"
