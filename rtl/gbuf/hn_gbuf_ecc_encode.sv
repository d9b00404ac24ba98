// Buffer SECDED encoder

module hn_gbuf_ecc_encode
  import hn_pkg::*;
  import hn_gbuf_ecc_pkg::*;
(
    input  logic [    WORD_W-1:0] data,
    output logic [GB_CHECK_W-1:0] check
);

  // Form each check bit from its own data bits
  for (genvar bit_index = 0; bit_index < GB_CHECK_W; bit_index++) begin : gen_check
    localparam logic [WORD_W-1:0] Cover = ecc_cover(bit_index);

    assign check[bit_index] = ^(data & Cover);
  end

endmodule
