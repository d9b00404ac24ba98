// Psum skid count checker

module hn_psum_outstanding_checker
  import hn_psum_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int ENTRY_BIT = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic [ENTRIES-1:0][      1:0] count_q,
    input logic [        1:0]            skid_valid,
    input logic [        1:0][WIDTH-1:0] skid_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Check each entry's count of queued requests matches the skid
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_queued
    logic [1:0] queued;

    assign queued = 2'(skid_valid[0] && (skid_data[0][ENTRY_BIT] == 1'(entry)))
        + 2'(skid_valid[1] && (skid_data[1][ENTRY_BIT] == 1'(entry)));

    a_outstanding_queued :
    assert property (count_q[entry] == queued)
    else
      $error(
          "hn_psum_outstanding: entry %0d counts %0d queued requests, the skid holds %0d",
          entry,
          count_q[entry],
          queued
      );
  end

  // Check the requests counted per entry never exceed the two skid slots
  a_outstanding :
  assert property (3'(count_q[0]) + 3'(count_q[1]) <= 3'd2)
  else
    $error("hn_psum_outstanding: %0d requests counted in a two-slot skid", count_q[0] + count_q[1]);

endmodule
