rtl/nptrk/nk_np_tracker_chk.sv
rtl/nptrk/nk_npt_pick_chk.sv
