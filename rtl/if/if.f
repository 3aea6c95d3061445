rtl/if/nk_csr_if.sv
rtl/if/nk_desc_if.sv
rtl/if/nk_ing_if.sv
rtl/if/nk_lcwr_if.sv
rtl/if/nk_lreq_if.sv
rtl/if/nk_npwr_if.sv
rtl/if/nk_qwr_if.sv
rtl/if/nk_reg_if.sv
rtl/if/nk_tag_if.sv
rtl/if/nk_tmo_if.sv
rtl/if/nk_trk_if.sv
rtl/if/nk_tx_if.sv
rtl/if/nk_refuse_if.sv
