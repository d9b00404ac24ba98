// Psum spill and reload

module hn_psum
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              cmd_flush,
    input  logic                                              cmd_psum_cfg_valid,
    output logic                                              psum_cmd_cfg_ready,
    input  hn_psum_cfg_t                                      cmd_psum_cfg,
    output logic                                              psum_cmd_done,
    input  logic          [MESH_DIM*MESH_DIM-1:0]             cluster_psum_spill_valid,
    output logic          [MESH_DIM*MESH_DIM-1:0]             psum_cluster_spill_ready,
    input  hn_psum_pair_t [MESH_DIM*MESH_DIM-1:0]             cluster_psum_spill,
    output logic          [MESH_DIM*MESH_DIM-1:0]             psum_cluster_reload_valid,
    input  logic          [MESH_DIM*MESH_DIM-1:0]             cluster_psum_reload_ready,
    output hn_psum_pair_t [MESH_DIM*MESH_DIM-1:0]             psum_cluster_reload,
    output logic          [         MESH_DIM-1:0]             spill_gbuf_valid,
    input  logic          [         MESH_DIM-1:0]             gbuf_spill_ready,
    output hn_gb_req_t    [         MESH_DIM-1:0]             spill_gbuf_req,
    output logic          [         MESH_DIM-1:0]             reload_gbuf_valid,
    input  logic          [         MESH_DIM-1:0]             gbuf_reload_ready,
    output hn_gb_req_t    [         MESH_DIM-1:0]             reload_gbuf_req,
    input  logic          [         MESH_DIM-1:0]             gbuf_reload_rsp_valid,
    input  logic          [         MESH_DIM-1:0][WORD_W-1:0] gbuf_reload_rsp_data
);

  localparam int SOURCE_W = $clog2(MAX_CLUSTERS);

  // Configuration shadow and active layer
  logic shadow_valid_q;
  hn_psum_cfg_t shadow_q;
  logic active_valid_q;
  logic start_q;
  logic reloads_q;
  logic done_sent_q;
  logic done_q;
  hn_psum_layer_t layer_q;
  logic [MAX_CLUSTERS-1:0] spill_enable_q;
  logic [MAX_CLUSTERS-1:0] reload_enable_q;
  logic [MAX_CLUSTERS-1:0][SOURCE_W-1:0] reload_source_q;

  logic cfg_take;
  logic promote;
  logic finish;
  logic done_fire;
  logic [MAX_CLUSTERS-1:0] built;
  logic shadow_reloads;
  hn_psum_layer_t shadow_layer;

  logic [MESH_DIM-1:0] spill_idle;
  logic [MESH_DIM-1:0] reload_idle;
  logic [MESH_DIM-1:0][MESH_DIM-1:0][PSUM_COUNT_W-1:0] row_written;
  logic [MAX_CLUSTERS-1:0][PSUM_COUNT_W-1:0] written_count;

  // Mark the clusters of this build in the 4x4 indexing
  always_comb begin
    built = '0;
    for (int row = 0; row < MESH_DIM; row++) begin
      for (int col = 0; col < MESH_DIM; col++) begin
        built[row*MAX_MESH_DIM+col] = 1'b1;
      end
    end
  end

  // Take a configuration into the shadow, and start it once the active layer has ended
  assign psum_cmd_cfg_ready = ~shadow_valid_q & ~cmd_flush;
  assign cfg_take = cmd_psum_cfg_valid & psum_cmd_cfg_ready;
  assign promote = shadow_valid_q & ~active_valid_q & ~cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
    end else if (cmd_flush) begin
      shadow_valid_q <= 1'b0;
    end else if (cfg_take || promote) begin
      shadow_valid_q <= cfg_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      shadow_q <= cmd_psum_cfg;
    end
  end

  // Derive the limits that every stream compares against
  always_comb begin
    shadow_layer.layer_parity = shadow_q.layer_parity;
    shadow_layer.region = shadow_q.spill_region;
    shadow_layer.words = shadow_q.spill_words;
    shadow_layer.word_last = shadow_q.spill_words - 1'b1;
    shadow_layer.channel_passes = shadow_q.channel_passes;
    shadow_layer.spill_pass_last = shadow_q.channel_passes - 16'd2;
    shadow_layer.passes = shadow_q.passes;
    shadow_layer.usable = (shadow_q.channel_passes >= 16'd2) && (shadow_q.spill_words != '0)
        && (shadow_q.passes >= shadow_q.channel_passes);
  end

  assign shadow_reloads = shadow_layer.usable && ((shadow_q.reload_enable & built) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
      start_q <= 1'b0;
    end else if (cmd_flush) begin
      active_valid_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      start_q <= promote;
      if (promote || finish) begin
        active_valid_q <= promote;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_q <= '0;
      spill_enable_q <= '0;
      reload_enable_q <= '0;
      reload_source_q <= '0;
      reloads_q <= 1'b0;
    end else if (promote) begin
      layer_q <= shadow_layer;
      spill_enable_q <= shadow_q.spill_enable & built;
      reload_enable_q <= shadow_q.reload_enable & built;
      reload_source_q <= shadow_q.reload_source;
      reloads_q <= shadow_reloads;
    end
  end

  // End the layer once every stream has issued its words and the buffer has taken them
  assign finish = active_valid_q & ~start_q & (spill_idle == '1) & (reload_idle == '1);

  // Release the spill region after the last reload read, or at once when nothing reloads
  assign done_fire = (start_q & ~reloads_q)
      | (active_valid_q & ~start_q & reloads_q & ~done_sent_q & (reload_idle == '1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_sent_q <= 1'b0;
      done_q <= 1'b0;
    end else if (cmd_flush) begin
      done_sent_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= done_fire;
      if (promote || done_fire) begin
        done_sent_q <= done_fire;
      end
    end
  end

  assign psum_cmd_done = done_q;

  // Spill writers and reload readers, one of each per cluster row
  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_row
    logic [MESH_DIM-1:0] spill_enable;
    logic [MESH_DIM-1:0] reload_enable;
    logic [MESH_DIM-1:0][SOURCE_W-1:0] reload_source;

    for (genvar col = 0; col < MESH_DIM; col++) begin : gen_col
      assign spill_enable[col]  = spill_enable_q[row*MAX_MESH_DIM+col];
      assign reload_enable[col] = reload_enable_q[row*MAX_MESH_DIM+col];
      assign reload_source[col] = reload_source_q[row*MAX_MESH_DIM+col];
    end

    hn_psum_spill #(
        .MESH_DIM(MESH_DIM),
        .ROW     (row)
    ) u_spill (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (cmd_flush),
        .layer_start  (start_q),
        .layer        (layer_q),
        .stream_enable(spill_enable),
        .stream_valid (cluster_psum_spill_valid[row*MESH_DIM+:MESH_DIM]),
        .stream_ready (psum_cluster_spill_ready[row*MESH_DIM+:MESH_DIM]),
        .stream_pair  (cluster_psum_spill[row*MESH_DIM+:MESH_DIM]),
        .gbuf_valid   (spill_gbuf_valid[row]),
        .gbuf_ready   (gbuf_spill_ready[row]),
        .gbuf_req     (spill_gbuf_req[row]),
        .written_count(row_written[row]),
        .idle         (spill_idle[row])
    );

    hn_psum_reload #(
        .MESH_DIM(MESH_DIM)
    ) u_reload (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (cmd_flush),
        .layer_start   (start_q),
        .layer         (layer_q),
        .stream_enable (reload_enable),
        .stream_source (reload_source),
        .written_count (written_count),
        .stream_valid  (psum_cluster_reload_valid[row*MESH_DIM+:MESH_DIM]),
        .stream_ready  (cluster_psum_reload_ready[row*MESH_DIM+:MESH_DIM]),
        .stream_pair   (psum_cluster_reload[row*MESH_DIM+:MESH_DIM]),
        .gbuf_valid    (reload_gbuf_valid[row]),
        .gbuf_ready    (gbuf_reload_ready[row]),
        .gbuf_req      (reload_gbuf_req[row]),
        .gbuf_rsp_valid(gbuf_reload_rsp_valid[row]),
        .gbuf_rsp_data (gbuf_reload_rsp_data[row]),
        .idle          (reload_idle[row])
    );
  end

  // Share every writer's counts with every reader, in the 4x4 indexing
  always_comb begin
    written_count = '0;
    for (int row = 0; row < MESH_DIM; row++) begin
      for (int col = 0; col < MESH_DIM; col++) begin
        written_count[row*MAX_MESH_DIM+col] = row_written[row][col];
      end
    end
  end

endmodule
