rtl/nptrk/nk_npt_pkg.sv
rtl/nptrk/nk_npt_pick_first.sv
rtl/nptrk/nk_npt_pick.sv
rtl/nptrk/nk_npt_alloc.sv
rtl/nptrk/nk_npt_match.sv
rtl/nptrk/nk_npt_timeout.sv
rtl/nptrk/nk_np_tracker.sv
