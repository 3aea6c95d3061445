formal/sim/nk_np_tracker_formal_chk.sv
formal/sim/nk_xlat_formal_chk.sv
formal/sim/nk_egress_q_formal_chk.sv
