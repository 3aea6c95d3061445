rtl/pkg/nk_pkg.sv
dv/gls/nk_gls_xcheck.sv
dv/gls/nk_ntb_top.sv
