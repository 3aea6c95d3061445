rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/egress/egress.f
nk_egress_x16_formal.sv
