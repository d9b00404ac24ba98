// Skid buffer checker

module hn_skid_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Record a stalled word. A flush drops it, and the asynchronous reset clears the record, because
  // a gated clock can stop across a reset and a sampled reset would then never disable the check.
  logic out_wait_q;
  logic [WIDTH-1:0] out_wait_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wait_q <= 1'b0;
    end else begin
      out_wait_q <= out_valid && !out_ready && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      out_wait_data_q <= out_data;
    end
  end

  // Check the offered word holds until taken
  a_out_hold :
  assert property (out_wait_q |-> out_valid && out_data == out_wait_data_q)
  else $error("hn_skid: output changed while stalled");

  // Check ready comes from state alone
  a_ready_from_state :
  assert property (in_ready == !skid_valid_q)
  else $error("hn_skid: in_ready not the inverse of the skid flag");

  a_skid_needs_main :
  assert property (skid_valid_q |-> out_valid)
  else $error("hn_skid: skid entry held with the output empty");

  c_in_stall :
  cover property (in_valid && !in_ready);

  c_skid_used :
  cover property (skid_valid_q && out_ready);

  c_flush_drop :
  cover property (flush && out_valid);

endmodule
