rtl/egress/nk_egress_pkg.sv
rtl/egress/nk_egress_ram_q.sv
rtl/egress/nk_egress_trim.sv
rtl/egress/nk_egress_stamps.sv
rtl/egress/nk_egress_lp.sv
rtl/egress/nk_egress_arb.sv
rtl/egress/nk_egress_q.sv
rtl/egress/nk_tx_frame.sv
