rtl/regs/nk_regs_chk.sv
rtl/regs/nk_err_chk.sv
rtl/regs/nk_doorbell_chk.sv
rtl/regs/nk_msix_chk.sv
rtl/regs/nk_local_req_chk.sv
