// Layer, mapping and placement checks

module hn_cmd_section_checks
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic restart,
    input logic start,

    // Captured sections
    input hn_layer_t                        layer,
    input hn_mapping_t                      mapping,
    input hn_placement_t [MAX_CLUSTERS-1:0] placements,

    // Verdicts
    output logic done,
    output logic fail_shape,
    output logic fail_region,
    output logic fail_scratchpad,
    output logic fail_unsupported,
    output logic fail_channel_block,
    output logic fail_output_group,
    output logic fail_psum_route,
    output logic fail_spill_region,
    output logic fail_chain,
    output logic fail_pool_window,
    output logic fail_gather,
    output logic fail_shared_words
);

  // The mapping and pool rules judge each cluster alone, so two copies each walk half the mesh
  localparam int Halves = 2;
  localparam int HalfClusters = MESH_DIM * MESH_DIM / Halves;

  logic layer_done;
  logic fold_done;
  logic chain_done;
  logic [Halves-1:0] map_done;
  logic [Halves-1:0] pool_done;
  logic [Halves-1:0] half_channel_block;
  logic [Halves-1:0] half_output_group;
  logic [Halves-1:0] half_pool_window;
  logic [Halves-1:0] half_gather;
  logic [Halves-1:0] half_shared_words;

  hn_cmd_layer_check #(
      .MESH_DIM(MESH_DIM)
  ) u_layer_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .start           (start),
      .layer           (layer),
      .mapping         (mapping),
      .placements      (placements),
      .done            (layer_done),
      .fail_shape      (fail_shape),
      .fail_region     (fail_region),
      .fail_scratchpad (fail_scratchpad),
      .fail_unsupported(fail_unsupported)
  );

  for (genvar half = 0; half < Halves; half++) begin : gen_half
    hn_cmd_map_check #(
        .MESH_DIM(MESH_DIM),
        .FIRST   (half * HalfClusters),
        .COUNT   (HalfClusters)
    ) u_map_check (
        .clk               (clk),
        .rst_n             (rst_n),
        .clear             (clear),
        .start             (start),
        .layer             (layer),
        .mapping           (mapping),
        .placements        (placements),
        .done              (map_done[half]),
        .fail_channel_block(half_channel_block[half]),
        .fail_output_group (half_output_group[half])
    );

    hn_cmd_pool_check #(
        .MESH_DIM(MESH_DIM),
        .FIRST   (half * HalfClusters),
        .COUNT   (HalfClusters)
    ) u_pool_check (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (clear),
        .start            (start),
        .layer            (layer),
        .mapping          (mapping),
        .placements       (placements),
        .done             (pool_done[half]),
        .fail_pool_window (half_pool_window[half]),
        .fail_gather      (half_gather[half]),
        .fail_shared_words(half_shared_words[half])
    );
  end

  assign fail_channel_block = |half_channel_block;
  assign fail_output_group = |half_output_group;
  assign fail_pool_window = |half_pool_window;
  assign fail_gather = |half_gather;
  assign fail_shared_words = |half_shared_words;

  hn_cmd_fold_check #(
      .MESH_DIM(MESH_DIM)
  ) u_fold_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .start            (start),
      .layer            (layer),
      .mapping          (mapping),
      .placements       (placements),
      .done             (fold_done),
      .fail_psum_route  (fail_psum_route),
      .fail_spill_region(fail_spill_region)
  );

  hn_cmd_chain_check #(
      .MESH_DIM(MESH_DIM)
  ) u_chain_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (start),
      .mapping   (mapping),
      .placements(placements),
      .done      (chain_done),
      .fail_chain(fail_chain)
  );

  // Note each check's end until the next descriptor starts
  logic layer_done_q;
  logic fold_done_q;
  logic chain_done_q;
  logic [Halves-1:0] map_done_q;
  logic [Halves-1:0] pool_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_done_q <= 1'b0;
      fold_done_q  <= 1'b0;
      chain_done_q <= 1'b0;
      map_done_q   <= '0;
      pool_done_q  <= '0;
    end else if (clear || restart) begin
      layer_done_q <= 1'b0;
      fold_done_q  <= 1'b0;
      chain_done_q <= 1'b0;
      map_done_q   <= '0;
      pool_done_q  <= '0;
    end else begin
      layer_done_q <= layer_done_q | layer_done;
      fold_done_q  <= fold_done_q | fold_done;
      chain_done_q <= chain_done_q | chain_done;
      map_done_q   <= map_done_q | map_done;
      pool_done_q  <= pool_done_q | pool_done;
    end
  end

  assign done = layer_done_q && fold_done_q && chain_done_q && (map_done_q == '1) &&
      (pool_done_q == '1);

endmodule
