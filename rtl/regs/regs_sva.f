rtl/regs/sva/hn_regs_checker.sv
rtl/regs/sva/hn_regs_ecc_checker.sv
rtl/regs/sva/hn_regs_bind.sv
