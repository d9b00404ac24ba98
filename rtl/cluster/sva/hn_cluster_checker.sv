// Cluster checker

// A checker reads only the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hn_cluster_checker
  import hn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input logic                                  cfg_valid,
    input logic                                  cfg_ready,
    input hn_cluster_cfg_t                       cfg,
    input logic            [                1:0] act_ready,
    input logic                                  weight_ready,
    input logic                                  chain_in_ready,
    input logic                                  reload_ready,
    input logic            [PES_PER_CLUSTER-1:0] pe_psum_in_valid,
    input logic            [PES_PER_CLUSTER-1:0] pe_psum_in_ready,
    input logic            [PES_PER_CLUSTER-1:0] pe_psum_out_valid,
    input logic            [PES_PER_CLUSTER-1:0] pe_psum_out_ready,
    input logic            [PES_PER_CLUSTER-1:0] pe_psum_out_chain_end,
    input logic            [PES_PER_CLUSTER-1:0] out_pe_valid,
    input logic            [PES_PER_CLUSTER-1:0] out_pe_ready,
    input logic            [    MAC_COUNT_W-1:0] mac_lanes
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A flush may drop a held item. The record is cleared by the asynchronous reset, because the gated
  // cluster clock can stop across a reset and a sampled reset would then never disable the check.
  logic cfg_wait_q;
  hn_cluster_cfg_t cfg_wait_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_wait_q <= 1'b0;
    end else begin
      cfg_wait_q <= cfg_valid && !cfg_ready && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_valid) begin
      cfg_wait_cfg_q <= cfg;
    end
  end

  // Check the configuration handshake
  a_cfg_hold :
  assert property (cfg_wait_q |-> cfg_valid && cfg == cfg_wait_cfg_q)
  else $error("hn_cluster: configuration changed while waiting");

  // Check no input port is ready while the cluster is in reset. The check samples on the cluster
  // clock, which is stopped through a reset of the whole block, so the top-level binds check the
  // cluster boundary on the ungated clock.
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_closed :
  assert property (disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !cfg_ready && act_ready == '0 && !weight_ready && !chain_in_ready && !reload_ready)
  else
    $error(
        "hn_cluster: port ready during reset (cfg %b, act %b, weight %b, chain %b, reload %b)",
        cfg_ready,
        act_ready,
        weight_ready,
        chain_in_ready,
        reload_ready
    );

  a_mac_lanes_range :
  assert property (mac_lanes <= MAC_COUNT_W'(LANES_PER_PE * PES_PER_CLUSTER))
  else $error("hn_cluster: lane count out of range");

  // Check every column link moves a pair to exactly one place
  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_link
    a_link_one_sink :
    assert property (pe_psum_out_valid[pe] |-> (out_pe_valid[pe] == pe_psum_out_chain_end[pe]))
    else $error("hn_cluster: PE %0d pair routed to two sinks", pe);

    if (pe >= PE_DIM) begin : g_below
      a_link_transfer :
      assert property (pe_psum_in_valid[pe] && pe_psum_in_ready[pe] |-> pe_psum_out_ready[pe-PE_DIM])
      else $error("hn_cluster: PE %0d took a pair the PE above did not send", pe);
    end

    a_out_transfer :
    assert property (out_pe_valid[pe] && out_pe_ready[pe] |-> pe_psum_out_ready[pe])
    else $error("hn_cluster: output stage took a pair PE %0d did not send", pe);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
