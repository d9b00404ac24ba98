// Configuration hold checker

module hn_cmd_config_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic commit,
    input logic feeder_handover,
    input logic feeder_loaded_q,
    input logic feeder_pending_q,
    input logic feeder_copy_waiting_q,
    input logic feeder_handover_waiting_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // A handover always finds its layer in the hold or waiting for the copy
  a_handover_has_layer :
  assert property (feeder_handover |-> feeder_loaded_q || feeder_copy_waiting_q)
  else $error("hn_cmd_config: feeder handover without a committed layer");

  // Only a layer waiting for its copy can be handed over early
  a_handover_waits_with_copy :
  assert property (feeder_handover_waiting_q |-> feeder_copy_waiting_q)
  else $error("hn_cmd_config: handover waiting without a layer to copy");

  // A commit never meets a layer that still waits for the hold
  a_commit_after_copy :
  assert property (commit |-> !feeder_copy_waiting_q)
  else $error("hn_cmd_config: layer committed while the one before waits for the hold");

  // The hold is loaded or sending, never both
  a_hold_state :
  assert property (!(feeder_loaded_q && feeder_pending_q))
  else $error("hn_cmd_config: feeder hold loaded and sending at once");

endmodule
