rtl/common/nk_fifo.sv
rtl/common/nk_prio_enc.sv
rtl/common/nk_ram_1r1w.sv
rtl/common/nk_ram_1r1w_mask.sv
