formal/sim/nk_binmap_formal_chk.sv
formal/sim/nk_epoch_formal_chk.sv
formal/sim/nk_cut_timer_formal_chk.sv
