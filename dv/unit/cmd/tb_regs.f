rtl/hn_pkg.sv
-f rtl/regs/regs.f
-f rtl/regs/regs_sva.f
dv/unit/cmd/tb_hn_regs.sv
