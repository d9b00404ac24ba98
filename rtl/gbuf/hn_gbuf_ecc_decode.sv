// Buffer SECDED decoder

module hn_gbuf_ecc_decode
  import hn_pkg::*;
  import hn_gbuf_ecc_pkg::*;
(
    input  logic [ GB_CODE_W-1:0] code,
    output logic [    WORD_W-1:0] data,
    output logic [GB_CHECK_W-1:0] syndrome,
    output logic                  corrected,
    output logic                  uncorrectable
);

  localparam logic [ECC_POSITION_W-1:0] LastPosition = ECC_POSITION_W'(GB_CODE_W - 1);

  logic [       WORD_W-1:0] stored_data;
  logic [ECC_HAMMING_W-1:0] stored_hamming;
  logic [       WORD_W-1:0] flip;
  logic                     odd;
  logic                     position_valid;

  assign stored_data = code[WORD_W-1:0];
  assign stored_hamming = code[WORD_W+:ECC_HAMMING_W];

  // Compare the Hamming bits with those of the data read, and take the parity of the whole word
  for (genvar bit_index = 0; bit_index < ECC_HAMMING_W; bit_index++) begin : gen_syndrome
    localparam logic [WORD_W-1:0] Cover = ecc_cover(bit_index);

    assign syndrome[bit_index] = ^(stored_data & Cover) ^ stored_hamming[bit_index];
  end

  assign syndrome[ECC_PARITY_BIT] = ^code;
  assign odd = syndrome[ECC_PARITY_BIT];

  // Flip the data bit that the syndrome names
  for (genvar bit_index = 0; bit_index < WORD_W; bit_index++) begin : gen_correct
    localparam logic [ECC_POSITION_W-1:0] Position = ecc_position(bit_index);

    assign flip[bit_index] = odd & (syndrome[ECC_POSITION_W-1:0] == Position);
  end

  assign data = stored_data ^ flip;

  // Classify the syndrome
  assign position_valid = syndrome[ECC_POSITION_W-1:0] <= LastPosition;
  assign corrected = odd & position_valid;
  assign uncorrectable = odd ? ~position_valid : (syndrome[ECC_POSITION_W-1:0] != '0);

endmodule
