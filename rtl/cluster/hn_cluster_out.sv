// Cluster psum output stage

module hn_cluster_out
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        flush,
    // Layer handover
    input  logic                                                        cfg_offer,
    output logic                                                        cfg_take,
    input  logic                                                        cfg_slot,
    output logic                                                        layer_done,
    input  hn_layer_common_t [                1:0]                      slot_common,
    input  hn_pe_ids_t       [                1:0][PES_PER_CLUSTER-1:0] slot_ids,
    // Chain-end PE links
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_valid,
    output logic             [PES_PER_CLUSTER-1:0]                      pe_ready,
    input  hn_pe_psum_t      [PES_PER_CLUSTER-1:0]                      pe_psum,
    // Psum inputs added at the output
    input  logic                                                        chain_in_valid,
    output logic                                                        chain_in_ready,
    input  hn_psum_pair_t                                               chain_in,
    input  logic                                                        reload_valid,
    output logic                                                        reload_ready,
    input  hn_psum_pair_t                                               reload,
    // Destinations
    output logic                                                        post_valid,
    input  logic                                                        post_ready,
    output hn_psum_pair_t                                               post,
    output logic                                                        chain_out_valid,
    input  logic                                                        chain_out_ready,
    output hn_psum_pair_t                                               chain_out,
    output logic                                                        spill_valid,
    input  logic                                                        spill_ready,
    output hn_psum_pair_t                                               spill,
    output logic                                                        busy
);

  localparam int DestW = 2;

  typedef enum logic {
    OUT_WAIT,
    OUT_RUN
  } out_state_e;

  // Pair in the output pipeline with its destination
  typedef struct packed {
    logic [DestW-1:0] dest;
    logic add_chain;
    logic add_reload;
    hn_psum_pair_t pair;
  } out_entry_t;

  out_state_e state_q;
  logic [PE_INDEX_W-1:0] sel_q;
  logic [PAIR_W-1:0] pair_q;
  logic [FMAP_W-1:0] fmap_q;
  logic [COUNT_W-1:0] pixel_q;
  logic [COUNT_W-1:0] pass_q;
  logic [COUNT_W-1:0] channel_pass_q;
  logic [15:0] ch_offset_q;
  logic [15:0] row_offset_q;
  logic [15:0] col_offset_q;
  logic [15:0] fmap_row_q;

  // The output stage reads only its own fields of the layer
  /* verilator lint_off UNUSEDSIGNAL */
  hn_layer_common_t common;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_pe_ids_t [PES_PER_CLUSTER-1:0] ids;
  logic [PES_PER_CLUSTER-1:0] chain_ends;
  logic [PES_PER_CLUSTER-1:0] next_chain_ends;
  logic [PES_PER_CLUSTER-1:0] later_chain_ends;
  logic [PE_INDEX_W-1:0] first_chain_end;
  logic [PE_INDEX_W-1:0] next_first_chain_end;
  logic [PE_INDEX_W-1:0] later_chain_end;
  logic sel_last;
  logic pair_last;
  logic fmap_last;
  logic pixel_last;
  logic pass_last;
  logic channel_pass_last;
  logic layer_last;
  logic layer_idle;
  logic take;
  logic stage_valid_q;
  out_entry_t stage_q;
  logic stage_free;
  logic stage_advance;
  logic skid_in_ready;
  logic skid_out_valid;
  logic skid_out_ready;
  out_entry_t skid_in;
  out_entry_t skid_out;

  // Lowest set index of a mask
  function automatic logic [PE_INDEX_W-1:0] lowest(logic [PES_PER_CLUSTER-1:0] mask);
    logic [PE_INDEX_W-1:0] index;
    index = '0;
    for (int bit_index = PES_PER_CLUSTER - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) index = PE_INDEX_W'(bit_index);
    end
    return index;
  endfunction

  // Read the layer of the current slot, and the next one for the start
  assign common = slot_common[cfg_slot];
  assign ids = slot_ids[cfg_slot];

  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_chain_end
    assign chain_ends[pe] = ids[pe].enabled & ids[pe].chain_end;
    assign next_chain_ends[pe] = slot_ids[~cfg_slot][pe].enabled & slot_ids[~cfg_slot][pe].chain_end;
    if (pe == 0) begin : g_first
      assign later_chain_ends[pe] = 1'b0;
    end else begin : g_later
      assign later_chain_ends[pe] = chain_ends[pe] & (PE_INDEX_W'(pe) > sel_q);
    end
  end

  assign first_chain_end = lowest(chain_ends);
  assign next_first_chain_end = lowest(next_chain_ends);
  assign later_chain_end = lowest(later_chain_ends);
  assign sel_last = (later_chain_ends == '0);
  assign pair_last = (pair_q == common.pairs - 1'b1);
  assign fmap_last = (fmap_q == common.fmap_last);
  assign pixel_last = (pixel_q == common.outputs - 1'b1);
  assign pass_last = (pass_q == common.passes - 1'b1);
  assign channel_pass_last = (channel_pass_q == common.channel_passes - 1'b1);
  assign layer_last = pair_last & fmap_last & sel_last & pixel_last & pass_last;
  assign layer_idle = (chain_ends == '0) | (common.outputs == '0) | (common.passes == '0);

  // Take pairs in pixel order, chain ends ascending, fmaps ascending, pairs ascending
  assign cfg_take = (state_q == OUT_WAIT) & cfg_offer;
  assign take = (state_q == OUT_RUN) & ~layer_idle & stage_free & pe_valid[sel_q];
  assign layer_done = (state_q == OUT_RUN) & (layer_idle | (take & layer_last));

  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_ready
    assign pe_ready[pe] = (state_q == OUT_RUN) & ~layer_idle & stage_free & (sel_q == PE_INDEX_W'(pe));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OUT_WAIT;
    end else if (flush) begin
      state_q <= OUT_WAIT;
    end else if (cfg_take) begin
      state_q <= OUT_RUN;
    end else if (layer_done) begin
      state_q <= OUT_WAIT;
    end
  end

  // Step the pair, fmap and chain end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= '0;
      pair_q <= '0;
      fmap_q <= '0;
      fmap_row_q <= '0;
    end else if (flush) begin
      sel_q <= '0;
      pair_q <= '0;
      fmap_q <= '0;
      fmap_row_q <= '0;
    end else if (cfg_take) begin
      sel_q <= next_first_chain_end;
      pair_q <= '0;
      fmap_q <= '0;
      fmap_row_q <= '0;
    end else if (take) begin
      if (!pair_last) begin
        pair_q <= pair_q + 1'b1;
      end else begin
        pair_q <= '0;
        if (!fmap_last) begin
          fmap_q <= fmap_q + 1'b1;
          fmap_row_q <= fmap_row_q + common.fmap_out_row_step;
        end else begin
          fmap_q <= '0;
          fmap_row_q <= '0;
          sel_q <= sel_last ? first_chain_end : later_chain_end;
        end
      end
    end
  end

  // Step the pixel and the pass, splitting the pass into output and channel passes
  logic pixel_step;
  assign pixel_step = take & pair_last & fmap_last & sel_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_q <= '0;
      pass_q <= '0;
      channel_pass_q <= '0;
      ch_offset_q <= '0;
      row_offset_q <= '0;
      col_offset_q <= '0;
    end else if (flush || cfg_take) begin
      pixel_q <= '0;
      pass_q <= '0;
      channel_pass_q <= '0;
      ch_offset_q <= '0;
      row_offset_q <= '0;
      col_offset_q <= '0;
    end else if (pixel_step) begin
      if (!pixel_last) begin
        pixel_q <= pixel_q + 1'b1;
      end else begin
        pixel_q <= '0;
        pass_q  <= pass_q + 1'b1;
        if (!channel_pass_last) begin
          channel_pass_q <= channel_pass_q + 1'b1;
        end else begin
          channel_pass_q <= '0;
          ch_offset_q <= ch_offset_q + common.out_ch_pass_step;
          row_offset_q <= row_offset_q + common.out_row_pass_step;
          col_offset_q <= col_offset_q + common.out_col_pass_step;
        end
      end
    end
  end

  // Tag the pair with its output coordinates
  hn_psum_pair_t tagged_pair;
  hn_pe_psum_t selected;
  logic [DestW-1:0] pass_dest;

  assign selected = pe_psum[sel_q];

  always_comb begin
    tagged_pair = '0;
    tagged_pair.layer_parity = common.layer_parity;
    tagged_pair.end_marker = layer_last;
    tagged_pair.lane_valid = selected.lane_valid;
    tagged_pair.channel = ids[sel_q].out_ch + OUT_CH_W'(ch_offset_q) + OUT_CH_W'({pair_q, 1'b0});
    tagged_pair.row = ids[sel_q].out_row + OUT_ROW_W'(row_offset_q) + OUT_ROW_W'(fmap_row_q);
    tagged_pair.col = ids[sel_q].out_col + OUT_COL_W'(col_offset_q) + OUT_COL_W'(pixel_q);
    for (int lane = 0; lane < 2; lane++) begin
      tagged_pair.value[lane] = PSUM_W'($signed(selected.value[lane]));
    end
  end

  // A spilling cluster sends its last channel pass to its own lanes
  always_comb begin
    pass_dest = common.dest[DestW-1:0];
    if (common.dest == PSUM_DEST_SPILL && channel_pass_last) begin
      pass_dest = PSUM_DEST_POST[DestW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (flush) begin
      stage_valid_q <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      stage_q.dest <= pass_dest;
      stage_q.add_chain <= common.chain_in;
      stage_q.add_reload <= common.reload_in & (channel_pass_q != '0);
      stage_q.pair <= tagged_pair;
    end
  end

  // Register the chained and reloaded pairs at the cluster boundary
  logic chain_head_valid;
  logic chain_head_ready;
  hn_psum_pair_t chain_head;
  logic reload_head_valid;
  logic reload_head_ready;
  hn_psum_pair_t reload_head;

  hn_skid #(
      .WIDTH($bits(hn_psum_pair_t))
  ) u_chain_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (chain_in_valid),
      .in_ready (chain_in_ready),
      .in_data  (chain_in),
      .out_valid(chain_head_valid),
      .out_ready(chain_head_ready),
      .out_data (chain_head)
  );

  hn_skid #(
      .WIDTH($bits(hn_psum_pair_t))
  ) u_reload_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (reload_valid),
      .in_ready (reload_ready),
      .in_data  (reload),
      .out_valid(reload_head_valid),
      .out_ready(reload_head_ready),
      .out_data (reload_head)
  );

  // Add the chained pair, then the reloaded pair a cycle later. The pairs arrive in the local
  // pair order and are both taken in the first cycle; one cycle for the three-input add missed the
  // clock.
  logic chain_ok;
  logic reload_ok;
  logic sum_valid_q;
  out_entry_t sum_q;
  logic [1:0][PSUM_W-1:0] sum_reload_q;
  logic sum_free;
  logic sum_advance;
  out_entry_t sum_in;

  assign chain_ok = ~stage_q.add_chain | chain_head_valid;
  assign reload_ok = ~stage_q.add_reload | reload_head_valid;
  assign stage_advance = stage_valid_q & sum_free & chain_ok & reload_ok;
  assign stage_free = ~stage_valid_q | stage_advance;
  assign chain_head_ready = stage_advance & stage_q.add_chain;
  assign reload_head_ready = stage_advance & stage_q.add_reload;

  always_comb begin
    sum_in = stage_q;
    for (int lane = 0; lane < 2; lane++) begin
      sum_in.pair.value[lane] = stage_q.pair.value[lane]
          + (stage_q.add_chain ? chain_head.value[lane] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else if (flush) begin
      sum_valid_q <= 1'b0;
    end else if (sum_free) begin
      sum_valid_q <= stage_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      sum_q <= sum_in;
      for (int lane = 0; lane < 2; lane++) begin
        sum_reload_q[lane] <= stage_q.add_reload ? reload_head.value[lane] : '0;
      end
    end
  end

  assign sum_advance = sum_valid_q & skid_in_ready;
  assign sum_free = ~sum_valid_q | sum_advance;

  always_comb begin
    skid_in = sum_q;
    for (int lane = 0; lane < 2; lane++) begin
      skid_in.pair.value[lane] = sum_q.pair.value[lane] + sum_reload_q[lane];
    end
  end

  hn_skid #(
      .WIDTH($bits(out_entry_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (sum_advance),
      .in_ready (skid_in_ready),
      .in_data  (skid_in),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out)
  );

  // Send each pair to the destination of its own layer and pass
  assign post_valid = skid_out_valid & (skid_out.dest == PSUM_DEST_POST[DestW-1:0]);
  assign chain_out_valid = skid_out_valid & (skid_out.dest == PSUM_DEST_CHAIN[DestW-1:0]);
  assign spill_valid = skid_out_valid & (skid_out.dest == PSUM_DEST_SPILL[DestW-1:0]);
  assign post = skid_out.pair;
  assign chain_out = skid_out.pair;
  assign spill = skid_out.pair;

  always_comb begin
    case (skid_out.dest)
      PSUM_DEST_POST[DestW-1:0]: skid_out_ready = post_ready;
      PSUM_DEST_CHAIN[DestW-1:0]: skid_out_ready = chain_out_ready;
      PSUM_DEST_SPILL[DestW-1:0]: skid_out_ready = spill_ready;
      default: skid_out_ready = 1'b1;
    endcase
  end

  // The PE end marker and the added pair tags are checked by the bound checker
  logic unused_tags;
  assign unused_tags = ^{selected.layer_parity, selected.end_marker, chain_head.layer_parity,
                         chain_head.end_marker, chain_head.lane_valid, chain_head.row, chain_head.col,
                         chain_head.channel, reload_head.layer_parity, reload_head.end_marker,
                         reload_head.lane_valid, reload_head.row, reload_head.col, reload_head.channel,
                         skid_out.add_chain, skid_out.add_reload};

  assign busy = (state_q == OUT_RUN) | stage_valid_q | sum_valid_q | skid_out_valid | chain_head_valid
      | reload_head_valid;

endmodule
