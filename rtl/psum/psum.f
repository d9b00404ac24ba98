rtl/psum/hn_psum_pkg.sv
rtl/psum/hn_psum_walk.sv
rtl/psum/hn_psum_stream.sv
rtl/psum/hn_psum_outstanding.sv
rtl/psum/hn_psum_spill.sv
rtl/psum/hn_psum_reload.sv
rtl/psum/hn_psum.sv
