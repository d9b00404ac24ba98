// Early wake checker

module hn_cmd_wake_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         fault_active,
    input logic                         oldest,
    input logic                         early_clusters,
    input logic [MESH_DIM*MESH_DIM-1:0] cluster_hold,
    input logic [         GB_BANKS-1:0] bank_hold
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Clusters wake early only for the oldest descriptor in flight
  a_clusters_oldest :
  assert property ((cluster_hold != '0) |-> $past(oldest && early_clusters))
  else $error("hn_cmd_wake: clusters held for a descriptor that is not the oldest");

  // The fault sequence ends every early hold
  a_fault_drops :
  assert property ($past(clear || fault_active) |-> (cluster_hold == '0) && (bank_hold == '0))
  else $error("hn_cmd_wake: early hold during the fault sequence");

endmodule
