formal/sim/nk_egress_x16_formal_chk.sv
