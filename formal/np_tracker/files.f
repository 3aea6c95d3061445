rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/nptrk/nptrk.f
nk_np_tracker_formal.sv
