formal/sim/nk_np_tracker_formal_chk.sv
