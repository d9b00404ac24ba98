[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top hn_formal_gbuf_ecc hn_pkg.sv hn_gbuf_ecc_pkg.sv hn_gbuf_ecc_encode.sv hn_gbuf_ecc_decode.sv hn_formal_gbuf_ecc.sv
prep -top hn_formal_gbuf_ecc

[files]
../../rtl/hn_pkg.sv
../../rtl/gbuf/hn_gbuf_ecc_pkg.sv
../../rtl/gbuf/hn_gbuf_ecc_encode.sv
../../rtl/gbuf/hn_gbuf_ecc_decode.sv
hn_formal_gbuf_ecc.sv
