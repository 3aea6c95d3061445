-f rtl/front/front_chk.f
-f rtl/egress/egress_chk.f
-f rtl/nptrk/nptrk_chk.f
-f rtl/regs/regs_chk.f
