-f rtl/tracker/tracker_chk.f
