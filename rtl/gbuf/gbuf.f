rtl/gbuf/hn_gbuf.sv
