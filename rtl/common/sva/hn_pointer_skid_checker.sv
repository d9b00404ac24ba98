// Pointer skid buffer checker

module hn_pointer_skid_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [      1:0] entry_valid_q,
    input logic             write_ptr_q,
    input logic             read_ptr_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Record a stalled word. The asynchronous reset clears the record, because a gated clock can
  // stop across a reset and a sampled reset would then never disable the check.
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
  else $error("hn_pointer_skid: output changed while stalled");

  // Check ready comes from state alone
  a_ready_from_state :
  assert property (in_ready == !entry_valid_q[write_ptr_q])
  else $error("hn_pointer_skid: in_ready not taken from the write entry flag");

  // Check the pointers meet only when the buffer is empty or full
  a_pointers_agree :
  assert property ((write_ptr_q == read_ptr_q) |-> (entry_valid_q == 2'b00 || entry_valid_q == 2'b11))
  else $error("hn_pointer_skid: pointers equal with one entry held");

  a_pointers_apart :
  assert property ((write_ptr_q != read_ptr_q) |-> entry_valid_q[read_ptr_q]
      && !entry_valid_q[write_ptr_q])
  else $error("hn_pointer_skid: pointers apart without exactly the read entry held");

  // Check a word pushed into an empty buffer is offered next cycle
  a_push_to_output :
  assert property (in_valid && in_ready && !out_valid && !flush |=> out_valid && out_data == $past(
      in_data
  ))
  else $error("hn_pointer_skid: pushed word not offered");

  c_in_stall :
  cover property (in_valid && !in_ready);

  c_full_pop :
  cover property (entry_valid_q == 2'b11 && out_ready);

endmodule
