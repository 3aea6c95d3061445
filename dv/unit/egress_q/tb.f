rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/egress/egress.f
-f rtl/egress/egress_chk.f
+incdir+dv/tb
+incdir+dv/unit/egress_q
dv/unit/egress_q/egq_tb_pkg.sv
dv/unit/egress_q/egq_wide_bench.sv
dv/unit/egress_q/tb.sv
