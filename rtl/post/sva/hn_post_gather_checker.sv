// Post-processing gather checker

module hn_post_gather_checker
  import hn_pkg::*;
  import hn_post_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          flush,
    input logic                                          in_valid,
    input logic                                          in_ready,
    input logic                                          in_pooled,
    input logic                                          in_take,
    input logic                                          marker_only,
    input logic [GATHER_ENTRIES-1:0]                     entry_hit,
    input logic [GATHER_ENTRIES-1:0]                     entry_free,
    input logic [GATHER_ENTRIES-1:0]                     entry_full,
    input logic [GATHER_ENTRIES-1:0][    WORD_BYTES-1:0] entry_have_q,
    input logic [GATHER_ENTRIES-1:0][GATHER_COUNT_W-1:0] entry_count_q,
    input logic [GATHER_ENTRIES-1:0][GATHER_COUNT_W-1:0] entry_needed_q,
    input logic [    WORD_BYTES-1:0]                     in_have,
    input logic                                          drain
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check a word index is open in at most one entry
  a_single_hit :
  assert property ($onehot0(entry_hit))
  else $error("hn_post_gather: word open in two entries");

  for (genvar entry = 0; entry < GATHER_ENTRIES; entry++) begin : gen_entry
    // Check an open word never holds more values than it needs
    a_count_bound :
    assert property (!entry_free[entry] |-> entry_count_q[entry] <= entry_needed_q[entry])
    else
      $error(
          "hn_post_gather: entry %0d holds %0d of %0d values",
          entry,
          entry_count_q[entry],
          entry_needed_q[entry]
      );
  end

  // Check an unpooled word takes each byte once
  logic byte_again;

  always_comb begin
    byte_again = 1'b0;
    for (int entry = 0; entry < GATHER_ENTRIES; entry++) begin
      byte_again |= entry_hit[entry] & ((in_have & entry_have_q[entry]) != '0);
    end
  end

  a_byte_once :
  assert property (in_take && !marker_only && !in_pooled |-> !byte_again)
  else $error("hn_post_gather: unpooled byte written twice");

  c_table_full :
  cover property (in_valid && !in_ready && !flush);

  c_pooled_drain :
  cover property (drain && in_pooled);

  c_all_full :
  cover property (entry_full == '1);

endmodule
