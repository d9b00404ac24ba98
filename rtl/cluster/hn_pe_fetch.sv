// PE scratchpads, loop nest and operand read

module hn_pe_fetch
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 cfg_take,
    input  logic                 run,
    input  hn_pe_cfg_t           cfg_q,
    input  logic                 cfg_valid,
    // Only the fields that open a preload or set the read strides are read from the offered layer
    /* verilator lint_off UNUSEDSIGNAL */
    input  hn_pe_cfg_t           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Activations
    input  hn_flit_t             act_flit,
    output logic                 act_ready,
    output logic                 act_room,
    output logic                 act_pass_parity,
    input  logic                 act_take,
    // Weights
    input  hn_flit_t             weight_flit,
    output logic                 weight_ready,
    output logic                 weight_room,
    output logic                 weight_pass_parity,
    input  logic                 weight_take,
    // Next-layer weight preload
    output logic                 preload_open,
    output logic                 preload_room,
    output logic                 preload_ready,
    input  logic                 preload_take,
    // Drain queue state
    input  logic           [1:0] drain_count,
    input  logic           [1:0] bank_busy,
    output logic                 drain_push,
    output hn_pe_drain_t         drain_push_entry,
    // Issue
    output logic                 layer_last_product,
    output logic                 operand_valid,
    output hn_pe_operand_t       operand,
    output logic           [2:0] mac_lanes
);

  localparam int LaneCount = LANES_PER_PE;
  localparam int ChannelW = 3;
  localparam int FilterIndexW = FILTER_W - 1;
  localparam int DrainDepth = 2;
  localparam logic [WEIGHT_BYTE_W-1:0] HalfBase = WEIGHT_BYTE_W'(PE_WEIGHT_HALF_BYTES);
  localparam logic [WEIGHT_WORD_W-1:0] HalfWordBase = WEIGHT_WORD_W'(WEIGHT_HALF_WORDS);

  // Layer shape
  logic cfg_idle;
  logic [2:0] chan_log2;
  logic [3:0] chan_count;
  logic [1:0] fmap_log2;
  logic [2:0] window_log2;
  logic [GROUP_LOG2_W-1:0] group_last_index;
  logic [WINDOW_GROUP_W-1:0] window_last_index;
  logic [TAP_W-1:0] tap_last_index;
  logic lanes4;
  logic [ChannelW-1:0] chan_step;

  assign cfg_idle = ~cfg_q.enabled | (cfg_q.passes == '0) | (cfg_q.outputs == '0);
  assign chan_log2 = cfg_q.q8 ? 3'd3 : 3'd2;
  assign chan_count = cfg_q.q8 ? 4'd8 : 4'd4;
  assign fmap_log2 = {cfg_q.fmap_last[1], cfg_q.fmap_last[0] & ~cfg_q.fmap_last[1]};
  assign window_log2 = 3'(cfg_q.group_log2) + 3'(fmap_log2);
  assign group_last_index = GROUP_LOG2_W'((1 << cfg_q.group_log2) - 1);
  assign window_last_index = WINDOW_GROUP_W'((1 << window_log2) - 1);
  assign tap_last_index = cfg_q.taps - 1'b1;
  assign lanes4 = cfg_q.int4 & ~cfg_q.depthwise;
  assign chan_step = cfg_q.depthwise ? 3'd2 : 3'd1;

  // Window bytes between taps, wrapped to the window
  function automatic logic [ACT_BYTE_W-1:0] tap_stride(logic layer_q8,
                                                       logic [GROUP_LOG2_W-1:0] layer_group_log2,
                                                       logic [FMAP_W-1:0] layer_fmap_last);
    logic [2:0] layer_chan_log2;
    logic [1:0] layer_fmap_log2;
    logic [2:0] layer_window_log2;
    layer_chan_log2   = layer_q8 ? 3'd3 : 3'd2;
    layer_fmap_log2   = {layer_fmap_last[1], layer_fmap_last[0] & ~layer_fmap_last[1]};
    layer_window_log2 = 3'(layer_group_log2) + 3'(layer_fmap_log2);
    return ACT_BYTE_W'(5'd1 << (layer_chan_log2 + layer_window_log2));
  endfunction

  // Register the tap stride with the layer, so the operand read does not derive it each cycle
  logic [ACT_BYTE_W-1:0] tap_stride_q;

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      tap_stride_q <= tap_stride(cfg.q8, cfg.group_log2, cfg.fmap_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Weight scratchpad
  // ---------------------------------------------------------------------------

  logic [WEIGHT_WORDS-1:0][WORD_W-1:0] weight_q;
  logic [COUNT_W-1:0] fill_pass_q;
  logic [WEIGHT_WORD_W:0] fill_word_q;
  logic fill_half_q;
  logic [1:0] weight_loaded_q;
  logic fill_last_word;
  logic fill_done;
  logic [WEIGHT_WORD_W-1:0] fill_index;
  logic pass_end;

  assign weight_room = run & ~cfg_idle & (fill_pass_q < cfg_q.passes)
      & (weight_loaded_q < (cfg_q.weight_double ? 2'd2 : 2'd1));
  assign weight_ready = weight_room & (weight_flit.tag.pass_parity == fill_pass_q[0])
      & (weight_flit.tag.layer_parity == cfg_q.layer_parity);
  assign weight_pass_parity = fill_pass_q[0];
  assign fill_last_word = (fill_word_q == cfg_q.weight_flits - 1'b1);
  assign fill_done = weight_take & fill_last_word;
  assign fill_index = (cfg_q.weight_double & fill_half_q) ? HalfWordBase + WEIGHT_WORD_W'(fill_word_q)
      : WEIGHT_WORD_W'(fill_word_q);

  // Next-layer preload into the free half
  logic preload_open_q;
  logic preload_full_q;
  logic [WEIGHT_WORD_W:0] preload_word_q;
  logic preload_open_next;
  logic preload_started;
  logic preload_last_word;
  logic start_half;
  logic [WEIGHT_WORD_W-1:0] preload_index;
  logic [WEIGHT_WORDS-1:0] write_word;

  assign preload_open_next = run & ~cfg_idle & cfg_q.weight_double & cfg_valid & cfg.enabled
      & cfg.weight_double & (cfg.passes != '0) & (cfg.outputs != '0) & (cfg.weight_flits != '0);
  assign preload_room = run & preload_open_q & ~preload_full_q & (fill_pass_q == cfg_q.passes)
      & (weight_loaded_q <= 2'd1);
  assign preload_ready = preload_room & ~weight_flit.tag.pass_parity
      & (weight_flit.tag.layer_parity == cfg.layer_parity);
  assign preload_started = (preload_word_q != '0);
  assign preload_last_word = (preload_word_q == cfg.weight_flits - 1'b1);
  assign preload_index = fill_half_q ? HalfWordBase + WEIGHT_WORD_W'(preload_word_q)
      : WEIGHT_WORD_W'(preload_word_q);

  // Decode both write positions from flops, so the late takes only gate each word's enable
  for (genvar word = 0; word < WEIGHT_WORDS; word++) begin : g_write_word
    assign write_word[word] = (weight_take & (fill_index == WEIGHT_WORD_W'(word)))
        | (preload_take & (preload_index == WEIGHT_WORD_W'(word)));
  end

  // A layer starts in the half its preload wrote. The half comes from the preload count, not
  // from run, because the take of the next layer can come several cycles after run falls.
  assign start_half = preload_started & fill_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_open_q <= 1'b0;
    end else if (flush || cfg_take) begin
      preload_open_q <= 1'b0;
    end else begin
      preload_open_q <= preload_open_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_word_q <= '0;
      preload_full_q <= 1'b0;
    end else if (flush || cfg_take) begin
      preload_word_q <= '0;
      preload_full_q <= 1'b0;
    end else if (preload_take) begin
      preload_word_q <= preload_word_q + 1'b1;
      preload_full_q <= preload_last_word;
    end
  end

  // Store weight words
  for (genvar word = 0; word < WEIGHT_WORDS; word++) begin : g_weight_word
    always_ff @(posedge clk) begin
      if (write_word[word]) begin
        weight_q[word] <= weight_flit.data;
      end
    end
  end

  // Track the fill position, carrying a preload into the next layer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pass_q <= '0;
      fill_word_q <= '0;
      fill_half_q <= 1'b0;
    end else if (flush) begin
      fill_pass_q <= '0;
      fill_word_q <= '0;
      fill_half_q <= 1'b0;
    end else if (cfg_take) begin
      if (preload_full_q) begin
        fill_pass_q <= COUNT_W'(1);
        fill_word_q <= '0;
        fill_half_q <= ~start_half;
      end else begin
        fill_pass_q <= '0;
        fill_word_q <= preload_word_q;
        fill_half_q <= start_half;
      end
    end else if (weight_take) begin
      if (fill_last_word) begin
        fill_pass_q <= fill_pass_q + 1'b1;
        fill_word_q <= '0;
        fill_half_q <= fill_half_q ^ cfg_q.weight_double;
      end else begin
        fill_word_q <= fill_word_q + 1'b1;
      end
    end
  end

  // Count weight halves loaded and not yet used up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_loaded_q <= '0;
    end else if (flush) begin
      weight_loaded_q <= '0;
    end else if (cfg_take) begin
      weight_loaded_q <= {1'b0, preload_full_q};
    end else if (fill_done != pass_end) begin
      weight_loaded_q <= fill_done ? weight_loaded_q + 1'b1 : weight_loaded_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Activation window
  // ---------------------------------------------------------------------------

  // A window group is one channel group of one fmap, fmap major
  logic [PE_ACT_BYTES-1:0][ACT_W-1:0] act_q;
  logic [POSITION_W-1:0] act_pos_q;
  logic [WINDOW_GROUP_W-1:0] act_group_q;
  logic signed [WINDOW_AHEAD_W-1:0] act_ahead_q;
  logic signed [WINDOW_AHEAD_W-1:0] slot_count;
  logic signed [WINDOW_AHEAD_W-1:0] ahead_excess;
  logic signed [WINDOW_AHEAD_W-1:0] ahead_next;
  logic act_room_free;
  logic act_room_read;
  logic act_position_done;
  logic [ACT_BYTE_W-1:0] act_write_base;
  logic [WORD_BYTES/2-1:0][ACT_W-1:0] act_half_bytes;

  // Issue counters, read by the window room check
  logic issue_active_q;
  logic [FMAP_W-1:0] fmap_q;
  logic [GROUP_LOG2_W-1:0] group_q;
  logic [TAP_W-1:0] tap_q;
  logic [ChannelW-1:0] chan_q;
  logic [FilterIndexW-1:0] filt_q;
  logic [WINDOW_GROUP_W-1:0] read_group_q;
  logic pixel_last_read;
  logic reading;

  // Let a flit overwrite a slot once the pixel being read has finished with that slot group
  assign slot_count = WINDOW_AHEAD_W'(1) <<< cfg_q.slot_log2;
  assign ahead_excess = act_ahead_q - slot_count;
  assign act_room_free = (act_ahead_q < slot_count);
  assign act_room_read = (ahead_excess >= 0) && (ahead_excess < $signed(
      {3'b000, cfg_q.stride}
  )) && ((ahead_excess >= $signed(
      {3'b000, cfg_q.taps}
  )) || (read_group_q > act_group_q) || ((read_group_q == act_group_q) && ($signed(
      {3'b000, tap_q}
  ) > ahead_excess)));
  assign act_room = run & ~cfg_idle & (act_pos_q < cfg_q.positions) & (act_room_free | act_room_read);
  assign act_ready = act_room & (act_flit.tag.pass_parity == act_pass_parity)
      & (act_flit.tag.layer_parity == cfg_q.layer_parity);
  assign act_position_done = act_take & (act_group_q == window_last_index);

  // Locate the slot group of the incoming flit
  assign act_write_base = ACT_BYTE_W'((act_pos_q[ACT_BYTE_W-1:0] << (chan_log2 + window_log2))
      + (ACT_BYTE_W'(act_group_q) << chan_log2));
  assign act_half_bytes = cfg_q.act_half ? act_flit.data[WORD_W-1:WORD_W/2] : act_flit.data[WORD_W/2-1:0];

  // Store activation bytes
  always_ff @(posedge clk) begin
    if (act_take) begin
      if (cfg_q.q8) begin
        for (int unsigned b = 0; b < WORD_BYTES; b++) begin
          act_q[act_write_base+ACT_BYTE_W'(b)] <= act_flit.data[b*ACT_W+:ACT_W];
        end
      end else begin
        for (int unsigned b = 0; b < WORD_BYTES / 2; b++) begin
          act_q[act_write_base+ACT_BYTE_W'(b)] <= act_half_bytes[b];
        end
      end
    end
  end

  // Track positions received in this pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_pos_q   <= '0;
      act_group_q <= '0;
    end else if (flush || cfg_take || pass_end) begin
      act_pos_q   <= '0;
      act_group_q <= '0;
    end else if (act_take) begin
      if (act_group_q == window_last_index) begin
        act_group_q <= '0;
        act_pos_q   <= act_pos_q + 1'b1;
      end else begin
        act_group_q <= act_group_q + 1'b1;
      end
    end
  end

  // Positions held ahead of the pixel being read
  always_comb begin
    ahead_next = act_ahead_q;
    if (act_position_done) begin
      ahead_next = ahead_next + 1'b1;
    end
    if (reading && pixel_last_read) begin
      ahead_next = ahead_next - $signed({3'b000, cfg_q.stride});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ahead_q <= '0;
    end else if (flush || cfg_take || pass_end) begin
      act_ahead_q <= '0;
    end else if (act_position_done || (reading && pixel_last_read)) begin
      act_ahead_q <= ahead_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop nest
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] pass_q;
  logic [COUNT_W-1:0] pixel_q;
  logic [ACT_BYTE_W-1:0] pixel_base_q;
  logic [ACT_BYTE_W-1:0] group_base_q;
  logic [ACT_BYTE_W-1:0] tap_base_q;
  logic [ACT_BYTE_W-1:0] act_addr_q;
  logic [WEIGHT_BYTE_W-1:0] wptr_q;
  logic [PSUM_INDEX_W-1:0] fmap_base_q;
  logic comp_half_q;
  logic issue_bank_q;
  logic start_ok;
  logic read_landed;
  logic bank_free;
  logic filt_last;
  logic chan_last;
  logic tap_last;
  logic group_last;
  logic fmap_last;
  logic block_last;
  logic pixel_end_of_pass;
  logic layer_last_pixel;
  logic [WEIGHT_BYTE_W-1:0] wptr_next;
  logic [FILTER_W-1:0] filt_wide;
  logic [ACT_BYTE_W-1:0] pixel_base_next;
  logic [ACT_BYTE_W-1:0] group_base_next;
  logic [ACT_BYTE_W-1:0] tap_base_next;

  assign act_pass_parity = pass_q[0];
  assign bank_free = cfg_q.psum_double ? ~bank_busy[issue_bank_q] : (bank_busy == 2'b00);
  // Issue each read once its window group has landed, so a pixel starts before its last group
  // arrives and the issue can pause inside a pixel
  assign read_landed = ($signed(
      {3'b000, tap_q}
  ) < act_ahead_q) | (($signed(
      {3'b000, tap_q}
  ) == act_ahead_q) & (read_group_q < act_group_q));
  assign start_ok = run & ~cfg_idle & ~issue_active_q & (weight_loaded_q != '0) & read_landed
      & (drain_count < 2'(DrainDepth)) & bank_free;
  assign reading = (issue_active_q & read_landed) | start_ok;

  // Detect the end of each loop
  assign filt_wide = FILTER_W'(filt_q) + (lanes4 ? FILTER_W'(4) : FILTER_W'(2));
  assign filt_last = cfg_q.depthwise | (filt_wide >= cfg_q.filters);
  assign chan_last = (4'(chan_q) + 4'(chan_step) >= chan_count);
  assign tap_last = (tap_q == tap_last_index);
  assign group_last = (group_q == group_last_index);
  assign fmap_last = (fmap_q == cfg_q.fmap_last);
  assign block_last = filt_last & chan_last & tap_last & group_last;
  assign pixel_last_read = block_last & fmap_last;
  assign pixel_end_of_pass = (pixel_q == cfg_q.outputs - 1'b1);
  assign pass_end = reading & pixel_last_read & pixel_end_of_pass;
  assign layer_last_pixel = pixel_end_of_pass & (pass_q == cfg_q.passes - 1'b1);
  assign layer_last_product = run & (cfg_idle | (pass_end & (pass_q == cfg_q.passes - 1'b1)));

  assign wptr_next = wptr_q + ((cfg_q.depthwise & cfg_q.int4) ? WEIGHT_BYTE_W'(1) : WEIGHT_BYTE_W'(2));
  assign pixel_base_next = pixel_end_of_pass ? '0 : pixel_base_q + cfg_q.pixel_step;
  assign group_base_next = group_base_q + (ACT_BYTE_W'(1) << chan_log2);
  assign tap_base_next = tap_base_q + tap_stride_q;

  // Step the loop nest, fmaps outermost within a pixel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      filt_q <= '0;
      chan_q <= '0;
      tap_q <= '0;
      group_q <= '0;
      fmap_q <= '0;
      fmap_base_q <= '0;
    end else if (flush || cfg_take) begin
      issue_active_q <= 1'b0;
      filt_q <= '0;
      chan_q <= '0;
      tap_q <= '0;
      group_q <= '0;
      fmap_q <= '0;
      fmap_base_q <= '0;
    end else if (reading) begin
      issue_active_q <= ~pixel_last_read;
      if (!filt_last) begin
        filt_q <= filt_wide[FilterIndexW-1:0];
      end else begin
        filt_q <= '0;
        if (!chan_last) begin
          chan_q <= chan_q + chan_step;
        end else begin
          chan_q <= '0;
          if (!tap_last) begin
            tap_q <= tap_q + 1'b1;
          end else begin
            tap_q <= '0;
            if (!group_last) begin
              group_q <= group_q + 1'b1;
            end else begin
              group_q <= '0;
              fmap_q <= fmap_last ? '0 : fmap_q + 1'b1;
              fmap_base_q <= fmap_last ? '0 : fmap_base_q + PSUM_INDEX_W'(cfg_q.fmap_psum_stride);
            end
          end
        end
      end
    end
  end

  // Step the weight pointer; every fmap reads the same weights
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_q <= '0;
    end else if (flush) begin
      wptr_q <= '0;
    end else if (cfg_take) begin
      wptr_q <= start_half ? HalfBase : '0;
    end else if (reading) begin
      wptr_q <= block_last ? ((cfg_q.weight_double & (comp_half_q ^ pass_end)) ? HalfBase : '0) : wptr_next;
    end
  end

  // Step pixels and passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_q <= '0;
      pass_q <= '0;
      pixel_base_q <= '0;
      comp_half_q <= 1'b0;
    end else if (flush || cfg_take) begin
      pixel_q <= '0;
      pass_q <= '0;
      pixel_base_q <= '0;
      comp_half_q <= start_half & ~flush;
    end else if (reading && pixel_last_read) begin
      if (pixel_end_of_pass) begin
        pixel_q <= '0;
        pixel_base_q <= '0;
        pass_q <= pass_q + 1'b1;
        comp_half_q <= comp_half_q ^ cfg_q.weight_double;
      end else begin
        pixel_q <= pixel_q + 1'b1;
        pixel_base_q <= pixel_base_next;
      end
    end
  end

  // Step the window address with the loop nest. The read group and the bases of the group and
  // the tap are kept as counters, so the scratchpad read starts from a flop and not from an add
  // of shifted loop indices.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_group_q <= '0;
      group_base_q <= '0;
      tap_base_q   <= '0;
      act_addr_q   <= '0;
    end else if (flush || cfg_take) begin
      read_group_q <= '0;
      group_base_q <= '0;
      tap_base_q   <= '0;
      act_addr_q   <= '0;
    end else if (reading && filt_last) begin
      if (!chan_last) begin
        act_addr_q <= act_addr_q + ACT_BYTE_W'(chan_step);
      end else if (!tap_last) begin
        tap_base_q <= tap_base_next;
        act_addr_q <= tap_base_next;
      end else if (!pixel_last_read) begin
        read_group_q <= read_group_q + 1'b1;
        group_base_q <= group_base_next;
        tap_base_q   <= group_base_next;
        act_addr_q   <= group_base_next;
      end else begin
        read_group_q <= '0;
        group_base_q <= pixel_base_next;
        tap_base_q   <= pixel_base_next;
        act_addr_q   <= pixel_base_next;
      end
    end
  end

  // Alternate psum banks by pixel when double-buffered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_bank_q <= 1'b0;
    end else if (flush) begin
      issue_bank_q <= 1'b0;
    end else if (reading && pixel_last_read && cfg_q.psum_double) begin
      issue_bank_q <= ~issue_bank_q;
    end
  end

  // Queue the pixel for the drain when it starts
  assign drain_push = start_ok;
  assign drain_push_entry = '{
          bank: cfg_q.psum_double & issue_bank_q,
          single: ~cfg_q.psum_double,
          pairs: cfg_q.pairs,
          fmap_last: cfg_q.fmap_last,
          fmap_psum_stride: PSUM_INDEX_W'(cfg_q.fmap_psum_stride),
          odd: cfg_q.filters[0],
          last: layer_last_pixel,
          parity: cfg_q.layer_parity,
          chain_start: cfg_q.chain_start,
          chain_end: cfg_q.chain_end
      };

  // ---------------------------------------------------------------------------
  // Operand read
  // ---------------------------------------------------------------------------

  logic [ACT_W-1:0] act_byte0;
  logic [ACT_W-1:0] act_byte1;
  logic [PE_WEIGHT_BYTES/2-1:0][2*WEIGHT_W-1:0] weight_pairs;
  logic [2*WEIGHT_W-1:0] weight_pair;
  logic [WEIGHT_W-1:0] weight_nibbles;
  logic [MULTS_PER_PE-1:0][ACT_W-1:0] read_act;
  logic [MULTS_PER_PE-1:0][WEIGHT_W-1:0] read_weight;
  logic [MULTS_PER_PE-1:0] read_need;
  logic [MULTS_PER_PE-1:0] read_zero;
  logic [LaneCount-1:0] read_lanes;
  logic [LaneCount-1:0] read_adders;
  logic [PSUM_INDEX_W-1:0] read_entry;
  logic [PSUM_INDEX_W-1:0] psum_base;

  assign act_byte0 = act_q[act_addr_q];
  assign act_byte1 = act_q[act_addr_q|ACT_BYTE_W'(1)];
  assign weight_pairs = weight_q;
  assign weight_nibbles = wptr_q[0] ? weight_pair[2*WEIGHT_W-1:WEIGHT_W] : weight_pair[WEIGHT_W-1:0];
  assign psum_base = ((cfg_q.psum_double & issue_bank_q) ? PSUM_INDEX_W'(PSUM_BANK_ENTRIES) : '0) + fmap_base_q;

  // Select the weight byte pair with an AND-OR mux, which never reads past the end
  always_comb begin
    weight_pair = '0;
    for (int unsigned pair = 0; pair < PE_WEIGHT_BYTES / 2; pair++) begin
      weight_pair |= weight_pairs[pair] & {2 * WEIGHT_W{wptr_q[WEIGHT_BYTE_W-1:1] == (WEIGHT_BYTE_W - 1)'(pair)}};
    end
  end

  always_comb begin
    read_act = '0;
    read_weight = '0;
    read_need = '0;
    read_zero = '0;
    read_lanes = '0;
    read_entry = '0;
    if (cfg_q.depthwise) begin
      read_act[0] = act_byte0;
      read_act[1] = act_byte1;
      if (cfg_q.int4) begin
        read_weight[0] = {4'h0, weight_nibbles[3:0]};
        read_weight[1] = {4'h0, weight_nibbles[7:4]};
      end else begin
        read_weight[0] = weight_pair[WEIGHT_W-1:0];
        read_weight[1] = weight_pair[2*WEIGHT_W-1:WEIGHT_W];
      end
      read_need = 2'b11;
      read_zero[0] = (act_byte0 == '0);
      read_zero[1] = (act_byte1 == '0);
      read_lanes = 4'b0011;
      read_entry = psum_base + PSUM_INDEX_W'(PSUM_INDEX_W'(group_q) << chan_log2) + PSUM_INDEX_W'(chan_q);
    end else begin
      read_act[0] = act_byte0;
      read_act[1] = act_byte0;
      read_weight[0] = weight_pair[WEIGHT_W-1:0];
      read_weight[1] = weight_pair[2*WEIGHT_W-1:WEIGHT_W];
      read_zero = {2{act_byte0 == '0}};
      read_entry = psum_base + PSUM_INDEX_W'(filt_q);
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (lane < (lanes4 ? 4 : 2)) begin
          read_lanes[lane] = (FILTER_W'(filt_q) + FILTER_W'(lane) < cfg_q.filters);
        end
      end
      read_need[0] = 1'b1;
      read_need[1] = lanes4 ? read_lanes[2] : read_lanes[1];
    end
  end

  // Map product lanes onto the four psum adders
  always_comb begin
    read_adders = '0;
    if (lanes4) begin
      read_adders = read_lanes & {{2{~read_zero[1]}}, {2{~read_zero[0]}}};
    end else if (read_entry[1]) begin
      read_adders = {read_lanes[1] & ~read_zero[1], read_lanes[0] & ~read_zero[0], 2'b00};
    end else begin
      read_adders = {2'b00, read_lanes[1] & ~read_zero[1], read_lanes[0] & ~read_zero[0]};
    end
  end

  // Operand registers, held on a zero activation
  logic op_valid_q;
  hn_pe_operand_t op_q;
  logic [2:0] mac_lanes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q  <= 1'b0;
      mac_lanes_q <= '0;
    end else if (flush) begin
      op_valid_q  <= 1'b0;
      mac_lanes_q <= '0;
    end else begin
      op_valid_q  <= reading;
      mac_lanes_q <= reading ? 3'($countones(read_lanes)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (reading) begin
      op_q.adders <= read_adders;
      op_q.group  <= read_entry[PSUM_INDEX_W-1:2];
      op_q.lanes4 <= lanes4;
      op_q.upper  <= read_entry[1];
      op_q.int4   <= cfg_q.int4;
      op_q.last   <= pixel_last_read;
    end
  end

  for (genvar mult = 0; mult < MULTS_PER_PE; mult++) begin : g_operand
    always_ff @(posedge clk) begin
      if (reading && read_need[mult] && !read_zero[mult]) begin
        op_q.act[mult] <= read_act[mult];
        op_q.weight[mult] <= read_weight[mult];
      end
    end
  end

  // Entries are pair aligned, and the port choice is the switch's
  logic unused_cfg;
  assign unused_cfg = ^{cfg_q.act_port, read_entry[0]};

  assign operand_valid = op_valid_q;
  assign operand = op_q;
  assign mac_lanes = mac_lanes_q;
  assign preload_open = preload_open_q;

endmodule
