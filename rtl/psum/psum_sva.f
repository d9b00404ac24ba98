rtl/psum/sva/hn_psum_checker.sv
rtl/psum/sva/hn_psum_spill_checker.sv
rtl/psum/sva/hn_psum_reload_checker.sv
rtl/psum/sva/hn_psum_outstanding_checker.sv
rtl/psum/sva/hn_psum_bind.sv
