rtl/power/hn_power.sv
