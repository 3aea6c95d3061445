rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/front/front.f
-f rtl/front/front_chk.f
dv/unit/rx_frame/tb.sv
