rtl/tracker/nk_cut_timer.sv
rtl/tracker/nk_epoch.sv
rtl/tracker/nk_compact.sv
rtl/tracker/nk_drain.sv
rtl/tracker/nk_logwr.sv
rtl/tracker/nk_trk_regs.sv
rtl/tracker/nk_tracker.sv
