// Mesh checker

module hn_mesh_checker
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic                        cfg_valid,
    input logic                        cfg_ready,
    input hn_mesh_cfg_t                cfg,
    input logic         [MESH_DIM-1:0] west_valid,
    input logic         [MESH_DIM-1:0] west_ready,
    input logic         [MESH_DIM-1:0] east_valid,
    input logic         [MESH_DIM-1:0] east_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Check the offered configuration holds until taken
  a_cfg_hold :
  assert property (cfg_valid && !cfg_ready |=> cfg_valid && $stable(cfg))
  else $error("hn_mesh: configuration changed while waiting");

  c_cfg_wait :
  cover property (cfg_valid && !cfg_ready);

  c_edge_stall :
  cover property ((west_valid & ~west_ready) != '0 || (east_valid & ~east_ready) != '0);

endmodule
