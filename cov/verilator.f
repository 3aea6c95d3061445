--binary
--timing
--assert
--coverage-line
--coverage-user
--x-initial unique
-Wno-fatal
-Wno-lint
-Wno-style
-Wno-ENUMVALUE
-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
cov/verilator.vlt
cov/verilator_std.sv
