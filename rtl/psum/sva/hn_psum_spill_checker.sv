// Psum spill writer checker

module hn_psum_spill_checker
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                layer_start,
    input logic                                layer_parity,
    input logic                 [MESH_DIM-1:0] step,
    input hn_psum_spill_entry_t [MESH_DIM-1:0] head,
    input logic                 [MESH_DIM-1:0] walk_active,
    input logic                                gbuf_valid,
    input logic                                idle
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  for (genvar stream = 0; stream < MESH_DIM; stream++) begin : gen_stream
    // Check a pair is written only in its own layer
    a_parity :
    assert property (step[stream] |-> head[stream].layer_parity == layer_parity)
    else $error("hn_psum_spill: stream %0d pair of the other layer written", stream);

    a_step_active :
    assert property (step[stream] |-> walk_active[stream])
    else $error("hn_psum_spill: stream %0d stepped past its layer", stream);
  end

  // Check a new layer starts only on an idle writer
  a_start_idle :
  assert property (layer_start |-> idle && !gbuf_valid)
  else $error("hn_psum_spill: layer started while writes were pending");

endmodule
