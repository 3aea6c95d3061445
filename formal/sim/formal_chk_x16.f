formal/sim/nk_xlat_formal_chk.sv
