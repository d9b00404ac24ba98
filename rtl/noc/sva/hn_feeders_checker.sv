// Feeder group checker

module hn_feeders_checker
  import hn_pkg::*;
#(
    parameter int FEEDERS = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cmd_flush,
    input logic                           cmd_feeder_cfg_valid,
    input logic                           feeder_cmd_cfg_ready,
    input hn_feeder_cfg_t                 cmd_feeder_cfg,
    input logic                           feeder_cmd_done,
    input logic                           active_valid_q,
    input logic             [FEEDERS-1:0] feeder_flush_q,
    input logic             [FEEDERS-1:0] request_flush_q,
    input logic             [FEEDERS-1:0] feeder_ecc_valid,
    input hn_gb_ecc_fault_t [FEEDERS-1:0] feeder_ecc_fault,
    input logic                           feeder_cmd_ecc_valid,
    input hn_gb_ecc_fault_t               feeder_cmd_ecc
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

  // Flagged words of the last cycle that no flush dropped
  logic [FEEDERS-1:0] flagged_live;
  logic [FEEDERS-1:0] flagged_live_q;
  hn_gb_ecc_fault_t [FEEDERS-1:0] flagged_fault_q;
  logic report_matches;
  logic [1:0] flagged_parity;

  assign flagged_live = feeder_ecc_valid & ~feeder_flush_q & ~{FEEDERS{cmd_flush}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_live_q  <= '0;
      flagged_fault_q <= '0;
    end else begin
      flagged_live_q  <= flagged_live;
      flagged_fault_q <= feeder_ecc_fault;
    end
  end

  always_comb begin
    flagged_parity = '0;
    for (int feeder = 0; feeder < FEEDERS; feeder++) begin
      flagged_parity[feeder_ecc_fault[feeder].layer_parity] |= flagged_live[feeder];
    end
  end

  always_comb begin
    report_matches = 1'b0;
    for (int feeder = 0; feeder < FEEDERS; feeder++) begin
      report_matches |= flagged_live_q[feeder] && (flagged_fault_q[feeder] == feeder_cmd_ecc);
    end
  end

  // Check words flagged together serve one layer, which lets the report keep only one of them
  a_ecc_one_layer :
  assert property (@(posedge clk) disable iff (!rst_n) !(flagged_parity[0] && flagged_parity[1]))
  else $error("hn_feeders: words of both layer parities flagged in one cycle");

  for (genvar feeder = 0; feeder < FEEDERS; feeder++) begin : gen_feeder
    c_ecc_live :
    cover property (@(posedge clk) disable iff (!rst_n) flagged_live[feeder]);

    c_ecc_flush_cycle :
    cover property (@(posedge clk) disable iff (!rst_n) feeder_ecc_valid[feeder] && cmd_flush);
  end

  // Check every report names a word flagged live in the cycle before, and that such a word is
  // always reported
  a_ecc_report_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) feeder_cmd_ecc_valid |-> report_matches)
  else $error("hn_feeders: error report for no flagged live word");

  a_ecc_report_made :
  assert property (@(posedge clk) disable iff (!rst_n) flagged_live_q != '0
      |-> feeder_cmd_ecc_valid)
  else $error("hn_feeders: flagged live word not reported");

  // Check every copy of the flush that masks the requests equals the flush
  a_request_flush :
  assert property (@(posedge clk) disable iff (!rst_n) request_flush_q == {FEEDERS{cmd_flush}})
  else $error("hn_feeders: request flush %b with the flush at %b", request_flush_q, cmd_flush);

  // Check the configuration port is closed while the feeders are in reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_closed :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !feeder_cmd_cfg_ready)
  else $error("hn_feeders: configuration ready during reset");

  c_ecc_merged :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(flagged_live));

endmodule
