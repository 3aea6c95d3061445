rtl/front/nk_rx_credit_chk.sv
rtl/front/nk_rx_frame_chk.sv
