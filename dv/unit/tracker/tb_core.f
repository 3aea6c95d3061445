rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/tracker/tracker.f
-f rtl/tracker/tracker_chk.f
dv/unit/tracker/tb_trk_model.sv
dv/unit/tracker/tb.sv
