// Head-register FIFO checker

module hn_post_head_fifo_checker #(
    parameter int DEPTH = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     in_ready,
    input logic                     head_valid_q,
    input logic [$clog2(DEPTH)-1:0] body_count_q
);

  localparam int CountWidth = $clog2(DEPTH);
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(DEPTH - 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check the body is written only at a free entry
  a_write_entry_free :
  assert property (in_valid && in_ready |-> body_count_q != CountFull)
  else $error("hn_post_head_fifo: word accepted with every body entry held");

  // Check the head fills before the body
  a_head_before_body :
  assert property (body_count_q != '0 |-> head_valid_q)
  else $error("hn_post_head_fifo: body holds %0d words behind an empty head", body_count_q);

  c_body_full :
  cover property (body_count_q == CountFull);

endmodule
