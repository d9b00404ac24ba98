// Cluster output stage checker

// A checker reads only the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hn_cluster_out_checker
  import hn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          flush,
    input logic          take,
    input logic          pe_last,
    input hn_pe_psum_t   selected,
    input logic          stage_valid_q,
    input hn_psum_pair_t stage_pair,
    input logic          chain_in_valid,
    input logic          chain_in_ready,
    input hn_psum_pair_t chain_in,
    input logic          reload_valid,
    input logic          reload_ready,
    input hn_psum_pair_t reload,
    input logic          post_valid,
    input logic          post_ready,
    input hn_psum_pair_t post,
    input logic          chain_out_valid,
    input logic          chain_out_ready,
    input hn_psum_pair_t chain_out,
    input logic          spill_valid,
    input logic          spill_ready,
    input hn_psum_pair_t spill
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check each chain end marks exactly its last pair of the layer
  a_pe_end_marker :
  assert property (take |-> selected.end_marker == pe_last)
  else $error("hn_cluster_out: PE end marker out of step with the pair count");

  // Check a chained pair belongs to the local pair it is added to
  a_chain_coordinates :
  assert property (chain_in_valid && chain_in_ready |-> stage_valid_q && chain_in.row == stage_pair.row
                   && chain_in.col == stage_pair.col && chain_in.channel == stage_pair.channel
                   && chain_in.lane_valid == stage_pair.lane_valid)
  else $error("hn_cluster_out: chained pair coordinates differ");

  a_chain_layer :
  assert property (chain_in_valid && chain_in_ready |-> chain_in.layer_parity == stage_pair.layer_parity
                   && chain_in.end_marker == stage_pair.end_marker)
  else $error("hn_cluster_out: chained pair from another layer");

  // Check a reload pair belongs to the local layer and ends with it
  a_reload_layer :
  assert property (reload_valid && reload_ready |-> stage_valid_q
                   && reload.layer_parity == stage_pair.layer_parity)
  else $error("hn_cluster_out: reload pair from another layer");

  a_reload_end :
  assert property (reload_valid && reload_ready |-> reload.end_marker == stage_pair.end_marker)
  else $error("hn_cluster_out: reload end marker not on the last reloaded pair of the layer");

  // A flush may drop a held item. The record is cleared by the asynchronous reset, because the gated
  // cluster clock can stop across a reset and a sampled reset would then never disable the check.
  logic post_wait_q;
  logic chain_out_wait_q;
  logic spill_wait_q;
  hn_psum_pair_t post_wait_pair_q;
  hn_psum_pair_t chain_out_wait_pair_q;
  hn_psum_pair_t spill_wait_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_wait_q <= 1'b0;
      chain_out_wait_q <= 1'b0;
      spill_wait_q <= 1'b0;
    end else begin
      post_wait_q <= post_valid && !post_ready && !flush;
      chain_out_wait_q <= chain_out_valid && !chain_out_ready && !flush;
      spill_wait_q <= spill_valid && !spill_ready && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (post_valid) begin
      post_wait_pair_q <= post;
    end
    if (chain_out_valid) begin
      chain_out_wait_pair_q <= chain_out;
    end
    if (spill_valid) begin
      spill_wait_pair_q <= spill;
    end
  end

  // Check the destination handshakes
  a_post_hold :
  assert property (post_wait_q |-> post_valid && post == post_wait_pair_q)
  else $error("hn_cluster_out: post pair changed while stalled");

  a_chain_out_hold :
  assert property (chain_out_wait_q |-> chain_out_valid && chain_out == chain_out_wait_pair_q)
  else $error("hn_cluster_out: chain pair changed while stalled");

  a_spill_hold :
  assert property (spill_wait_q |-> spill_valid && spill == spill_wait_pair_q)
  else $error("hn_cluster_out: spill pair changed while stalled");

  a_one_destination :
  assert property (32'($countones({post_valid, chain_out_valid, spill_valid})) <= 1)
  else $error("hn_cluster_out: pair offered to two destinations");

  a_spill_no_end :
  assert property (spill_valid |-> !spill.end_marker)
  else $error("hn_cluster_out: end marker sent to the spill writer");

  c_post_stall :
  cover property (post_valid && !post_ready);

  c_chain_added :
  cover property (chain_in_valid && chain_in_ready);

  c_reload_added :
  cover property (reload_valid && reload_ready);

  c_both_added :
  cover property (chain_in_valid && chain_in_ready && reload_valid && reload_ready);

  c_spill_stall :
  cover property (spill_valid && !spill_ready);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
