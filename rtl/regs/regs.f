rtl/regs/hn_regs_counter.sv
rtl/regs/hn_regs_ecc.sv
rtl/regs/hn_regs.sv
