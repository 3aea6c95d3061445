formal/sim/nk_np_tracker_formal_chk.sv
formal/sim/nk_egress_x16_formal_chk.sv
