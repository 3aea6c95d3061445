rtl/front/nk_rx_credit_chk.sv
rtl/front/nk_rx_frame_chk.sv
rtl/front/nk_xlat_chk.sv
