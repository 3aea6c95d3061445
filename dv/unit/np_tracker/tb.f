rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/nptrk/nptrk.f
-f rtl/nptrk/nptrk_chk.f
+incdir+dv/tb
dv/unit/np_tracker/npt_tb_pkg.sv
dv/unit/np_tracker/npt_pick_ref.sv
dv/unit/np_tracker/tb.sv
formal/sim/nk_np_tracker_formal_chk.sv
