rtl/egress/nk_egress_ram_q_chk.sv
rtl/egress/nk_egress_stamps_chk.sv
rtl/egress/nk_egress_q_chk.sv
rtl/egress/nk_tx_frame_chk.sv
