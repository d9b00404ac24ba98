// Feeder group checker

module hn_feeders_checker
  import hn_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           cmd_flush,
    input logic           cmd_feeder_cfg_valid,
    input logic           feeder_cmd_cfg_ready,
    input hn_feeder_cfg_t cmd_feeder_cfg,
    input logic           feeder_cmd_done,
    input logic           active_valid_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || cmd_flush);

  // Check the offered configuration holds until taken
  a_cfg_hold :
  assert property (cmd_feeder_cfg_valid && !feeder_cmd_cfg_ready |=> cmd_feeder_cfg_valid && $stable(
      cmd_feeder_cfg
  ))
  else $error("hn_feeders: configuration changed while waiting");

  // Check the layer end pulses once and follows an active layer
  a_done_after_layer :
  assert property (feeder_cmd_done |-> $past(active_valid_q))
  else $error("hn_feeders: done without an active layer");

  c_back_to_back :
  cover property (feeder_cmd_done && active_valid_q);

endmodule
