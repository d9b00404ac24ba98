// SECDED code of the buffer words

module hn_formal_gbuf_ecc
  import hn_pkg::*;
(
    input logic [       WORD_W-1:0] data,
    input logic [GB_CODE_BIT_W-1:0] first,
    input logic [GB_CODE_BIT_W-1:0] second
);

  localparam logic [GB_CODE_BIT_W-1:0] LastBit = GB_CODE_BIT_W'(GB_CODE_W - 1);

  logic [GB_CHECK_W-1:0] check;
  logic [ GB_CODE_W-1:0] code;
  logic [ GB_CODE_W-1:0] single;
  logic [ GB_CODE_W-1:0] double;

  logic [    WORD_W-1:0] clean_data;
  logic                  clean_corrected;
  logic                  clean_uncorrectable;
  logic [    WORD_W-1:0] single_data;
  logic                  single_corrected;
  logic                  single_uncorrectable;
  logic                  double_uncorrectable;

  hn_gbuf_ecc_encode u_encode (
      .data (data),
      .check(check)
  );

  // Flip one and two distinct stored bits
  assign code   = {check, data};
  assign single = code ^ (GB_CODE_W'(1) << first);
  assign double = single ^ (GB_CODE_W'(1) << second);

  hn_gbuf_ecc_decode u_clean (
      .code         (code),
      .data         (clean_data),
      .syndrome     (),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  hn_gbuf_ecc_decode u_single (
      .code         (single),
      .data         (single_data),
      .syndrome     (),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  hn_gbuf_ecc_decode u_double (
      .code         (double),
      .data         (),
      .syndrome     (),
      .corrected    (),
      .uncorrectable(double_uncorrectable)
  );

  // Check the three words for any data and any two distinct positions
  always_comb begin
    assume (first <= LastBit);
    assume (second <= LastBit);
    assume (first != second);
    assert (clean_data == data && !clean_corrected && !clean_uncorrectable);
    assert (single_data == data && single_corrected && !single_uncorrectable);
    assert (double_uncorrectable);
  end

endmodule
