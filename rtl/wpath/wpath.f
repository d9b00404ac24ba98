rtl/wpath/hn_wpath.sv
