// Output channel block and output group rules

module hn_cmd_map_check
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
    output logic fail_channel_block,
    output logic fail_output_group
);

  localparam int Clusters = MESH_DIM * MESH_DIM;
  localparam int ClusterW = $clog2(Clusters + 1);
  localparam int Pes = PES_PER_CLUSTER;
  localparam int ValueW = 16;
  localparam int SpanW = ValueW + 1;
  localparam int GroupChannels = CHANNELS_PER_WORD;
  localparam int BlockChannels = 2 * CHANNELS_PER_WORD;
  localparam int Quads = Pes / 4;

  // Per-cluster stages after the walk: terms, products, identifiers, pairs, coverage and span,
  // span and group verdicts, cluster verdict
  localparam int Stages = 7;
  localparam int StageTerms = 0;
  localparam int StageProducts = 1;
  localparam int StageIds = 2;
  localparam int StagePairs = 3;
  localparam int StageQuads = 4;
  localparam int StageSpan = 5;
  localparam int StageVerdict = 6;
  localparam int Residues = BlockChannels;
  localparam int ResidueW = $clog2(BlockChannels);

  logic walking;
  logic [ClusterW-1:0] cluster_q;
  logic walk_last;

  // Walk the clusters one a cycle; every pass of a cluster is judged at once from pass 0
  hn_cmd_cluster_walk #(
      .COUNT  (Clusters),
      .INDEX_W(ClusterW)
  ) u_walk (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start),
      .advance(1'b1),
      .walking(walking),
      .index  (cluster_q),
      .last   (walk_last)
  );

  // Output passes present: a later residue of the channel step is checked only when the layer
  // has that many output passes, which is the passes over the channel passes. The pass counts
  // are copied a cycle after the start and the residues judged a cycle later, well before the
  // verdict stage reads them. Synthesis joins registers that always hold the same value, so a
  // copy taken at the start would load the channel passes of the other checks.
  logic [1:0] residues_q;
  logic [ValueW-1:0] channel_passes_q;
  logic [ValueW-1:0] passes_q;
  logic [Residues-1:0] residue_used_q;
  logic [SpanW-1:0] group_ceiling_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residues_q <= '0;
    end else if (clear) begin
      residues_q <= '0;
    end else begin
      residues_q <= {residues_q[0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      group_ceiling_q <= (SpanW'(layer.out_channels) + SpanW'(GroupChannels - 1)) &
          ~SpanW'(GroupChannels - 1);
    end
    if (residues_q[0]) begin
      channel_passes_q <= (mapping.channel_passes == '0) ? ValueW'(1) : mapping.channel_passes;
      passes_q <= mapping.passes;
    end
    if (residues_q[1]) begin
      for (int residue = 0; residue < Residues; residue++) begin
        residue_used_q[residue] <= (21'(passes_q) >= 21'(channel_passes_q) * 21'(residue + 1));
      end
    end
  end

  // Channels each chain-end PE produces per pixel
  logic depthwise;
  logic [7:0] produced;
  logic [3:0] groups;
  logic [BlockChannels-1:0] produced_mask;

  assign depthwise = (layer.kind == LAYER_DEPTHWISE);
  assign groups = 4'd1 << mapping.group_log2[1:0];
  assign produced = depthwise ? 8'(mapping.channels_per_flit[3:0] * groups) : mapping.filters;
  assign produced_mask = (produced >= 8'(BlockChannels)) ? '1 :
      BlockChannels'((32'(1) << produced) - 1);

  // Stage valids and the last-cluster marker
  logic walk_q;
  logic walk_last_q;
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      walk_last_q <= 1'b0;
      valid_q <= '0;
      last_q <= '0;
    end else if (clear) begin
      walk_q <= 1'b0;
      walk_last_q <= 1'b0;
      valid_q <= '0;
      last_q <= '0;
    end else begin
      walk_q <= walking;
      walk_last_q <= walking && walk_last;
      valid_q <= {valid_q[Stages-2:0], walk_q};
      last_q <= {last_q[Stages-2:0], walk_last_q};
    end
  end

  // Walk stage: pick the cluster
  logic walk_used;
  logic [7:0] lrow_q;
  logic [7:0] lcol_q;
  logic cluster_used_q;
  logic [$clog2(MAX_CLUSTERS)-1:0] cluster_index;

  localparam int DimW = (MESH_DIM > 1) ? $clog2(MESH_DIM) : 1;

  assign cluster_index = $clog2(
      MAX_CLUSTERS
  )'((32'(cluster_q >> DimW) << $clog2(
      MAX_MESH_DIM
  )) | 32'(cluster_q & ClusterW'(MESH_DIM - 1)));

  // A spilling cluster sends its last channel pass to post-processing
  assign walk_used = mapping.cluster_enable[cluster_index] &&
      ((placements[cluster_index].dest == PSUM_DEST_POST) ||
       (placements[cluster_index].dest == PSUM_DEST_SPILL));

  always_ff @(posedge clk) begin
    if (walking) begin
      lrow_q <= placements[cluster_index].lrow;
      lcol_q <= placements[cluster_index].lcol;
      cluster_used_q <= walk_used;
    end
  end

  // Terms, products and identifiers stages: pass-0 output channel, row and column of every
  // chain-end PE
  logic [Pes-1:0] active_q;
  logic [Pes-1:0][ValueW-1:0] channel_q;
  logic [Pes-1:0][ValueW-1:0] row_q;
  logic [Pes-1:0][ValueW-1:0] col_q;

  hn_cmd_end_ids u_end_ids (
      .clk            (clk),
      .terms_enable   (walk_q),
      .products_enable(valid_q[StageTerms]),
      .ids_enable     (valid_q[StageProducts]),
      .lrow           (lrow_q),
      .lcol           (lcol_q),
      .used           (cluster_used_q),
      .mapping        (mapping),
      .active         (active_q),
      .channel        (channel_q),
      .row            (row_q),
      .col            (col_q)
  );

  // Pairs stage: span ends, same-pixel matches, and lanes within the aligned block per PE.
  // Lanes pushed past the block are dropped here, because the block rule refuses them.
  logic [Pes-1:0][SpanW-1:0] first_q;
  logic [Pes-1:0][SpanW-1:0] last_channel_q;
  logic [Pes-1:0][Pes-1:0] match_q;
  logic [Pes-1:0][BlockChannels-1:0] lanes_q;
  logic [Pes-1:0][BlockChannels-1:0] beyond_q;
  logic [Pes-1:0] active_pairs_q;

  always_ff @(posedge clk) begin
    if (valid_q[StageIds]) begin
      for (int pe = 0; pe < Pes; pe++) begin
        first_q[pe] <= active_q[pe] ? SpanW'(channel_q[pe]) : '1;
        last_channel_q[pe] <= active_q[pe] ? (SpanW'(channel_q[pe]) + SpanW'(produced) - 1'b1) : '0;
        for (int other = 0; other < Pes; other++) begin
          match_q[pe][other] <= active_q[other] && (row_q[other] == row_q[pe]) &&
              (col_q[other] == col_q[pe]) &&
              (channel_q[other][ValueW-1:4] == channel_q[pe][ValueW-1:4]);
        end
        lanes_q[pe] <= produced_mask << channel_q[pe][3:0];
        for (int lane = 0; lane < BlockChannels; lane++) begin
          beyond_q[pe][lane] <=
              (32'({channel_q[pe][ValueW-1:4], 4'(lane)}) >= 32'(layer.out_channels));
        end
      end
      active_pairs_q <= active_q;
    end
  end

  // Pick the smaller or larger span end
  function automatic logic [SpanW-1:0] span_min(logic [SpanW-1:0] left, logic [SpanW-1:0] right);
    return (right < left) ? right : left;
  endfunction

  function automatic logic [SpanW-1:0] span_max(logic [SpanW-1:0] left, logic [SpanW-1:0] right);
    return (right > left) ? right : left;
  endfunction

  // Quads stage: span of each group of four PEs, and group coverage of each PE's pixel
  logic [Quads-1:0][SpanW-1:0] quad_lowest_q;
  logic [Quads-1:0][SpanW-1:0] quad_highest_q;
  logic [Pes-1:0] pe_group_bad_q;
  logic quads_active_q;

  always_ff @(posedge clk) begin
    if (valid_q[StagePairs]) begin
      quads_active_q <= (active_pairs_q != '0);
      for (int quad = 0; quad < Quads; quad++) begin
        quad_lowest_q[quad] <= span_min(
            span_min(
                first_q[quad*4], first_q[quad*4+1]
            ),
            span_min(
                first_q[quad*4+2], first_q[quad*4+3])
        );
        quad_highest_q[quad] <= span_max(
            span_max(
                last_channel_q[quad*4], last_channel_q[quad*4+1]
            ),
            span_max(
                last_channel_q[quad*4+2], last_channel_q[quad*4+3])
        );
      end
      for (int pe = 0; pe < Pes; pe++) begin
        logic [BlockChannels-1:0] covered;
        logic [BlockChannels-1:0] complete;
        logic bad;
        covered = '0;
        for (int other = 0; other < Pes; other++) begin
          if (match_q[pe][other]) begin
            covered |= lanes_q[other];
          end
        end
        complete = covered | beyond_q[pe];
        bad = 1'b0;
        for (int group = 0; group < BlockChannels / GroupChannels; group++) begin
          if ((covered[group*GroupChannels+:GroupChannels] != '0) &&
              (complete[group*GroupChannels+:GroupChannels] != '1)) begin
            bad = 1'b1;
          end
        end
        pe_group_bad_q[pe] <= active_pairs_q[pe] && bad;
      end
    end
  end

  // Span stage: span of the cluster, and its pass-0 group verdict
  logic [SpanW-1:0] lowest_q;
  logic [SpanW-1:0] highest_q;
  logic span_group_bad_q;
  logic span_active_q;

  always_ff @(posedge clk) begin
    if (valid_q[StageQuads]) begin
      span_active_q <= quads_active_q;
      lowest_q <= span_min(
          span_min(quad_lowest_q[0], quad_lowest_q[1]), span_min(quad_lowest_q[2], quad_lowest_q[3])
      );
      highest_q <= span_max(
          span_max(
              quad_highest_q[0], quad_highest_q[1]
          ),
          span_max(
              quad_highest_q[2], quad_highest_q[3])
      );
      span_group_bad_q <= (pe_group_bad_q != '0);
    end
  end

  // Verdict stage: the block rule for every residue of the channel step the passes reach, and
  // the group rule for later passes. A pass that shifts the channels by a multiple of 8 keeps
  // the pass-0 coverage. Any other shift leaves the lowest group short, which is legal only
  // when that group and all above it lie past out_channels, and pass 1 is the lowest such pass.
  logic block_bad_q;
  logic group_bad_q;
  logic [SpanW-1:0] width;
  logic [ResidueW-1:0] step_residue;
  logic residue_bad;

  assign width = highest_q - lowest_q;
  assign step_residue = mapping.out_ch_pass_step[ResidueW-1:0];

  always_comb begin
    residue_bad = 1'b0;
    for (int residue = 0; residue < Residues; residue++) begin
      logic [ResidueW-1:0] start_lane;
      start_lane = lowest_q[ResidueW-1:0] + ResidueW'(residue) * step_residue;
      if (residue_used_q[residue] && ((SpanW'(start_lane) + width) >= SpanW'(BlockChannels))) begin
        residue_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageSpan]) begin
      block_bad_q <= span_active_q && ((width >= SpanW'(BlockChannels)) || residue_bad);
      group_bad_q <= span_group_bad_q || (span_active_q && residue_used_q[1] &&
          (mapping.out_ch_pass_step[2:0] != '0) &&
          ((SpanW + 1)'(lowest_q) + (SpanW + 1)'(mapping.out_ch_pass_step) <
           (SpanW + 1)'(group_ceiling_q)));
    end
  end

  // Gather the verdicts of every cluster
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_channel_block <= 1'b0;
      fail_output_group  <= 1'b0;
    end else if (start) begin
      fail_channel_block <= 1'b0;
      fail_output_group  <= 1'b0;
    end else if (valid_q[StageVerdict]) begin
      fail_channel_block <= fail_channel_block | block_bad_q;
      fail_output_group  <= fail_output_group | group_bad_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_q[StageVerdict] && last_q[StageVerdict] && !clear;
    end
  end

  assign done = done_q;

endmodule
