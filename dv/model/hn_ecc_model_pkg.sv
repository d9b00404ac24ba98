// Buffer SECDED reference model

package hn_ecc_model_pkg;

  localparam int ECC_DATA_W = 64;
  localparam int ECC_CHECK_W = 8;
  localparam int ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;
  localparam int ECC_HAMMING_W = 7;

  typedef enum int {
    ECC_CLEAN = 0,
    ECC_CORRECTED = 1,
    ECC_UNCORRECTABLE = 2
  } hn_ecc_outcome_e;

  // Result of decoding one stored word
  typedef struct {
    hn_ecc_outcome_e outcome;
    bit [ECC_DATA_W-1:0] data;
    bit [ECC_CHECK_W-1:0] syndrome;
    int flipped_bit;
  } hn_ecc_decode_t;

  function automatic bit is_power_of_two(int value);
    return value > 0 && (value & (value - 1)) == 0;
  endfunction

  // Hamming position of data bit d: the (d+1)-th positive integer that is not a power of two
  function automatic int position(int data_bit);
    int seen;
    seen = -1;
    for (int value = 1; value < 128; value++) begin
      if (is_power_of_two(value)) continue;
      seen++;
      if (seen == data_bit) return value;
    end
    return -1;
  endfunction

  // Data bit at a Hamming position, or -1
  function automatic int data_bit_at(int hamming_position);
    for (int d = 0; d < ECC_DATA_W; d++) if (position(d) == hamming_position) return d;
    return -1;
  endfunction

  // Check bits c0 to c7 of a data word
  function automatic bit [ECC_CHECK_W-1:0] check_bits(bit [ECC_DATA_W-1:0] data);
    bit [ECC_CHECK_W-1:0] check;
    bit [ECC_HAMMING_W-1:0] place;
    int d;
    check = '0;
    d = 0;

    // Walk the positions that are not powers of two, one per data bit
    for (int value = 3; d < ECC_DATA_W; value++) begin
      if (is_power_of_two(value)) continue;
      place = ECC_HAMMING_W'(value);
      for (int j = 0; j < ECC_HAMMING_W; j++) if (place[j]) check[j] ^= data[d];
      d++;
    end
    check[ECC_CHECK_W-1] = ^data ^ ^check[ECC_HAMMING_W-1:0];
    return check;
  endfunction

  // Stored word: data in bits 63:0, check bits in 71:64
  function automatic bit [ECC_CODE_W-1:0] encode(bit [ECC_DATA_W-1:0] data);
    return {check_bits(data), data};
  endfunction

  // Syndrome of a stored word: s[6:0] recomputed XOR stored c0 to c6, s[7] the parity of all bits
  function automatic bit [ECC_CHECK_W-1:0] syndrome(bit [ECC_CODE_W-1:0] stored);
    bit [ECC_CHECK_W-1:0] recomputed;
    bit [ECC_CHECK_W-1:0] result;
    recomputed = check_bits(stored[ECC_DATA_W-1:0]);
    result[ECC_HAMMING_W-1:0] = recomputed[ECC_HAMMING_W-1:0] ^
        stored[ECC_DATA_W+:ECC_HAMMING_W];
    result[ECC_CHECK_W-1] = ^stored;
    return result;
  endfunction

  // Decode as the syndrome table of the specification states it
  function automatic hn_ecc_decode_t decode(bit [ECC_CODE_W-1:0] stored);
    hn_ecc_decode_t result;
    bit [ECC_CHECK_W-1:0] s;
    int low;
    s = syndrome(stored);
    low = int'(s[ECC_HAMMING_W-1:0]);
    result.syndrome = s;
    result.data = stored[ECC_DATA_W-1:0];
    result.flipped_bit = -1;
    if (s == 0) begin
      result.outcome = ECC_CLEAN;
    end else if (!s[ECC_CHECK_W-1]) begin
      result.outcome = ECC_UNCORRECTABLE;
    end else if (low == 0) begin
      result.outcome = ECC_CORRECTED;
      result.flipped_bit = ECC_CODE_W - 1;
    end else if (is_power_of_two(low)) begin
      result.outcome = ECC_CORRECTED;
      result.flipped_bit = ECC_DATA_W + $clog2(low);
    end else if (data_bit_at(low) >= 0) begin
      result.outcome = ECC_CORRECTED;
      result.flipped_bit = data_bit_at(low);
      result.data[result.flipped_bit] = ~result.data[result.flipped_bit];
    end else begin
      result.outcome = ECC_UNCORRECTABLE;
    end
    return result;
  endfunction

  // Stored word with the given stored bits inverted
  function automatic bit [ECC_CODE_W-1:0] flip(bit [ECC_CODE_W-1:0] stored, int first,
                                               int second = -1);
    bit [ECC_CODE_W-1:0] result;
    result = stored;
    if (first >= 0 && first < ECC_CODE_W) result[first] = ~result[first];
    if (second >= 0 && second < ECC_CODE_W) result[second] = ~result[second];
    return result;
  endfunction

  // Errors found by decoding every single and a sample of double flips of one word, 0 when the
  // model holds its own rules
  function automatic int self_check(bit [ECC_DATA_W-1:0] data, int pairs_step);
    bit [ECC_CODE_W-1:0] stored;
    int errors;
    errors = 0;
    stored = encode(data);
    if (encode('0) != '0) errors++;
    if (position(0) != 3 || position(1) != 5 || position(ECC_DATA_W - 1) != 71) errors++;
    if (syndrome(stored) != 0 || decode(stored).outcome != ECC_CLEAN) errors++;
    for (int k = 0; k < ECC_CODE_W; k++) begin
      hn_ecc_decode_t result;
      result = decode(flip(stored, k));
      if (result.outcome != ECC_CORRECTED || result.flipped_bit != k || result.data != data)
        errors++;
    end
    for (int k = 0; k < ECC_CODE_W; k++) begin
      for (int m = k + 1; m < ECC_CODE_W; m += pairs_step) begin
        if (decode(flip(stored, k, m)).outcome != ECC_UNCORRECTABLE) errors++;
      end
    end
    return errors;
  endfunction

endpackage
