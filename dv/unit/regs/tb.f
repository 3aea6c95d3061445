+incdir+dv/unit/regs
rtl/pkg/nk_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/regs/regs_chk.f
dv/unit/regs/regs_stub_owner.sv
dv/unit/regs/tb.sv
dv/unit/regs/model.c
