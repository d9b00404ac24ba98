rtl/gbuf/sva/hn_gbuf_checker.sv
rtl/gbuf/sva/hn_gbuf_bind.sv
