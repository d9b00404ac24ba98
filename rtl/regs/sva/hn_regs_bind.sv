// Register block checker binds

bind hn_regs hn_regs_checker u_checker (.*);

bind hn_regs_ecc hn_regs_ecc_checker u_checker (.*);
