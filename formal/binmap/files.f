rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
rtl/tracker/nk_binmap_hash.sv
rtl/tracker/nk_desc_fifo.sv
rtl/tracker/nk_binmap_stash.sv
rtl/tracker/nk_binmap_freelist.sv
rtl/tracker/nk_binmap.sv
rtl/tracker/nk_bitmap.sv
rtl/tracker/nk_trk_core.sv
nk_binmap_formal.sv
