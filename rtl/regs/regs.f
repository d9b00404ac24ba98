rtl/regs/hn_regs_counter.sv
rtl/regs/hn_regs.sv
