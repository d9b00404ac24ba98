rtl/gbuf/hn_gbuf_ecc_pkg.sv
rtl/gbuf/hn_gbuf_ecc_encode.sv
rtl/gbuf/hn_gbuf_ecc_decode.sv
rtl/gbuf/hn_gbuf_ecc_report.sv
rtl/gbuf/hn_gbuf.sv
