rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
rtl/egress/nk_egress_pkg.sv
rtl/egress/nk_egress_ram_q.sv
rtl/egress/nk_egress_trim.sv
rtl/egress/nk_egress_stamps.sv
rtl/egress/nk_egress_lp.sv
rtl/egress/nk_egress_arb.sv
rtl/egress/nk_egress_q.sv
nk_egress_q_formal.sv
