// Buffer SECDED code

package hn_gbuf_ecc_pkg;

  import hn_pkg::*;

  localparam int ECC_HAMMING_W = GB_CHECK_W - 1;
  localparam int ECC_PARITY_BIT = GB_CHECK_W - 1;
  localparam int ECC_POSITION_W = ECC_HAMMING_W;
  localparam int ECC_POSITIONS = 1 << ECC_POSITION_W;

  // Hamming position of data bit index: the (index+1)-th integer from 3 up that is no power of two
  function automatic logic [ECC_POSITION_W-1:0] ecc_position(int index);
    logic [ECC_POSITION_W-1:0] position;
    int found;
    position = '0;
    found = 0;
    for (int candidate = 3; candidate < ECC_POSITIONS; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        if (found == index) begin
          position = ECC_POSITION_W'(candidate);
        end
        found++;
      end
    end
    return position;
  endfunction

  // Data bits that feed check bit check. The overall parity c7 covers every data bit and c0 to c6,
  // so a data bit enters it once for itself and once per set bit of its position. Only the data
  // bits whose position has an even number of set bits remain, and the parity tree then needs no
  // other check bit.
  function automatic logic [WORD_W-1:0] ecc_cover(int check);
    logic [WORD_W-1:0] members;
    logic [ECC_POSITION_W-1:0] position;
    for (int index = 0; index < WORD_W; index++) begin
      position = ecc_position(index);
      if (check == ECC_PARITY_BIT) begin
        members[index] = ~(^position);
      end else begin
        members[index] = position[check];
      end
    end
    return members;
  endfunction

endpackage
