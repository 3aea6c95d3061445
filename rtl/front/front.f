rtl/front/nk_rx_decode.sv
rtl/front/nk_rx_credit.sv
rtl/front/nk_rx_frame.sv
