// Chain, spill and reload rules

module hn_cmd_fold_check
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
    output logic fail_psum_route,
    output logic fail_spill_region
);

  localparam int PassW = 16;
  localparam int ClusterW = $clog2(MAX_CLUSTERS);
  localparam int EndsW = $clog2(PES_PER_CLUSTER + 1);
  localparam int PairsW = 13;
  localparam int CapacityW = SAT_WORDS_W + ClusterW + 1;
  localparam int SpillPartialW = ClusterW + 1 + 8;

  localparam logic [MAX_CLUSTERS-1:0] BuildClusters = build_clusters(MESH_DIM);

  function automatic int index_of(int row, int col);
    return row * MAX_MESH_DIM + col;
  endfunction

  // Placement terms of every cluster
  logic [MAX_CLUSTERS-1:0] enabled;
  logic [MAX_CLUSTERS-1:0] to_chain;
  logic [MAX_CLUSTERS-1:0] to_spill;
  logic [MAX_CLUSTERS-1:0] chain_in;
  logic [MAX_CLUSTERS-1:0] reload_in;
  logic [PassW-1:0] channel_passes;

  assign channel_passes = (mapping.channel_passes == '0) ? PassW'(1) : mapping.channel_passes;

  always_comb begin
    for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      enabled[cluster]   = mapping.cluster_enable[cluster] && BuildClusters[cluster];
      to_chain[cluster]  = enabled[cluster] && (placements[cluster].dest == PSUM_DEST_CHAIN);
      to_spill[cluster]  = enabled[cluster] && (placements[cluster].dest == PSUM_DEST_SPILL);
      chain_in[cluster]  = enabled[cluster] && placements[cluster].chain_in;
      reload_in[cluster] = enabled[cluster] && placements[cluster].reload_in;
    end
  end

  // Chains run down one mesh column, each link matched at both ends
  logic chain_bad;

  always_comb begin
    chain_bad = 1'b0;
    for (int row = 0; row < MAX_MESH_DIM; row++) begin
      for (int col = 0; col < MAX_MESH_DIM; col++) begin
        if (to_chain[index_of(row, col)]) begin
          chain_bad |= (row == MAX_MESH_DIM - 1) || !chain_in[index_of((row+1)%MAX_MESH_DIM, col)];
        end
        if (chain_in[index_of(row, col)]) begin
          chain_bad |= (row == 0) || !to_chain[index_of((row+MAX_MESH_DIM-1)%MAX_MESH_DIM, col)];
        end
      end
    end
  end

  // A reload reads the spill stream at the end of its own chain
  logic reload_bad;
  logic [ClusterW:0] spill_clusters;

  always_comb begin
    reload_bad = 1'b0;
    for (int row = 0; row < MAX_MESH_DIM; row++) begin
      for (int col = 0; col < MAX_MESH_DIM; col++) begin
        logic open;
        logic spill_end;
        open = 1'b1;
        spill_end = 1'b0;
        for (int below = row; below < MAX_MESH_DIM; below++) begin
          if (open && !to_chain[index_of(below, col)]) begin
            spill_end = to_spill[index_of(below, col)];
            open = 1'b0;
          end
        end
        if (reload_in[index_of(row, col)] && !spill_end) begin
          reload_bad = 1'b1;
        end
      end
    end
    spill_clusters = '0;
    for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      if (to_spill[cluster]) begin
        spill_clusters = (ClusterW + 1)'(cluster + 1);
      end
    end
  end

  // Every spill is reloaded by exactly one cluster of its chain, itself or one above it.
  // A second reloader would add the spilled psums twice at the chain end.
  logic spill_bad;

  always_comb begin
    spill_bad = 1'b0;
    for (int row = 0; row < MAX_MESH_DIM; row++) begin
      for (int col = 0; col < MAX_MESH_DIM; col++) begin
        logic linked;
        logic reloaded;
        logic reloaded_twice;
        linked = 1'b1;
        reloaded = reload_in[index_of(row, col)];
        reloaded_twice = 1'b0;
        for (int above = row - 1; above >= 0; above--) begin
          linked = linked && to_chain[index_of(above, col)];
          if (linked && reload_in[index_of(above, col)]) begin
            reloaded_twice = reloaded_twice || reloaded;
            reloaded = 1'b1;
          end
        end
        if (to_spill[index_of(row, col)] && (!reloaded || reloaded_twice)) begin
          spill_bad = 1'b1;
        end
      end
    end
  end

  // Pairs one cluster's output stage emits per output pixel
  logic [EndsW-1:0] end_columns;
  logic [EndsW-1:0] end_rows;
  logic [7:0] filters;
  logic [7:0] pair_count;

  always_comb begin
    end_columns = '0;
    end_rows = '0;
    for (int position = 0; position < PE_DIM; position++) begin
      end_columns += EndsW'(mapping.pe_col_enable[position]);
      end_rows += EndsW'(mapping.pe_row_enable[position] && mapping.chain_end_rows[position]);
    end
    filters = (layer.kind == LAYER_DEPTHWISE) ?
        8'(mapping.channels_per_flit[3:0] << mapping.group_log2[1:0]) : mapping.filters;
    pair_count = 8'((9'(filters) + 9'd1) >> 1);
  end

  // Stage 1: placement verdicts and the factors of the pair count. The later stages end long
  // before the division, which sets the cycle of the verdict.
  localparam int Stages = 7;

  logic [Stages-2:0] valid_q;
  logic uses_spill_q;
  logic psum_route_bad_q;
  logic region_legal_q;
  logic [ClusterW:0] spill_clusters_q;
  logic [EndsW-1:0] ends_q;
  logic [7:0] pair_count_q;
  logic [7:0] fmaps_q;
  logic [PassW-1:0] divisor_q;

  always_ff @(posedge clk) begin
    if (start) begin
      uses_spill_q <= (to_spill != '0) || (reload_in != '0);
      psum_route_bad_q <= chain_bad || reload_bad || spill_bad ||
          (((to_spill | reload_in) != '0) && (channel_passes < PassW'(2)));
      region_legal_q <= region_legal(layer.spill_region);
      spill_clusters_q <= spill_clusters;
      ends_q <= EndsW'(end_columns * end_rows);
      pair_count_q <= pair_count;
      fmaps_q <= mapping.fmaps;
      divisor_q <= channel_passes;
    end
  end

  // Stage 2: pairs per output pixel of one fmap
  logic [PairsW-1:0] fmap_pairs_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      fmap_pairs_q <= PairsW'(ends_q) * PairsW'(pair_count_q);
    end
  end

  // Stage 3: byte products of the pixel pairs and of the region need
  hn_cmd_sat_partials_t pixel_pairs_partials_q;
  logic [SpillPartialW-1:0] need_high_q;
  logic [SpillPartialW-1:0] need_low_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      pixel_pairs_partials_q <= sat_partials(SAT_OPERAND_W'(fmap_pairs_q), SAT_OPERAND_W'(fmaps_q));
      need_high_q <= SpillPartialW'(spill_clusters_q) * SpillPartialW'(mapping.spill_words[15:8]);
      need_low_q <= SpillPartialW'(spill_clusters_q) * SpillPartialW'(mapping.spill_words[7:0]);
    end
  end

  // Stage 4: pairs per output pixel, and the region need
  logic [SAT_WORDS_W:0] pixel_pairs_q;
  logic [CapacityW-1:0] spill_need_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      pixel_pairs_q <= sat_total(pixel_pairs_partials_q);
      spill_need_q  <= (CapacityW'(need_high_q) << 8) + CapacityW'(need_low_q);
    end
  end

  // Stage 5: byte products of the pass total, and the region against its need
  hn_cmd_sat_partials_t pass_pairs_partials_q;
  logic spill_need_bad_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      pass_pairs_partials_q <= sat_partials(
          SAT_OPERAND_W'(pixel_pairs_q), SAT_OPERAND_W'(mapping.outputs_per_pass)
      );
      spill_need_bad_q <= spill_need_q > CapacityW'(region_words(layer.spill_region));
    end
  end

  // Stage 6: pairs of a pass
  logic [SAT_WORDS_W:0] pass_pairs_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      pass_pairs_q <= sat_total(pass_pairs_partials_q);
    end
  end

  // Stage 7: spill words against the pass total
  logic spill_region_bad_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      spill_region_bad_q <= uses_spill_q &&
          (!region_legal_q || spill_need_bad_q ||
           (pass_pairs_q != (SAT_WORDS_W + 1)'(mapping.spill_words)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-3:0], start};
    end
  end

  // Passes must be a multiple of the channel passes. The remainder is found by restoring
  // division, one quotient bit a cycle, to keep a divider off the path.
  localparam int StepW = $clog2(PassW + 1);

  logic dividing_q;
  logic finish_q;
  logic [StepW-1:0] step_q;
  logic [PassW-1:0] dividend_q;
  logic [PassW:0] remainder_q;
  logic [PassW:0] remainder_shifted;

  assign remainder_shifted = {remainder_q[PassW-1:0], dividend_q[PassW-1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dividing_q <= 1'b0;
      finish_q <= 1'b0;
      step_q <= '0;
    end else if (clear) begin
      dividing_q <= 1'b0;
      finish_q <= 1'b0;
      step_q <= '0;
    end else if (start) begin
      dividing_q <= 1'b1;
      finish_q <= 1'b0;
      step_q <= '0;
    end else begin
      finish_q <= dividing_q && (step_q == StepW'(PassW - 1));
      if (dividing_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepW'(PassW - 1)) begin
          dividing_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      dividend_q  <= mapping.passes;
      remainder_q <= '0;
    end else if (dividing_q) begin
      dividend_q <= dividend_q << 1;
      if (remainder_shifted >= (PassW + 1)'(divisor_q)) begin
        remainder_q <= remainder_shifted - (PassW + 1)'(divisor_q);
      end else begin
        remainder_q <= remainder_shifted;
      end
    end
  end

  // Report when the division ends, well after the pipeline
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      fail_psum_route <= 1'b0;
      fail_spill_region <= 1'b0;
    end else if (clear || start) begin
      done_q <= 1'b0;
      fail_psum_route <= 1'b0;
      fail_spill_region <= 1'b0;
    end else begin
      done_q <= finish_q;
      if (finish_q) begin
        fail_psum_route   <= psum_route_bad_q || (remainder_q != '0);
        fail_spill_region <= spill_region_bad_q;
      end
    end
  end

  assign done = done_q;

endmodule
