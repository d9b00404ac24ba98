rtl/gbuf/sva/hn_gbuf_checker.sv
rtl/gbuf/sva/hn_gbuf_ecc_report_checker.sv
rtl/gbuf/sva/hn_gbuf_bind.sv
