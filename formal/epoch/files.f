rtl/pkg/nk_pkg.sv
rtl/tracker/nk_epoch.sv
nk_epoch_formal.sv
