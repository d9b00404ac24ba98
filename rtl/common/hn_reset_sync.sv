// Reset synchronizer

module hn_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  // The chain is the one place where the reset net is also flopped as data
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two clock edges
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_n_sync = stage_q[1];

endmodule
