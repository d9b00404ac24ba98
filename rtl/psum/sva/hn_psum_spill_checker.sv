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
    input logic [ENTRIES-1:0][1:0] outstanding_q,
    input logic [MESH_DIM-1:0][ENTRIES-1:0][PSUM_COUNT_W-1:0] written_q,
    input logic [1:0] skid_valid,
    input logic [1:0][MESH_DIM+$bits(hn_gb_req_t):0] skid_data
);

  // Entry bit of a queued write, above its buffer request
  localparam int EntryBit = $bits(hn_gb_req_t);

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

  // Check each entry's count of queued writes matches the skid
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_queued
    logic [1:0] queued;

    assign queued = 2'(skid_valid[0] && (skid_data[0][EntryBit] == 1'(entry)))
        + 2'(skid_valid[1] && (skid_data[1][EntryBit] == 1'(entry)));

    a_outstanding_queued :
    assert property (outstanding_q[entry] == queued)
    else
      $error(
          "hn_psum_spill: entry %0d counts %0d queued writes, the skid holds %0d",
          entry,
          outstanding_q[entry],
          queued
      );
  end

  // Check the writes counted per entry never exceed the two skid slots
  a_outstanding :
  assert property (3'(outstanding_q[0]) + 3'(outstanding_q[1]) <= 3'd2)
  else
    $error(
        "hn_psum_spill: %0d writes counted in a two-slot skid", outstanding_q[0] + outstanding_q[1]
    );

endmodule
