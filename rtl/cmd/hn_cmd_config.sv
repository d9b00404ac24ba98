// Unit shadow configuration writes

module hn_cmd_config
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Capture from the decoder
    input logic                   capture_valid,
    input logic [DESC_BEAT_W-1:0] capture_beat,
    input logic [ AXI_DATA_W-1:0] capture_data,

    // Commit a validated compute layer, or drop an illegal descriptor's weights
    input logic              commit,
    input logic [SLOT_W-1:0] commit_slot,
    input logic [      31:0] commit_weight_bytes,
    input logic              discard,
    input logic [      31:0] discard_weight_bytes,
    input logic              feeder_handover,

    // State
    output logic                             config_free,
    output hn_layer_t                        layer,
    output hn_mapping_t                      mapping,
    output hn_placement_t [MAX_CLUSTERS-1:0] placements,

    // Unit ports
    output logic            [MESH_DIM*MESH_DIM-1:0] cmd_cluster_cfg_valid,
    input  logic            [MESH_DIM*MESH_DIM-1:0] cluster_cmd_cfg_ready,
    output hn_cluster_cfg_t [MESH_DIM*MESH_DIM-1:0] cmd_cluster_cfg,
    output logic                                    cmd_act_mesh_cfg_valid,
    input  logic                                    act_mesh_cmd_cfg_ready,
    output hn_mesh_cfg_t                            cmd_act_mesh_cfg,
    output logic                                    cmd_weight_mesh_cfg_valid,
    input  logic                                    weight_mesh_cmd_cfg_ready,
    output hn_mesh_cfg_t                            cmd_weight_mesh_cfg,
    output logic                                    cmd_feeder_cfg_valid,
    input  logic                                    feeder_cmd_cfg_ready,
    output hn_feeder_cfg_t                          cmd_feeder_cfg,
    output logic                                    cmd_wpath_cfg_valid,
    input  logic                                    wpath_cmd_cfg_ready,
    output hn_wpath_cfg_t                           cmd_wpath_cfg,
    output logic                                    cmd_post_cfg_valid,
    input  logic                                    post_cmd_cfg_ready,
    output hn_post_cfg_t                            cmd_post_cfg,
    output logic                                    cmd_psum_cfg_valid,
    input  logic                                    psum_cmd_cfg_ready,
    output hn_psum_cfg_t                            cmd_psum_cfg,

    // Configurations taken by the units that report buffer errors
    output hn_cmd_take_t feeder_layer_take,
    output hn_cmd_take_t psum_layer_take,
    output hn_cmd_take_t post_layer_take
);

  localparam int Clusters = MESH_DIM * MESH_DIM;
  localparam int LayerBeat = DESC_OFF_LAYER / AXI_BEAT_BYTES;
  localparam int HeadBeats = (DESC_OFF_FEEDERS - DESC_OFF_LAYER) / AXI_BEAT_BYTES;
  localparam int FeederBeat = DESC_OFF_FEEDERS / AXI_BEAT_BYTES;
  localparam int FeederBeats = (DESC_OFF_ACT_ROUTES - DESC_OFF_FEEDERS) / AXI_BEAT_BYTES;
  localparam int ActRouteBeat = DESC_OFF_ACT_ROUTES / AXI_BEAT_BYTES;
  localparam int RouteBeats = (DESC_OFF_WEIGHT_ROUTES - DESC_OFF_ACT_ROUTES) / AXI_BEAT_BYTES;
  localparam int WeightRouteBeat = DESC_OFF_WEIGHT_ROUTES / AXI_BEAT_BYTES;
  localparam int LayerBits = $bits(hn_layer_t);
  localparam int MappingBits = $bits(hn_mapping_t);
  localparam int PlacementBits = MAX_CLUSTERS * $bits(hn_placement_t);

  // Captured sections: layer with mapping and placements, feeder programs, routes
  logic [  HeadBeats-1:0][AXI_DATA_W-1:0] head_q;
  logic [FeederBeats-1:0][AXI_DATA_W-1:0] feeders_q;
  logic [ RouteBeats-1:0][AXI_DATA_W-1:0] act_routes_q;
  logic [ RouteBeats-1:0][AXI_DATA_W-1:0] weight_routes_q;

  for (genvar beat = 0; beat < HeadBeats; beat++) begin : gen_head
    always_ff @(posedge clk) begin
      if (capture_valid && (capture_beat == DESC_BEAT_W'(LayerBeat + beat))) begin
        head_q[beat] <= capture_data;
      end
    end
  end

  for (genvar beat = 0; beat < FeederBeats; beat++) begin : gen_feeders
    always_ff @(posedge clk) begin
      if (capture_valid && (capture_beat == DESC_BEAT_W'(FeederBeat + beat))) begin
        feeders_q[beat] <= capture_data;
      end
    end
  end

  for (genvar beat = 0; beat < RouteBeats; beat++) begin : gen_routes
    always_ff @(posedge clk) begin
      if (capture_valid && (capture_beat == DESC_BEAT_W'(ActRouteBeat + beat))) begin
        act_routes_q[beat] <= capture_data;
      end
      if (capture_valid && (capture_beat == DESC_BEAT_W'(WeightRouteBeat + beat))) begin
        weight_routes_q[beat] <= capture_data;
      end
    end
  end

  logic [HeadBeats*AXI_DATA_W-1:0] head_bits;

  assign head_bits = head_q;
  assign layer = head_bits[LayerBits-1:0];
  assign mapping = head_bits[LayerBits+:MappingBits];
  assign placements = head_bits[LayerBits+MappingBits+:PlacementBits];

  // Layer parity, toggled per committed compute layer
  logic parity_q;
  logic layer_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      layer_parity_q <= 1'b0;
    end else if (flush) begin
      parity_q <= 1'b0;
      layer_parity_q <= 1'b0;
    end else if (commit) begin
      parity_q <= ~parity_q;
      layer_parity_q <= parity_q;
    end
  end

  // Pending writes per unit
  logic [Clusters-1:0] cluster_pending_q;
  logic act_pending_q;
  logic weight_pending_q;
  logic psum_pending_q;
  logic wpath_pending_q;
  logic wpath_discard_q;
  logic [31:0] wpath_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_pending_q <= '0;
    end else if (flush) begin
      cluster_pending_q <= '0;
    end else if (commit) begin
      cluster_pending_q <= '1;
    end else begin
      cluster_pending_q <= cluster_pending_q & ~cluster_cmd_cfg_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_pending_q <= 1'b0;
      weight_pending_q <= 1'b0;
      psum_pending_q <= 1'b0;
    end else if (flush) begin
      act_pending_q <= 1'b0;
      weight_pending_q <= 1'b0;
      psum_pending_q <= 1'b0;
    end else if (commit) begin
      act_pending_q <= 1'b1;
      weight_pending_q <= 1'b1;
      psum_pending_q <= 1'b1;
    end else begin
      act_pending_q <= act_pending_q & ~act_mesh_cmd_cfg_ready;
      weight_pending_q <= weight_pending_q & ~weight_mesh_cmd_cfg_ready;
      psum_pending_q <= psum_pending_q & ~psum_cmd_cfg_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_pending_q <= 1'b0;
    end else if (flush) begin
      wpath_pending_q <= 1'b0;
    end else if (commit || discard) begin
      wpath_pending_q <= 1'b1;
    end else if (wpath_cmd_cfg_ready) begin
      wpath_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_discard_q <= 1'b0;
      wpath_bytes_q   <= '0;
    end else if (commit) begin
      wpath_discard_q <= 1'b0;
      wpath_bytes_q   <= commit_weight_bytes;
    end else if (discard) begin
      wpath_discard_q <= 1'b1;
      wpath_bytes_q   <= discard_weight_bytes;
    end
  end

  // The feeders take a layer at its compute start and post-processing once the layer two ahead
  // has drained, both long after the other units. Copy their parts one cycle after commit into
  // queues of their own, so that the next descriptor can be captured meanwhile.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    hn_feeder_cfg_t    cfg;
  } feeder_entry_t;

  logic copy_q;
  logic [SLOT_W-1:0] capture_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
    end else begin
      copy_q <= commit && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      capture_slot_q <= commit_slot;
    end
  end

  // Feeder queue, two entries in turn. A copy lands only in an entry that was empty at the start
  // of the cycle, so no data enable depends on the feeders' ready.
  feeder_entry_t [1:0] feeder_entry_q;
  feeder_entry_t feeder_capture;
  logic [1:0] feeder_valid_q;
  logic feeder_write_q;
  logic feeder_read_q;
  logic feeder_copy_waiting_q;
  logic [1:0] feeder_starts_q;
  logic feeder_copy_due;
  logic [1:0] feeder_copy;
  logic feeder_take;

  assign feeder_capture = '{
          slot: capture_slot_q,
          cfg: '{
              layer_parity: layer_parity_q,
              in_height: layer.in_height,
              in_width: layer.in_width,
              input_region: layer.input_region,
              programs: feeders_q
          }
      };
  assign feeder_copy_due = copy_q || feeder_copy_waiting_q;
  assign feeder_take = cmd_feeder_cfg_valid && feeder_cmd_cfg_ready;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      feeder_copy[entry] = feeder_copy_due && !feeder_valid_q[entry] &&
          (feeder_write_q == 1'(entry));
    end
  end

  for (genvar entry = 0; entry < 2; entry++) begin : gen_feeder_entry
    always_ff @(posedge clk) begin
      if (feeder_copy[entry]) begin
        feeder_entry_q[entry] <= feeder_capture;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeder_valid_q <= '0;
      feeder_write_q <= 1'b0;
      feeder_read_q <= 1'b0;
      feeder_copy_waiting_q <= 1'b0;
    end else if (flush) begin
      feeder_valid_q <= '0;
      feeder_write_q <= 1'b0;
      feeder_read_q <= 1'b0;
      feeder_copy_waiting_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < 2; entry++) begin
        if (feeder_copy[entry]) begin
          feeder_valid_q[entry] <= 1'b1;
        end else if (feeder_take && (feeder_read_q == 1'(entry))) begin
          feeder_valid_q[entry] <= 1'b0;
        end
      end
      if (feeder_copy != '0) begin
        feeder_write_q <= ~feeder_write_q;
      end
      if (feeder_take) begin
        feeder_read_q <= ~feeder_read_q;
      end
      feeder_copy_waiting_q <= feeder_copy_due && (feeder_copy == '0);
    end
  end

  // Count compute starts not yet sent. Each one releases the oldest queued layer, wherever that
  // layer is when the start comes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeder_starts_q <= '0;
    end else if (flush) begin
      feeder_starts_q <= '0;
    end else if (feeder_handover && !feeder_take) begin
      feeder_starts_q <= feeder_starts_q + 1'b1;
    end else if (!feeder_handover && feeder_take) begin
      feeder_starts_q <= feeder_starts_q - 1'b1;
    end
  end

  // Post-processing hold, refilled only when it was empty at the start of the cycle
  hn_post_cfg_t post_hold_q;
  logic [SLOT_W-1:0] post_slot_q;
  logic post_valid_q;
  logic post_copy_waiting_q;
  logic post_copy_due;
  logic post_copy;
  logic post_take;
  logic [MAX_CLUSTERS-1:0] cluster_to_post;

  assign post_copy_due = copy_q || post_copy_waiting_q;
  assign post_copy = post_copy_due && !post_valid_q;
  assign post_take = post_valid_q && post_cmd_cfg_ready;

  always_ff @(posedge clk) begin
    if (post_copy) begin
      post_hold_q <= '{
          layer_parity: layer_parity_q,
          layer: layer,
          cluster_to_post: cluster_to_post
      };
      post_slot_q <= capture_slot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_valid_q <= 1'b0;
      post_copy_waiting_q <= 1'b0;
    end else if (flush) begin
      post_valid_q <= 1'b0;
      post_copy_waiting_q <= 1'b0;
    end else begin
      if (post_copy) begin
        post_valid_q <= 1'b1;
      end else if (post_take) begin
        post_valid_q <= 1'b0;
      end
      post_copy_waiting_q <= post_copy_due && !post_copy;
    end
  end

  assign config_free = (cluster_pending_q == '0) && !act_pending_q && !weight_pending_q &&
      !psum_pending_q && !wpath_pending_q && !copy_q && !feeder_copy_waiting_q &&
      !post_copy_waiting_q;

  // Drive the unit ports. A spilling cluster sends its last channel pass to post-processing.

  always_comb begin
    cluster_to_post = '0;
    for (int row = 0; row < MESH_DIM; row++) begin
      for (int col = 0; col < MESH_DIM; col++) begin
        cluster_to_post[row*MESH_DIM+col] = mapping.cluster_enable[row*MAX_MESH_DIM+col] &&
            ((placements[row*MAX_MESH_DIM+col].dest == PSUM_DEST_POST) ||
             (placements[row*MAX_MESH_DIM+col].dest == PSUM_DEST_SPILL));
      end
    end
  end

  // Spill and reload streams, each reload reading the first spilling cluster at or below it
  logic [MAX_CLUSTERS-1:0] spill_enable;
  logic [MAX_CLUSTERS-1:0] reload_enable;
  logic [MAX_CLUSTERS-1:0][$clog2(MAX_CLUSTERS)-1:0] reload_source;

  always_comb begin
    spill_enable  = '0;
    reload_enable = '0;
    reload_source = '0;
    for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      spill_enable[cluster] = mapping.cluster_enable[cluster] &&
          (placements[cluster].dest == PSUM_DEST_SPILL);
    end
    for (int col = 0; col < MAX_MESH_DIM; col++) begin
      for (int row = MAX_MESH_DIM - 1; row >= 0; row--) begin
        logic found;
        found = 1'b0;
        for (int below = MAX_MESH_DIM - 1; below >= row; below--) begin
          if (spill_enable[below*MAX_MESH_DIM+col]) begin
            reload_source[row*MAX_MESH_DIM+col] = $clog2(MAX_CLUSTERS)'(below * MAX_MESH_DIM + col);
            found = 1'b1;
          end
        end
        reload_enable[row*MAX_MESH_DIM+col] = found &&
            mapping.cluster_enable[row*MAX_MESH_DIM+col] && placements[row*MAX_MESH_DIM+col].reload_in;
      end
    end
  end

  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_cluster_row
    for (genvar col = 0; col < MESH_DIM; col++) begin : gen_cluster_col
      assign cmd_cluster_cfg[row*MESH_DIM+col] = '{
              layer_parity: layer_parity_q,
              layer: layer,
              mapping: mapping,
              placement: placements[row*MAX_MESH_DIM+col]
          };
    end
  end

  assign cmd_cluster_cfg_valid = cluster_pending_q;
  assign cmd_act_mesh_cfg_valid = act_pending_q;
  assign cmd_act_mesh_cfg = '{layer_parity: layer_parity_q, routes: act_routes_q};
  assign cmd_weight_mesh_cfg_valid = weight_pending_q;
  assign cmd_weight_mesh_cfg = '{layer_parity: layer_parity_q, routes: weight_routes_q};
  assign cmd_post_cfg_valid = post_valid_q;
  assign cmd_post_cfg = post_hold_q;
  assign cmd_psum_cfg_valid = psum_pending_q;
  assign cmd_psum_cfg = '{
          layer_parity: layer_parity_q,
          spill_region: layer.spill_region,
          spill_words: mapping.spill_words,
          channel_passes: mapping.channel_passes,
          passes: mapping.passes,
          spill_enable: spill_enable,
          reload_enable: reload_enable,
          reload_source: reload_source
      };
  assign cmd_feeder_cfg_valid = feeder_valid_q[feeder_read_q] && (feeder_starts_q != '0);
  assign cmd_feeder_cfg = feeder_entry_q[feeder_read_q].cfg;
  // Report each take with its slot and parity
  assign feeder_layer_take = '{
          valid: feeder_take,
          slot: feeder_entry_q[feeder_read_q].slot,
          parity: feeder_entry_q[feeder_read_q].cfg.layer_parity
      };
  assign psum_layer_take = '{
          valid: psum_pending_q && psum_cmd_cfg_ready,
          slot: capture_slot_q,
          parity: layer_parity_q
      };
  assign post_layer_take = '{
          valid: post_take,
          slot: post_slot_q,
          parity: post_hold_q.layer_parity
      };

  assign cmd_wpath_cfg_valid = wpath_pending_q;
  assign cmd_wpath_cfg = '{
          layer_parity: layer_parity_q,
          discard: wpath_discard_q,
          stream_bytes: wpath_bytes_q
      };

endmodule
