// Ring FIFO checker

module hn_post_ring_fifo_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [          DEPTH-1:0] write_ptr_q,
    input logic [          DEPTH-1:0] read_ptr_q,
    input logic [$clog2(DEPTH+1)-1:0] level_q
);

  localparam int LevelWidth = $clog2(DEPTH + 1);
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(DEPTH);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Rotate the read pointer by the level
  logic [DEPTH-1:0] write_ptr_expected;

  always_comb begin
    write_ptr_expected = read_ptr_q;
    for (int step = 0; step < DEPTH; step++) begin
      if (LevelWidth'(step) < level_q) begin
        write_ptr_expected = {write_ptr_expected[DEPTH-2:0], write_ptr_expected[DEPTH-1]};
      end
    end
  end

  // Check the pointers stay one-hot and the level apart
  a_write_ptr_onehot :
  assert property ($onehot(write_ptr_q))
  else $error("hn_post_ring_fifo: write pointer %b not one-hot", write_ptr_q);

  a_read_ptr_onehot :
  assert property ($onehot(read_ptr_q))
  else $error("hn_post_ring_fifo: read pointer %b not one-hot", read_ptr_q);

  a_pointer_distance :
  assert property (write_ptr_q == write_ptr_expected)
  else
    $error(
        "hn_post_ring_fifo: write pointer %b not %0d entries past read pointer %b",
        write_ptr_q,
        level_q,
        read_ptr_q
    );

  // Check a word pushed into an empty FIFO is offered next cycle
  a_push_to_output :
  assert property (in_valid && in_ready && !out_valid |=> out_valid && out_data == $past(in_data))
  else $error("hn_post_ring_fifo: pushed word not offered");

  c_wrap :
  cover property (level_q == LevelFull && out_valid && out_ready);

  c_push_pop :
  cover property (in_valid && in_ready && out_valid && out_ready);

endmodule
