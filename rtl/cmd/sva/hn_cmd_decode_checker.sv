// Descriptor decode checker

module hn_cmd_decode_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   clear,
    input logic                                   read_fire,
    input logic [            1:0]                 pick,
    input logic [DESC_BEAT_W-1:0]                 request_beat,
    input logic [ DESC_BEATS-1:0]                 parsed_q,
    input logic [     SLOT_W-1:0]                 slot_q,
    input logic [      SLOTS-1:0][DESC_BEATS-1:0] beat_arrived,
    input logic                                   capture_valid,
    input logic                                   config_free,
    input logic                                   layer_seen_q
);

  localparam int StreamPrograms = 2;
  localparam int StreamRoutes = 3;
  localparam int LayerFirstBeat = DESC_OFF_LAYER / AXI_BEAT_BYTES;
  localparam int MappingLastBeat = DESC_OFF_PLACEMENT / AXI_BEAT_BYTES - 1;
  localparam int PlacementLastBeat = DESC_OFF_FEEDERS / AXI_BEAT_BYTES - 1;
  localparam int ProgramLastBeat = DESC_OFF_ACT_ROUTES / AXI_BEAT_BYTES - 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // Every beat is read once, after it has landed
  a_read_landed :
  assert property (read_fire |-> beat_arrived[slot_q][request_beat])
  else $error("hn_cmd_decode: beat %0d read before it landed", request_beat);

  a_read_once :
  assert property (read_fire |-> !parsed_q[request_beat])
  else $error("hn_cmd_decode: beat %0d read twice", request_beat);

  // Programs follow the layer and mapping sections, routes follow every program
  a_programs_after_mapping :
  assert property (read_fire && (pick == 2'(StreamPrograms)) |->
                   (&parsed_q[MappingLastBeat:LayerFirstBeat]))
  else $error("hn_cmd_decode: feeder program beat %0d read before the mapping", request_beat);

  a_routes_after_programs :
  assert property (read_fire && (pick == 2'(StreamRoutes)) |->
                   (&parsed_q[ProgramLastBeat:LayerFirstBeat]))
  else $error("hn_cmd_decode: route beat %0d read before every feeder program", request_beat);

  // Wake early only from a parsed layer section
  a_layer_seen_parsed :
  assert property (layer_seen_q |-> (&parsed_q[PlacementLastBeat:LayerFirstBeat]))
  else $error("hn_cmd_decode: early wake armed before the layer section was read");

  // A layer waiting in the capture is never overwritten
  a_capture_free :
  assert property (capture_valid |-> config_free)
  else $error("hn_cmd_decode: configuration beat captured while the capture holds a layer");

endmodule
