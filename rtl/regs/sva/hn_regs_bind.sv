// Register block checker binds

bind hn_regs hn_regs_checker u_checker (.*);
