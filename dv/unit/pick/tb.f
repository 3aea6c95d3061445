rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/nptrk/nptrk.f
rtl/nptrk/nk_npt_pick_chk.sv
dv/unit/pick/tb.sv
