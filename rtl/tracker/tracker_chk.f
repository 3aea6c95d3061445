rtl/tracker/nk_desc_fifo_chk.sv
rtl/tracker/nk_binmap_chk.sv
rtl/tracker/nk_bitmap_chk.sv
rtl/tracker/nk_trk_core_chk.sv
rtl/tracker/nk_cut_timer_chk.sv
rtl/tracker/nk_epoch_chk.sv
rtl/tracker/nk_drain_chk.sv
rtl/tracker/nk_logwr_chk.sv
rtl/tracker/nk_trk_regs_chk.sv
rtl/tracker/nk_tracker_chk.sv
