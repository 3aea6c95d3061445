rtl/regs/nk_regs.sv
rtl/regs/nk_err.sv
rtl/regs/nk_doorbell.sv
rtl/regs/nk_msix.sv
rtl/regs/nk_local_req.sv
