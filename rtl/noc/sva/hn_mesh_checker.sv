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

  // Check no input port is ready while the mesh is in reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_closed :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !cfg_ready && west_ready == '0 && east_ready == '0)
  else
    $error(
        "hn_mesh: port ready during reset (cfg %b, west %b, east %b)",
        cfg_ready,
        west_ready,
        east_ready
    );

  c_cfg_wait :
  cover property (cfg_valid && !cfg_ready);

  c_edge_stall :
  cover property ((west_valid & ~west_ready) != '0 || (east_valid & ~east_ready) != '0);

endmodule
