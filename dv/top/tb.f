+incdir+dv/tb
+incdir+dv/tests
dv/tb/nk_sys_if.sv
dv/tb/nk_port_if.sv
dv/tb/nk_tb_pkg.sv
dv/tests/nk_tests_pkg.sv
dv/tb/nk_port_checker.sv
dv/tb/tb_top.sv
