rtl/power/sva/hn_power_checker.sv
rtl/power/sva/hn_power_bind.sv
