// Pooling window, gather table and shared output word rules

module hn_cmd_pool_check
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
    output logic fail_pool_window,
    output logic fail_gather,
    output logic fail_shared_words
);

  localparam int Clusters = MESH_DIM * MESH_DIM;
  localparam int ClusterW = $clog2(Clusters + 1);
  localparam int DimW = (MESH_DIM > 1) ? $clog2(MESH_DIM) : 1;
  localparam int Pes = PES_PER_CLUSTER;
  localparam int Fmaps = 4;
  localparam int FmapW = 2;
  localparam int ValueW = 16;
  localparam int RowW = ValueW + 2;
  localparam int BlockChannels = 2 * CHANNELS_PER_WORD;
  localparam int Groups = BlockChannels / CHANNELS_PER_WORD;
  localparam int EntryWordsW = $clog2(Pes * Groups + 1);
  localparam int ClusterWordsW = $clog2(Fmaps * Pes * Groups + 1);
  localparam int ExtentW = 2 * ValueW + 3;
  localparam int LimitW = ExtentW + 1;
  localparam int NibbleW = 4;
  localparam int Nibbles = ValueW / NibbleW;
  localparam int NibbleProductW = ValueW + NibbleW;
  localparam int ProductW = 2 * ValueW;
  localparam int HalfW = ValueW + 1;
  localparam int HighW = LimitW - ValueW;
  localparam int LimitStages = 6;
  localparam int GatherWords = 8;
  localparam int Quads = Pes / 4;

  // Per-step stages: placement, terms, products, identifiers, fmap rows, comparisons
  localparam int Stages = 6;
  localparam int StagePlace = 0;
  localparam int StageTerms = 1;
  localparam int StageProducts = 2;
  localparam int StageIds = 3;
  localparam int StageRows = 4;
  localparam int StageCompare = 5;

  // One step of the walk: fmap fa of each PE against fmap fb of each PE
  typedef struct packed {
    logic [FmapW-1:0] fmap_a;
    logic [FmapW-1:0] fmap_b;
    logic cluster_end;
    logic walk_end;
  } pool_step_t;

  // Entry of one PE and fmap, gathered over the steps of a cluster
  typedef struct packed {
    logic kept;
    logic column_bad;
    logic [BlockChannels-1:0] lanes;
    logic [Groups-1:0] groups;
  } pool_entry_t;

  // Layer constants
  logic pooled_q;
  logic [FmapW-1:0] fmap_last_q;
  logic [ValueW-1:0] fmap_step_q;
  logic [BlockChannels-1:0] produced_mask_q;
  logic [ValueW:0] kept_rows_q;
  logic [ValueW:0] kept_cols_q;
  logic outputs_odd_q;
  logic [ValueW:0] last_start_q;
  logic steps_bad_q;
  logic [ValueW-1:0] channel_passes_q;
  logic [ValueW-1:0] later_passes_q;
  logic [ValueW-1:0] outputs_less_one_q;
  logic [ValueW-1:0] row_pass_step_q;
  logic [ValueW-1:0] col_pass_step_q;
  logic [ValueW-1:0] out_height_q;
  logic [ValueW-1:0] out_width_q;

  logic depthwise;
  logic [3:0] groups;
  logic [7:0] produced;
  logic [ValueW-1:0] channel_passes;
  logic several_passes;

  assign depthwise = (layer.kind == LAYER_DEPTHWISE);
  assign groups = 4'd1 << mapping.group_log2[1:0];
  assign produced = depthwise ? 8'(mapping.channels_per_flit[3:0] * groups) : mapping.filters;
  assign channel_passes = (mapping.channel_passes == '0) ? ValueW'(1) : mapping.channel_passes;
  assign several_passes = (mapping.passes > channel_passes);

  always_ff @(posedge clk) begin
    if (start) begin
      pooled_q <= (layer.pool_mode != POOL_NONE);
      case (mapping.fmaps)
        8'd2: fmap_last_q <= 2'd1;
        8'd4: fmap_last_q <= 2'd3;
        default: fmap_last_q <= 2'd0;
      endcase
      fmap_step_q <= mapping.fmap_out_row_step;
      produced_mask_q <= (produced >= 8'(BlockChannels)) ? '1 :
          BlockChannels'((32'(1) << produced) - 1);
      kept_rows_q <= (ValueW + 1)'(layer.out_height) & ~(ValueW + 1)'(1);
      kept_cols_q <= (ValueW + 1)'(layer.out_width) & ~(ValueW + 1)'(1);
      outputs_odd_q <= mapping.outputs_per_pass[0];
      last_start_q <= (ValueW + 1)'(layer.out_width) - (ValueW + 1)'(mapping.outputs_per_pass);
      steps_bad_q <= several_passes &&
          (mapping.out_row_pass_step[0] || mapping.out_col_pass_step[0]);
      channel_passes_q <= channel_passes;
      later_passes_q <= several_passes ? (mapping.passes - channel_passes) : '0;
      outputs_less_one_q <= mapping.outputs_per_pass - 1'b1;
      row_pass_step_q <= mapping.out_row_pass_step;
      col_pass_step_q <= mapping.out_col_pass_step;
      out_height_q <= layer.out_height;
      out_width_q <= layer.out_width;
    end
  end

  // Work out the limits of the scaled last row and column while the walk runs: the tile less the
  // shift of the last output pass, and for columns also the pixels after the first. Each product
  // is taken as four nibble products and summed a cycle later, and each difference takes its low
  // half and borrow a cycle before its high half. The limits are ready long before the walk ends.
  // The extents at the end of the walk take their own copy of the channel passes, a cycle after
  // the start, because synthesis joins registers that always hold the same value and the limits
  // would then share their operand with the extents.
  typedef logic [Nibbles-1:0][NibbleProductW-1:0] nibbles_t;

  function automatic nibbles_t nibble_products(logic [ValueW-1:0] left, logic [ValueW-1:0] right);
    nibbles_t products;
    for (int part = 0; part < Nibbles; part++) begin
      products[part] = NibbleProductW'(left) * NibbleProductW'(right[NibbleW*part+:NibbleW]);
    end
    return products;
  endfunction

  function automatic logic [ProductW-1:0] nibble_sum(nibbles_t products);
    logic [ProductW-1:0] sum;
    sum = '0;
    for (int part = 0; part < Nibbles; part++) begin
      sum += ProductW'(products[part]) << (NibbleW * part);
    end
    return sum;
  endfunction

  // Low half of a difference, with the borrow in its top bit
  function automatic logic [HalfW-1:0] low_difference(logic [ValueW-1:0] left,
                                                      logic [ValueW-1:0] right);
    return HalfW'(left) - HalfW'(right);
  endfunction

  // High half of a difference less the borrow of the low half, joined to that low half
  function automatic logic [LimitW-1:0] join_difference(
      logic [HighW-1:0] left, logic [HighW-1:0] right, logic [HalfW-1:0] low);
    logic [HighW-1:0] high;
    high = left - right - HighW'(low[ValueW]);
    return {high, low[ValueW-1:0]};
  endfunction

  logic [LimitStages-1:0] limits_q;
  logic [ValueW-1:0] extent_passes_q;
  nibbles_t row_shift_nibbles_q;
  nibbles_t col_shift_nibbles_q;
  nibbles_t tile_rows_nibbles_q;
  nibbles_t tile_cols_nibbles_q;
  nibbles_t col_pixels_nibbles_q;
  logic [ProductW-1:0] row_shift_q;
  logic [ProductW-1:0] col_shift_q;
  logic [ProductW-1:0] tile_rows_q;
  logic [ProductW-1:0] tile_cols_q;
  logic [ProductW-1:0] col_pixels_q;
  logic [HalfW-1:0] row_limit_low_q;
  logic [HalfW-1:0] col_room_low_q;
  logic [HalfW-1:0] col_limit_low_q;
  logic signed [LimitW-1:0] row_limit_q;
  logic signed [LimitW-1:0] col_room_q;
  logic signed [LimitW-1:0] col_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limits_q <= '0;
    end else if (clear) begin
      limits_q <= '0;
    end else begin
      limits_q <= {limits_q[LimitStages-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (limits_q[0]) begin
      extent_passes_q      <= channel_passes_q;
      row_shift_nibbles_q  <= nibble_products(later_passes_q, row_pass_step_q);
      col_shift_nibbles_q  <= nibble_products(later_passes_q, col_pass_step_q);
      tile_rows_nibbles_q  <= nibble_products(channel_passes_q, out_height_q);
      tile_cols_nibbles_q  <= nibble_products(channel_passes_q, out_width_q);
      col_pixels_nibbles_q <= nibble_products(channel_passes_q, outputs_less_one_q);
    end
    if (limits_q[1]) begin
      row_shift_q  <= nibble_sum(row_shift_nibbles_q);
      col_shift_q  <= nibble_sum(col_shift_nibbles_q);
      tile_rows_q  <= nibble_sum(tile_rows_nibbles_q);
      tile_cols_q  <= nibble_sum(tile_cols_nibbles_q);
      col_pixels_q <= nibble_sum(col_pixels_nibbles_q);
    end
    if (limits_q[2]) begin
      row_limit_low_q <= low_difference(tile_rows_q[ValueW-1:0], row_shift_q[ValueW-1:0]);
      col_room_low_q  <= low_difference(tile_cols_q[ValueW-1:0], col_shift_q[ValueW-1:0]);
    end
    if (limits_q[3]) begin
      row_limit_q <= join_difference(
          HighW'(tile_rows_q[ProductW-1:ValueW]),
          HighW'(row_shift_q[ProductW-1:ValueW]),
          row_limit_low_q
      );
      col_room_q <= join_difference(
          HighW'(tile_cols_q[ProductW-1:ValueW]),
          HighW'(col_shift_q[ProductW-1:ValueW]),
          col_room_low_q
      );
    end
    if (limits_q[4]) begin
      col_limit_low_q <= low_difference(col_room_q[ValueW-1:0], col_pixels_q[ValueW-1:0]);
    end
    if (limits_q[5]) begin
      col_limit_q <= join_difference(col_room_q[LimitW-1:ValueW],
                                     HighW'(col_pixels_q[ProductW-1:ValueW]), col_limit_low_q);
    end
  end

  // Walk every cluster, and in each cluster every pair of fmaps
  logic walking;
  logic [ClusterW-1:0] cluster_q;
  logic cluster_last;
  logic [FmapW-1:0] fmap_a_q;
  logic [FmapW-1:0] fmap_b_q;
  logic cluster_end;
  logic walk_end;

  assign cluster_end = (fmap_a_q == fmap_last_q) && (fmap_b_q == fmap_last_q);
  assign walk_end = cluster_end && cluster_last;

  hn_cmd_cluster_walk #(
      .COUNT  (Clusters),
      .INDEX_W(ClusterW)
  ) u_walk (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start),
      .advance(cluster_end),
      .walking(walking),
      .index  (cluster_q),
      .last   (cluster_last)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmap_a_q <= '0;
      fmap_b_q <= '0;
    end else if (clear || !walking) begin
      fmap_a_q <= '0;
      fmap_b_q <= '0;
    end else if (fmap_b_q != fmap_last_q) begin
      fmap_b_q <= fmap_b_q + 1'b1;
    end else begin
      fmap_b_q <= '0;
      fmap_a_q <= (fmap_a_q != fmap_last_q) ? (fmap_a_q + 1'b1) : '0;
    end
  end

  // Stage valids and step markers
  logic [Stages-1:0] valid_q;
  pool_step_t [Stages-1:0] step_q;
  pool_step_t walk_step;

  assign walk_step = '{
          fmap_a: fmap_a_q,
          fmap_b: fmap_b_q,
          cluster_end: cluster_end,
          walk_end: walk_end
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], walking};
    end
  end

  always_ff @(posedge clk) begin
    step_q <= {step_q[Stages-2:0], walk_step};
  end

  // Pick the cluster's placement
  logic [$clog2(MAX_CLUSTERS)-1:0] cluster_index;
  logic [7:0] lrow_q;
  logic [7:0] lcol_q;
  logic cluster_used_q;

  assign cluster_index = $clog2(
      MAX_CLUSTERS
  )'((32'(cluster_q >> DimW) << $clog2(
      MAX_MESH_DIM
  )) | 32'(cluster_q & ClusterW'(MESH_DIM - 1)));

  always_ff @(posedge clk) begin
    if (walking) begin
      lrow_q <= placements[cluster_index].lrow;
      lcol_q <= placements[cluster_index].lcol;
      cluster_used_q <= mapping.cluster_enable[cluster_index] &&
          ((placements[cluster_index].dest == PSUM_DEST_POST) ||
           (placements[cluster_index].dest == PSUM_DEST_SPILL));
    end
  end

  // Output identifiers of every chain-end PE, and the row offsets of both fmaps
  logic [Pes-1:0] active_ids_q;
  logic [Pes-1:0][ValueW-1:0] channel_q;
  logic [Pes-1:0][ValueW-1:0] row_q;
  logic [Pes-1:0][ValueW-1:0] col_q;
  logic [RowW-1:0] offset_a_q;
  logic [RowW-1:0] offset_b_q;
  logic [RowW-1:0] offset_ids_a_q;
  logic [RowW-1:0] offset_ids_b_q;

  hn_cmd_end_ids u_end_ids (
      .clk            (clk),
      .terms_enable   (valid_q[StagePlace]),
      .products_enable(valid_q[StageTerms]),
      .ids_enable     (valid_q[StageProducts]),
      .lrow           (lrow_q),
      .lcol           (lcol_q),
      .used           (cluster_used_q),
      .mapping        (mapping),
      .active         (active_ids_q),
      .channel        (channel_q),
      .row            (row_q),
      .col            (col_q)
  );

  function automatic logic [RowW-1:0] fmap_offset(logic [FmapW-1:0] fmap, logic [ValueW-1:0] step);
    return (fmap[0] ? RowW'(step) : '0) + (fmap[1] ? (RowW'(step) << 1) : '0);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[StageTerms]) begin
      offset_a_q <= fmap_offset(step_q[StageTerms].fmap_a, fmap_step_q);
      offset_b_q <= fmap_offset(step_q[StageTerms].fmap_b, fmap_step_q);
    end
    if (valid_q[StageProducts]) begin
      offset_ids_a_q <= offset_a_q;
      offset_ids_b_q <= offset_b_q;
    end
  end

  // Add the fmap rows, and keep the lanes below out_channels
  logic [Pes-1:0] active_rows_q;
  logic [Pes-1:0][RowW-1:0] row_a_q;
  logic [Pes-1:0][RowW-1:0] row_b_q;
  logic [Pes-1:0][ValueW-1:0] col_rows_q;
  logic [Pes-1:0][ValueW-5:0] block_q;
  logic [Pes-1:0][BlockChannels-1:0] lanes_q;

  always_ff @(posedge clk) begin
    if (valid_q[StageIds]) begin
      for (int pe = 0; pe < Pes; pe++) begin
        logic [ValueW:0] below;
        logic [BlockChannels-1:0] below_mask;
        below = (ValueW + 1)'(layer.out_channels) - (ValueW + 1)'({channel_q[pe][ValueW-1:4], 4'd0});
        if (below[ValueW]) begin
          below_mask = '0;
        end else if (below >= (ValueW + 1)'(BlockChannels)) begin
          below_mask = '1;
        end else begin
          below_mask = BlockChannels'((32'(1) << below[4:0]) - 1);
        end
        row_a_q[pe] <= RowW'(row_q[pe]) + offset_ids_a_q;
        row_b_q[pe] <= RowW'(row_q[pe]) + offset_ids_b_q;
        col_rows_q[pe] <= col_q[pe];
        block_q[pe] <= channel_q[pe][ValueW-1:4];
        lanes_q[pe] <= (produced_mask_q << channel_q[pe][3:0]) & below_mask;
      end
      active_rows_q <= active_ids_q;
    end
  end

  // Compare fmap fa of each PE with fmap fb of each other PE of the cluster. A pooled word
  // covers two rows, a word without pooling one.
  logic [Pes-1:0][BlockChannels-1:0] partner_q;
  logic [Pes-1:0][Groups-1:0] earlier_q;
  logic [Pes-1:0][Groups-1:0] shared_q;
  logic [RowW-1:0] word_rows;

  assign word_rows = pooled_q ? ~RowW'(1) : '1;
  pool_entry_t [Pes-1:0] entry_q;
  logic [Quads-1:0][RowW-1:0] row_most_q;
  logic [Quads-1:0][ValueW-1:0] col_most_q;
  logic any_active_q;

  // Largest of five values: every pair is compared at once, and the first of the largest is
  // taken, so that no compare waits for another
  function automatic logic [RowW-1:0] row_largest(logic [Quads:0][RowW-1:0] values);
    logic [RowW-1:0] largest;
    largest = '0;
    for (int index = 0; index <= Quads; index++) begin
      logic first;
      first = 1'b1;
      for (int other = 0; other <= Quads; other++) begin
        if (other < index) begin
          first &= (values[index] > values[other]);
        end else if (other > index) begin
          first &= (values[index] >= values[other]);
        end
      end
      largest |= first ? values[index] : '0;
    end
    return largest;
  endfunction

  function automatic logic [ValueW-1:0] col_largest(logic [Quads:0][ValueW-1:0] values);
    logic [ValueW-1:0] largest;
    largest = '0;
    for (int index = 0; index <= Quads; index++) begin
      logic first;
      first = 1'b1;
      for (int other = 0; other <= Quads; other++) begin
        if (other < index) begin
          first &= (values[index] > values[other]);
        end else if (other > index) begin
          first &= (values[index] >= values[other]);
        end
      end
      largest |= first ? values[index] : '0;
    end
    return largest;
  endfunction

  function automatic logic [Groups-1:0] groups_of(logic [BlockChannels-1:0] lanes);
    logic [Groups-1:0] result;
    for (int group = 0; group < Groups; group++) begin
      result[group] = (lanes[group*CHANNELS_PER_WORD+:CHANNELS_PER_WORD] != '0);
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[StageRows]) begin
      logic [Pes-1:0][  RowW-1:0] rows;
      logic [Pes-1:0][ValueW-1:0] cols;
      for (int pe = 0; pe < Pes; pe++) begin
        logic [BlockChannels-1:0] partner;
        logic [Groups-1:0] earlier;
        logic [Groups-1:0] shared;
        logic kept;
        partner = '0;
        earlier = '0;
        shared  = '0;
        for (int other = 0; other < Pes; other++) begin
          logic same_place;
          logic ahead;
          same_place = active_rows_q[other] && (col_rows_q[other] == col_rows_q[pe]) &&
              (block_q[other] == block_q[pe]);
          ahead = (step_q[StageRows].fmap_b < step_q[StageRows].fmap_a) ||
              ((step_q[StageRows].fmap_b == step_q[StageRows].fmap_a) && (other < pe));
          if (same_place && (row_b_q[other] == (row_a_q[pe] ^ RowW'(1)))) begin
            partner |= lanes_q[other];
          end
          if (same_place && ((row_b_q[other] & word_rows) == (row_a_q[pe] & word_rows))) begin
            if (ahead) begin
              earlier |= groups_of(lanes_q[other]);
            end
            if ((other != pe) || (step_q[StageRows].fmap_b != step_q[StageRows].fmap_a)) begin
              shared |= groups_of(lanes_q[other]);
            end
          end
        end
        kept = !pooled_q ||
            ((row_a_q[pe] < RowW'(kept_rows_q)) && ((ValueW + 1)'(col_rows_q[pe]) < kept_cols_q));
        partner_q[pe] <= partner;
        earlier_q[pe] <= earlier;
        shared_q[pe] <= shared;
        entry_q[pe].kept <= active_rows_q[pe] && kept;
        entry_q[pe].column_bad <= active_rows_q[pe] && (col_rows_q[pe][0] ||
            (outputs_odd_q && ((ValueW + 1)'(col_rows_q[pe]) != last_start_q)));
        entry_q[pe].lanes <= lanes_q[pe];
        entry_q[pe].groups <= groups_of(lanes_q[pe]);
        rows[pe] = active_rows_q[pe] ? row_a_q[pe] : '0;
        cols[pe] = active_rows_q[pe] ? col_rows_q[pe] : '0;
      end

      // Take the largest row and column of each group of four PEs
      for (int quad = 0; quad < Quads; quad++) begin
        row_most_q[quad] <= row_largest({rows[4*quad+:4], RowW'(0)});
        col_most_q[quad] <= col_largest({cols[4*quad+:4], ValueW'(0)});
      end
      any_active_q <= (active_rows_q != '0);
    end
  end

  // Gather the comparisons of each entry over the steps of the cluster
  pool_entry_t [Fmaps-1:0][Pes-1:0] entries_q;
  logic [Fmaps-1:0][Pes-1:0][BlockChannels-1:0] partners_q;
  logic [Fmaps-1:0][Pes-1:0][Groups-1:0] earliers_q;
  logic [Fmaps-1:0][Pes-1:0][Groups-1:0] shareds_q;
  logic gathered_q;
  logic gathered_end_q;
  pool_step_t gather_step;

  assign gather_step = step_q[StageCompare];

  always_ff @(posedge clk) begin
    if (valid_q[StageCompare]) begin
      if (gather_step.fmap_b == '0) begin
        entries_q[gather_step.fmap_a]  <= entry_q;
        partners_q[gather_step.fmap_a] <= partner_q;
        earliers_q[gather_step.fmap_a] <= earlier_q;
        shareds_q[gather_step.fmap_a]  <= shared_q;
      end else begin
        for (int pe = 0; pe < Pes; pe++) begin
          partners_q[gather_step.fmap_a][pe] <= partners_q[gather_step.fmap_a][pe] | partner_q[pe];
          earliers_q[gather_step.fmap_a][pe] <= earliers_q[gather_step.fmap_a][pe] | earlier_q[pe];
          shareds_q[gather_step.fmap_a][pe]  <= shareds_q[gather_step.fmap_a][pe] | shared_q[pe];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gathered_q <= 1'b0;
      gathered_end_q <= 1'b0;
    end else if (clear) begin
      gathered_q <= 1'b0;
      gathered_end_q <= 1'b0;
    end else begin
      gathered_q <= valid_q[StageCompare] && gather_step.cluster_end;
      gathered_end_q <= valid_q[StageCompare] && gather_step.walk_end;
    end
  end

  // Keep the highest row and column of any chain-end PE, over every cluster and fmap
  logic [RowW-1:0] row_highest_q;
  logic [ValueW-1:0] col_highest_q;
  logic any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_highest_q <= '0;
      col_highest_q <= '0;
      any_q <= 1'b0;
    end else if (start) begin
      row_highest_q <= '0;
      col_highest_q <= '0;
      any_q <= 1'b0;
    end else if (valid_q[StageCompare] && (gather_step.fmap_b == '0) && any_active_q) begin
      any_q <= 1'b1;
      row_highest_q <= row_largest({row_most_q, row_highest_q});
      col_highest_q <= col_largest({col_most_q, col_highest_q});
    end
  end

  // Judge each fmap's entries once the cluster is gathered. Without pooling only the words
  // that two producers share are counted, because a word of one producer closes before its next.
  logic [Fmaps-1:0] fmap_window_bad_q;
  logic [Fmaps-1:0][EntryWordsW-1:0] fmap_words_q;
  logic judged_q;

  // Count the words as a tree of pair sums, so that the adds do not form one chain
  localparam int CountBits = Pes * Groups;
  localparam int CountLevels = $clog2(CountBits);

  function automatic logic [EntryWordsW-1:0] count_words(logic [CountBits-1:0] bits);
    logic [CountBits-1:0][EntryWordsW-1:0] sums;
    for (int index = 0; index < CountBits; index++) begin
      sums[index] = EntryWordsW'(bits[index]);
    end
    for (int level = 0; level < CountLevels; level++) begin
      for (int index = 0; index < (CountBits >> (level + 1)); index++) begin
        sums[index] = sums[2*index] + sums[2*index+1];
      end
    end
    return sums[0];
  endfunction

  always_ff @(posedge clk) begin
    if (gathered_q) begin
      for (int fmap = 0; fmap < Fmaps; fmap++) begin
        logic bad;
        logic [Pes-1:0][Groups-1:0] counted;
        bad = 1'b0;
        counted = '0;
        for (int pe = 0; pe < Pes; pe++) begin
          pool_entry_t entry;
          entry = entries_q[fmap][pe];
          if (FmapW'(fmap) <= fmap_last_q) begin
            bad |= entry.column_bad ||
                (entry.kept && ((entry.lanes & ~partners_q[fmap][pe]) != '0));
            if (entry.kept && pooled_q) begin
              counted[pe] = entry.groups & ~earliers_q[fmap][pe];
            end else if (entry.kept) begin
              counted[pe] = entry.groups & ~earliers_q[fmap][pe] & shareds_q[fmap][pe];
            end
          end
        end
        fmap_window_bad_q[fmap] <= bad;
        fmap_words_q[fmap] <= count_words(counted);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_q <= 1'b0;
    end else if (clear) begin
      judged_q <= 1'b0;
    end else begin
      judged_q <= gathered_q;
    end
  end

  // Fold the cluster verdicts
  logic window_bad_q;
  logic words_bad_q;
  logic [ClusterWordsW-1:0] cluster_words;

  always_comb begin
    cluster_words = '0;
    for (int fmap = 0; fmap < Fmaps; fmap++) begin
      cluster_words += ClusterWordsW'(fmap_words_q[fmap]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_bad_q <= 1'b0;
      words_bad_q  <= 1'b0;
    end else if (start) begin
      window_bad_q <= 1'b0;
      words_bad_q  <= 1'b0;
    end else if (judged_q) begin
      window_bad_q <= window_bad_q || (fmap_window_bad_q != '0);
      words_bad_q  <= words_bad_q || (cluster_words > ClusterWordsW'(GatherWords));
    end
  end

  // Check the last pass against the tile: scale the highest row and column by the channel
  // passes, then compare them with the limits
  logic [2:0] final_q;
  nibbles_t row_nibbles_q;
  logic [RowW-1:0] row_extent_top_q;
  nibbles_t col_nibbles_q;
  logic [ExtentW-1:0] row_extent_q;
  logic [ExtentW-1:0] col_extent_q;
  logic outside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q <= '0;
    end else if (clear) begin
      final_q <= '0;
    end else begin
      final_q <= {final_q[1:0], gathered_end_q};
    end
  end

  always_ff @(posedge clk) begin
    if (gathered_end_q) begin
      // Take the row bits above the low 16 as a product of their own
      row_nibbles_q <= nibble_products(extent_passes_q, row_highest_q[ValueW-1:0]);
      row_extent_top_q <= RowW'(extent_passes_q) * RowW'(row_highest_q[RowW-1:ValueW]);
      col_nibbles_q <= nibble_products(extent_passes_q, col_highest_q);
    end
    if (final_q[0]) begin
      row_extent_q <= ExtentW'(nibble_sum(row_nibbles_q)) + (ExtentW'(row_extent_top_q) << ValueW);
      col_extent_q <= ExtentW'(nibble_sum(col_nibbles_q));
    end
    if (final_q[1]) begin
      outside_q <= any_q && (($signed(LimitW'(row_extent_q)) >= row_limit_q) ||
                             ($signed(LimitW'(col_extent_q)) >= col_limit_q));
    end
  end

  // Report the pooled rules, or the shared words of a layer without pooling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      fail_pool_window <= 1'b0;
      fail_gather <= 1'b0;
      fail_shared_words <= 1'b0;
    end else if (clear) begin
      done <= 1'b0;
      fail_pool_window <= 1'b0;
      fail_gather <= 1'b0;
      fail_shared_words <= 1'b0;
    end else if (final_q[2]) begin
      done <= 1'b1;
      fail_pool_window <= pooled_q && (steps_bad_q || window_bad_q || outside_q);
      fail_gather <= pooled_q && words_bad_q;
      fail_shared_words <= !pooled_q && words_bad_q;
    end else begin
      done <= 1'b0;
    end
  end

endmodule
