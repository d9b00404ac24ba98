// Psum spill writer checker

module hn_psum_spill_checker
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [ENTRIES-1:0] entry_load,
    input logic [MESH_DIM-1:0] start,
    input logic [MESH_DIM-1:0] stream_parity,
    input logic [MESH_DIM-1:0] step,
    input hn_psum_spill_entry_t [MESH_DIM-1:0] head,
    input logic [MESH_DIM-1:0] walk_active,
    input logic [MESH_DIM-1:0][ENTRIES-1:0][PSUM_COUNT_W-1:0] written_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  for (genvar stream = 0; stream < MESH_DIM; stream++) begin : gen_stream
    // Check a pair is written only in its own layer, compared when the walk takes it
    a_parity :
    assert property (step[stream] |-> head[stream].layer_parity == stream_parity[stream])
    else $error("hn_psum_spill: stream %0d pair of the other layer written", stream);

    a_step_active :
    assert property (step[stream] |-> walk_active[stream])
    else $error("hn_psum_spill: stream %0d stepped past its layer", stream);

    // Check a stream starts a layer only after its walk of the one before has ended
    a_start_idle :
    assert property (start[stream] |-> !walk_active[stream])
    else $error("hn_psum_spill: stream %0d started a layer during a walk", stream);

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
      a_count_cleared :
      assert property (entry_load[entry] |=> written_q[stream][entry] == '0)
      else
        $error(
            "hn_psum_spill: stream %0d count of entry %0d not cleared at its load", stream, entry
        );
    end
  end

endmodule
