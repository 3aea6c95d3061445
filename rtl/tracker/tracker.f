rtl/tracker/nk_binmap_hash.sv
rtl/tracker/nk_desc_fifo.sv
rtl/tracker/nk_binmap_stash.sv
rtl/tracker/nk_binmap_freelist.sv
rtl/tracker/nk_binmap.sv
rtl/tracker/nk_bitmap.sv
rtl/tracker/nk_trk_core.sv
rtl/tracker/nk_cut_timer.sv
rtl/tracker/nk_epoch.sv
rtl/tracker/nk_compact.sv
rtl/tracker/nk_drain.sv
rtl/tracker/nk_logwr.sv
rtl/tracker/nk_trk_regs.sv
rtl/tracker/nk_tracker.sv
