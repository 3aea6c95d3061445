rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/tracker/tracker.f
-f rtl/tracker/tracker_chk.f
dv/unit/binmap/binmap_tb_pkg.sv
dv/unit/binmap/tb.sv
