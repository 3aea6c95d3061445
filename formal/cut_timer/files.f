rtl/pkg/nk_pkg.sv
rtl/tracker/nk_cut_timer.sv
nk_cut_timer_formal.sv
