rtl/nptrk/nk_np_tracker_chk.sv
