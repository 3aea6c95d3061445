rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/front/front.f
-f rtl/egress/egress.f
-f rtl/nptrk/nptrk.f
-f rtl/regs/regs.f
-f rtl/tracker/tracker.f
rtl/top/nk_ntb_top.sv
