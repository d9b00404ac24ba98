// Configuration queue checker

module hn_cmd_config_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          commit,
    input logic                          config_free,
    input logic                          feeder_handover,
    input logic [SLOT_W-1:0]             feeder_handover_slot,
    input logic                          copy_q,
    input logic [SLOT_W-1:0]             capture_slot_q,
    input logic                          parity_q,
    input logic                          layer_parity_q,
    input logic [       1:0]             feeder_valid_q,
    input logic                          feeder_read_q,
    input logic                          feeder_write_q,
    input logic [       1:0]             feeder_starts_q,
    input logic                          feeder_copy_waiting_q,
    input logic [       1:0]             feeder_copy,
    input logic [       1:0][SLOT_W-1:0] feeder_entry_slot,
    input logic [       1:0]             feeder_entry_parity,
    input logic                          post_valid_q,
    input logic                          post_copy_waiting_q,
    input logic                          post_copy,
    input logic                          cmd_feeder_cfg_valid,
    input logic                          feeder_cmd_cfg_ready,
    input logic                          cmd_post_cfg_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Layers queued or due to be copied, oldest first from the read pointer
  logic feeder_due;
  logic [1:0] feeder_queued;
  logic [2:0] feeder_layers;
  logic [SLOT_W-1:0] expected_slot;
  logic expected_queued;

  assign feeder_due = copy_q || feeder_copy_waiting_q;
  assign feeder_queued = {1'b0, feeder_valid_q[1]} + {1'b0, feeder_valid_q[0]};
  assign feeder_layers = {1'b0, feeder_queued} + {2'b0, feeder_due};
  assign expected_queued = feeder_starts_q < feeder_queued;
  assign expected_slot = expected_queued ? feeder_entry_slot[feeder_read_q ^ feeder_starts_q[0]] :
      capture_slot_q;

  // Entries fill from the read pointer on
  a_queue_order :
  assert property ((feeder_valid_q != '0) |-> feeder_valid_q[feeder_read_q])
  else $error("hn_cmd_config: feeder entry valid behind an empty head");

  a_queue_write :
  assert property ((feeder_valid_q == 2'b11) || (feeder_valid_q == '0) ||
                   (feeder_valid_q[feeder_write_q] == 1'b0))
  else $error("hn_cmd_config: write pointer on a valid entry");

  // A copy always finds its entry empty at the start of the cycle
  a_copy_empty :
  assert property ((feeder_copy != '0) |-> (feeder_valid_q & feeder_copy) == '0)
  else $error("hn_cmd_config: copy into a valid feeder entry");

  // Compute starts never outnumber the layers queued or due
  a_starts_bound :
  assert property ({1'b0, feeder_starts_q} <= feeder_layers)
  else $error("hn_cmd_config: %0d compute starts for %0d layers", feeder_starts_q, feeder_layers);

  // A compute start belongs to the oldest layer not yet started, queued or due
  a_handover_slot :
  assert property (feeder_handover |-> ({1'b0, feeder_starts_q} < feeder_layers) &&
                   (feeder_handover_slot == expected_slot))
  else
    $error(
        "hn_cmd_config: compute start of slot %0d, queue expects slot %0d",
        feeder_handover_slot,
        expected_slot
    );

  // The feeders see a layer only after its compute start
  a_feeder_send :
  assert property (cmd_feeder_cfg_valid |-> feeder_valid_q[feeder_read_q] && (feeder_starts_q != '0))
  else $error("hn_cmd_config: feeder configuration sent without a compute start");

  a_feeder_send_all :
  assert property (feeder_valid_q[feeder_read_q] && (feeder_starts_q != '0) |-> cmd_feeder_cfg_valid)
  else $error("hn_cmd_config: started layer held back from the feeders");

  a_post_send :
  assert property (cmd_post_cfg_valid == post_valid_q)
  else $error("hn_cmd_config: post configuration valid differs from its hold");

  a_post_copy_empty :
  assert property (post_copy |-> !post_valid_q)
  else $error("hn_cmd_config: copy into a full post hold");

  // Parities alternate along the queue, and a copy takes the committed layer's parity
  a_queue_parity :
  assert property ((feeder_valid_q == 2'b11) |-> feeder_entry_parity[0] != feeder_entry_parity[1])
  else $error("hn_cmd_config: queued layers of one parity");

  a_commit_parity :
  assert property (commit |=> layer_parity_q == $past(parity_q))
  else $error("hn_cmd_config: committed layer does not take the next parity");

  // No validation starts and no layer commits while a copy is due
  a_free_after_copy :
  assert property (config_free |-> !copy_q && !feeder_copy_waiting_q && !post_copy_waiting_q)
  else $error("hn_cmd_config: capture free while a copy is due");

  a_commit_after_copy :
  assert property (commit |-> !copy_q && !feeder_copy_waiting_q && !post_copy_waiting_q)
  else $error("hn_cmd_config: commit while the layer before waits for its copy");

  // A flush empties both queues
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=>
                   (feeder_valid_q == '0) && (feeder_starts_q == '0) && !post_valid_q && !copy_q)
  else $error("hn_cmd_config: queue kept across a flush");

  c_handover_in_copy :
  cover property (feeder_handover && copy_q);

  c_handover_before_copy :
  cover property (feeder_handover && !expected_queued);

  c_take_with_handover :
  cover property (feeder_handover && cmd_feeder_cfg_valid && feeder_cmd_cfg_ready);

  c_take_with_copy :
  cover property ((feeder_copy != '0) && cmd_feeder_cfg_valid && feeder_cmd_cfg_ready);

  c_queue_full_waiting :
  cover property ((feeder_valid_q == 2'b11) && feeder_copy_waiting_q);

  c_post_waiting :
  cover property (post_copy_waiting_q);

endmodule
