rtl/wpath/sva/hn_wpath_checker.sv
rtl/wpath/sva/hn_wpath_bind.sv
