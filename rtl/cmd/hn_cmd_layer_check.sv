// Layer, region and scratchpad rules

module hn_cmd_layer_check
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                             start,
    // Each check reads only some fields of the sections
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_layer_t                        layer,
    input hn_mapping_t                      mapping,
    input hn_placement_t [MAX_CLUSTERS-1:0] placements,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done,
    output logic fail_shape,
    output logic fail_region,
    output logic fail_scratchpad,
    output logic fail_unsupported
);

  localparam int Stages = 6;
  localparam int WordsW = SAT_WORDS_W;
  localparam logic [WordsW:0] WordsCap = SAT_WORDS_CAP;
  localparam int OutRows = 1 << OUT_ROW_W;
  localparam int OutChannels = 1 << OUT_CH_W;

  function automatic logic [WordsW:0] saturate(logic [63:0] value);
    return (value >= 64'(WordsCap)) ? WordsCap : (WordsW + 1)'(value);
  endfunction

  localparam logic [MAX_CLUSTERS-1:0] BuildClusters = build_clusters(MESH_DIM);

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start};
    end
  end

  // Stage 1: simple field rules and the first products
  logic shape_bad_q;
  logic unsupported_build_q;
  logic scratch_simple_bad_q;
  hn_cmd_sat_partials_t in_pixels_partials_q;
  hn_cmd_sat_partials_t out_pixels_partials_q;
  hn_cmd_sat_partials_t pooled_pixels_partials_q;
  logic [12:0] in_groups_q;
  logic [12:0] out_groups_q;
  logic [7:0] window_q;
  logic [2:0] fmaps_q;
  logic [4:0] psum_filters_q;
  logic [4:0] weight_filters_q;
  logic int4_q;
  logic region_legal_q;

  logic depthwise;
  logic [7:0] channels_per_flit;
  logic [7:0] groups;
  logic fmaps_legal;

  assign depthwise = (layer.kind == LAYER_DEPTHWISE);
  assign channels_per_flit = mapping.channels_per_flit;
  assign groups = (mapping.group_log2 <= 8'd3) ? (8'd1 << mapping.group_log2[1:0]) : 8'd0;
  assign fmaps_legal = (mapping.fmaps == 8'd1) || (mapping.fmaps == 8'd2) || (mapping.fmaps == 8'd4);

  always_ff @(posedge clk) begin
    if (start) begin
      shape_bad_q <= !((layer.kind == LAYER_CONV) || depthwise) ||
          (layer.filter_rows == '0) || (layer.filter_rows > 8'd3) ||
          (layer.filter_cols == '0) || (layer.filter_cols > 8'd3) ||
          (layer.stride == '0) || (layer.stride > 8'd2) ||
          (layer.in_height == '0) || (layer.in_width == '0) || (layer.in_channels == '0) ||
          (layer.out_height == '0) || (layer.out_width == '0) || (layer.out_channels == '0) ||
          (32'(layer.out_height) > 32'(OutRows)) || (32'(layer.out_channels) > 32'(OutChannels)) ||
          (depthwise && (layer.out_channels != layer.in_channels)) ||
          (layer.int4 > 8'd1) || (layer.act_mode > ACT_RELU6) || (layer.pool_mode > POOL_AVG) ||
          (layer.residual_enable > 8'd1);

      // Clusters this build does not have
      unsupported_build_q <= ((mapping.cluster_enable & ~BuildClusters) != '0);

      scratch_simple_bad_q <= !((channels_per_flit == 8'd4) || (channels_per_flit == 8'd8)) ||
          (groups == '0) || !fmaps_legal || (mapping.outputs_per_pass == '0) ||
          (mapping.passes == '0) ||
          (!depthwise && ((mapping.filters == '0) || (mapping.filters > 8'd16))) ||
          (mapping.pe_row_enable[7:4] != '0) || (mapping.pe_col_enable[7:4] != '0) ||
          (mapping.chain_start_rows[7:4] != '0) || (mapping.chain_end_rows[7:4] != '0);
      in_pixels_partials_q <= sat_partials(
          SAT_OPERAND_W'(layer.in_height), SAT_OPERAND_W'(layer.in_width)
      );
      out_pixels_partials_q <= sat_partials(
          SAT_OPERAND_W'(layer.out_height), SAT_OPERAND_W'(layer.out_width)
      );
      pooled_pixels_partials_q <= sat_partials(
          SAT_OPERAND_W'(layer.out_height >> 1), SAT_OPERAND_W'(layer.out_width >> 1)
      );
      in_groups_q <= 13'((17'(layer.in_channels) + 17'd7) >> 3);
      out_groups_q <= 13'((17'(layer.out_channels) + 17'd7) >> 3);
      window_q <= layer.filter_cols[1:0] * channels_per_flit[3:0] * groups[3:0];
      fmaps_q <= mapping.fmaps[2:0];
      psum_filters_q <= depthwise ? 5'(channels_per_flit[3:0] * groups[3:0]) :
          5'(mapping.filters[4:0]);
      weight_filters_q <= depthwise ? 5'd1 :
          (layer.int4[0] ? 5'((mapping.filters[4:0] + 5'd3) & 5'h1c) :
                           5'((mapping.filters[4:0] + 5'd1) & 5'h1e));
      int4_q <= layer.int4[0];
      region_legal_q <= region_legal(
          layer.input_region
      ) && region_legal(
          layer.output_region
      ) && region_legal(
          layer.param_region
      ) && (!layer.residual_enable[0] || region_legal(
          layer.residual_region
      ));
    end
  end

  // Stage 2: pixels of each tile and scratchpad totals
  logic [WordsW:0] in_pixels_q;
  logic [WordsW:0] out_pixels_q;
  logic [WordsW:0] pooled_pixels_q;
  logic [WordsW:0] param_words_q;
  logic [12:0] weight_units_q;
  logic scratch_bad2_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      in_pixels_q <= sat_total(in_pixels_partials_q);
      out_pixels_q <= sat_total(out_pixels_partials_q);
      pooled_pixels_q <= sat_total(pooled_pixels_partials_q);
      param_words_q <= saturate(64'(out_groups_q) << 4);
      weight_units_q <= 13'(window_q) * 13'(weight_filters_q);
      scratch_bad2_q <= scratch_simple_bad_q ||
          (11'(window_q) * 11'(fmaps_q) > 11'(PE_ACT_BYTES)) ||
          (8'(psum_filters_q) * 8'(fmaps_q) > 8'(PE_PSUM_ENTRIES)) || (psum_filters_q == '0);
    end
  end

  // Stage 3: byte products of the word counts
  hn_cmd_sat_partials_t in_words_partials_q;
  hn_cmd_sat_partials_t out_words_partials_q;
  hn_cmd_sat_partials_t pooled_words_partials_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      in_words_partials_q <= sat_partials(SAT_OPERAND_W'(in_pixels_q), SAT_OPERAND_W'(in_groups_q));
      out_words_partials_q <= sat_partials(
          SAT_OPERAND_W'(out_pixels_q), SAT_OPERAND_W'(out_groups_q)
      );
      pooled_words_partials_q <= sat_partials(
          SAT_OPERAND_W'(pooled_pixels_q), SAT_OPERAND_W'(out_groups_q)
      );
    end
  end

  // Stage 4: words each region needs
  logic [WordsW:0] in_words_q;
  logic [WordsW:0] out_words_q;
  logic [WordsW:0] pooled_words_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      in_words_q <= sat_total(in_words_partials_q);
      out_words_q <= sat_total(out_words_partials_q);
      pooled_words_q <= sat_total(pooled_words_partials_q);
    end
  end

  // Size the output region for the tile after pooling; the residual is added before it
  logic [WordsW:0] store_words;
  assign store_words = (layer.pool_mode == POOL_NONE) ? out_words_q : pooled_words_q;

  // Stage 5: compare against capacities
  logic region_bad_q;
  logic scratch_bad3_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      region_bad_q <= !region_legal_q || (17'(in_words_q) > 17'(region_words(
          layer.input_region
      ))) || (17'(store_words) > 17'(region_words(
          layer.output_region
      ))) || (17'(param_words_q) > 17'(region_words(
          layer.param_region
      ))) || (layer.residual_enable[0] && (17'(out_words_q) > 17'(region_words(
          layer.residual_region
      ))));
      scratch_bad3_q <= scratch_bad2_q ||
          (weight_units_q > (int4_q ? 13'(2 * PE_WEIGHT_BYTES) : 13'(PE_WEIGHT_BYTES)));
    end
  end

  // Stage 6: report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_shape <= 1'b0;
      fail_region <= 1'b0;
      fail_scratchpad <= 1'b0;
      fail_unsupported <= 1'b0;
    end else if (valid_q[4]) begin
      fail_shape <= shape_bad_q;
      fail_region <= region_bad_q;
      fail_scratchpad <= scratch_bad3_q;
      fail_unsupported <= unsupported_build_q;
    end
  end

  assign done = valid_q[Stages-1];

endmodule
