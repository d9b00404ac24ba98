// Reset synchronizer checker

module hn_reset_sync_checker (
    input logic clk,
    input logic rst_n_async,
    input logic rst_n_sync
);

  logic [1:0] async_history_q;

  default clocking @(posedge clk);
  endclocking

  // Keep the input seen at the last two edges
  always_ff @(posedge clk) begin
    async_history_q <= {async_history_q[0], rst_n_async};
  end

  // Check the release waits for two clock edges
  a_release_late :
  assert property (disable iff (!rst_n_async) $rose(rst_n_sync) |-> async_history_q == 2'b11)
  else $error("hn_reset_sync: released early");

  // Check the output is low by the edge after the input is seen low
  a_assert_now :
  assert property (!rst_n_async |=> !rst_n_sync)
  else $error("hn_reset_sync: still released under reset");

endmodule
