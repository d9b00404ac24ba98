// Power manager checker

module hn_power_checker
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [MESH_DIM*MESH_DIM-1:0] cmd_power_cluster_hold,
    input logic [MESH_DIM*MESH_DIM-1:0] cluster_power_busy,
    input logic [MESH_DIM*MESH_DIM-1:0] port_power_waiting,
    input logic [MESH_DIM*MESH_DIM-1:0] cmd_power_cluster_offer,
    input logic [MESH_DIM*MESH_DIM-1:0] cmd_power_cluster_used,
    input logic                         cmd_power_wake,
    input logic                         cmd_flush,
    input logic [MESH_DIM*MESH_DIM-1:0] power_cluster_clk_on,
    input logic [         GB_BANKS-1:0] cmd_power_bank_hold,
    input logic [         GB_BANKS-1:0] gbuf_power_bank_demand,
    input logic [         GB_BANKS-1:0] power_gbuf_sleep_req
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar cluster = 0; cluster < MESH_DIM * MESH_DIM; cluster++) begin : gen_cluster
    // Check a waiting flit wakes its cluster within the wake latency
    a_wake_on_wait :
    assert property (port_power_waiting[cluster] |=> power_cluster_clk_on[cluster])
    else $error("hn_power: cluster %0d gated with a flit waiting", cluster);

    // Check held, busy, flushed and woken clusters run
    a_run_when_needed :
    assert property (cmd_power_cluster_hold[cluster] || cluster_power_busy[cluster] || cmd_flush
                     || cmd_power_wake |=> power_cluster_clk_on[cluster])
    else $error("hn_power: cluster %0d gated while needed", cluster);

    // Count idle cycles beside the design
    logic [4:0] idle_run_q;
    logic keep;

    assign keep = cmd_power_cluster_hold[cluster] | cluster_power_busy[cluster]
        | port_power_waiting[cluster] | (cmd_power_cluster_offer[cluster] & cmd_power_cluster_used[cluster])
        | cmd_flush | cmd_power_wake;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_run_q <= '0;
      end else if (keep) begin
        idle_run_q <= '0;
      end else if (idle_run_q != 5'd31) begin
        idle_run_q <= idle_run_q + 1'b1;
      end
    end

    // Check the gate closes only after 16 idle cycles
    a_idle_hysteresis :
    assert property ($fell(power_cluster_clk_on[cluster]) |-> idle_run_q >= 5'd16)
    else $error("hn_power: cluster %0d gated after %0d idle cycles", cluster, idle_run_q);

    // Check a cluster with no reason to run for 16 cycles is gated and stays gated
    a_gated_when_idle :
    assert property (idle_run_q >= 5'd16 |-> !power_cluster_clk_on[cluster])
    else $error("hn_power: cluster %0d running after %0d idle cycles", cluster, idle_run_q);

    c_gate :
    cover property ($fell(power_cluster_clk_on[cluster]));

    // Track a cluster that the offered layer leaves out, until a layer includes it or a flush
    logic left_out_q;
    logic left_out;
    logic included;

    assign included = cmd_power_cluster_offer[cluster] & cmd_power_cluster_used[cluster];
    assign left_out = left_out_q | (cmd_power_cluster_offer[cluster] & ~cmd_power_cluster_used[cluster]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        left_out_q <= 1'b0;
      end else if (included || cmd_flush) begin
        left_out_q <= 1'b0;
      end else if (cmd_power_cluster_offer[cluster]) begin
        left_out_q <= 1'b1;
      end
    end

    // Check a gated cluster left out of the layer stays gated through the offer and the layer
    a_left_out_gated :
    assert property (left_out && !power_cluster_clk_on[cluster] && !included
                     && !cmd_power_cluster_hold[cluster] && !cmd_flush && !cmd_power_wake
                     |=> !power_cluster_clk_on[cluster])
    else $error("hn_power: cluster %0d left out of the layer but woken", cluster);

    c_left_out_gated :
    cover property (cmd_power_cluster_offer[cluster] && !cmd_power_cluster_used[cluster]
                    && !power_cluster_clk_on[cluster]);
  end

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : gen_bank
    // Check no sleep request reaches a held or demanded bank
    a_no_sleep_when_held :
    assert property (cmd_power_bank_hold[bank] || gbuf_power_bank_demand[bank] || cmd_power_wake
                     |=> !power_gbuf_sleep_req[bank])
    else $error("hn_power: bank %0d asked to sleep while held", bank);

    c_sleep :
    cover property ($rose(power_gbuf_sleep_req[bank]));
  end

endmodule
