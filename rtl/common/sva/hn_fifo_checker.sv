// FIFO checker

module hn_fifo_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int LevelWidth = $clog2(DEPTH + 1);
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(DEPTH);

  logic in_push;
  logic out_pop;
  logic [LevelWidth-1:0] level_next;

  assign in_push = in_valid & in_ready;
  assign out_pop = out_valid & out_ready;
  assign level_next = level + LevelWidth'(in_push) - LevelWidth'(out_pop);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check occupancy bounds
  // The level port can hold values past the depth only when DEPTH + 1 is no power of two
  if ((1 << LevelWidth) > DEPTH + 1) begin : gen_level_max
    a_level_max :
    assert property (level <= LevelFull)
    else $error("hn_fifo: level %0d over depth %0d", level, DEPTH);
  end

  a_no_overflow :
  assert property (level == LevelFull |-> !in_ready)
  else $error("hn_fifo: ready while full");

  a_no_underflow :
  assert property (out_valid == (level != '0))
  else $error("hn_fifo: out_valid disagrees with level %0d", level);

  a_level_step :
  assert property (##1 level == $past(level_next))
  else $error("hn_fifo: level moved by more than the transfers");

  // Check the offered word holds until taken
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("hn_fifo: output changed while stalled");

  // Check the input is taken whenever there is room
  a_ready_when_room :
  assert property (level < LevelFull |-> in_ready)
  else $error("hn_fifo: not ready with room left");

  c_full :
  cover property (level == LevelFull);

  c_push_pop_full :
  cover property (level == LevelFull && out_pop);

endmodule
