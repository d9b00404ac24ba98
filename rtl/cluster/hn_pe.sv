// Row-stationary processing element

module hn_pe
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    // Layer configuration
    input  logic              cfg_valid,
    output logic              cfg_take,
    input  hn_pe_cfg_t        cfg,
    output logic              layer_active,
    output logic              layer_done,
    // Activations
    input  hn_flit_t          act_flit,
    output logic              act_ready,
    output logic              act_room,
    output logic              act_pass_parity,
    input  logic              act_take,
    // Weights
    input  hn_flit_t          weight_flit,
    output logic              weight_ready,
    output logic              weight_room,
    output logic              weight_pass_parity,
    input  logic              weight_take,
    // Psum from the PE above
    input  logic              psum_in_valid,
    output logic              psum_in_ready,
    input  hn_pe_psum_t       psum_in,
    // Psum down the column
    output logic              psum_out_valid,
    input  logic              psum_out_ready,
    output hn_pe_psum_t       psum_out,
    output logic              psum_out_chain_end,
    output logic        [2:0] mac_lanes
);

  localparam int LaneCount = LANES_PER_PE;
  localparam int ChannelW = 3;
  localparam int FilterIndexW = FILTER_W - 1;
  localparam int PsumGroupW = PSUM_INDEX_W - 2;
  localparam int DrainDepth = 2;
  localparam logic [WEIGHT_BYTE_W-1:0] HalfBase = WEIGHT_BYTE_W'(PE_WEIGHT_HALF_BYTES);
  localparam logic [WEIGHT_WORD_W-1:0] HalfWordBase = WEIGHT_WORD_W'(WEIGHT_HALF_WORDS);

  typedef enum logic {
    PE_WAIT,
    PE_RUN
  } pe_state_e;

  // One pixel waiting to drain
  typedef struct packed {
    logic bank;
    logic single;
    logic [PAIR_W-1:0] pairs;
    logic odd;
    logic last;
    logic parity;
    logic chain_start;
    logic chain_end;
  } drain_entry_t;

  pe_state_e state_q;
  hn_pe_cfg_t cfg_q;
  logic [COUNT_W-1:0] pass_q;

  // Layer state
  logic cfg_idle;
  logic [2:0] chan_log2;
  logic [3:0] chan_count;
  logic [GROUP_LOG2_W-1:0] group_last_index;
  logic [TAP_W-1:0] tap_last_index;
  logic lanes4;
  logic [ChannelW-1:0] chan_step;

  assign cfg_take = (state_q == PE_WAIT) & cfg_valid;
  assign layer_active = (state_q == PE_RUN);
  assign cfg_idle = ~cfg_q.enabled | (cfg_q.passes == '0) | (cfg_q.outputs == '0);
  assign chan_log2 = cfg_q.q8 ? 3'd3 : 3'd2;
  assign chan_count = cfg_q.q8 ? 4'd8 : 4'd4;
  assign group_last_index = GROUP_LOG2_W'((1 << cfg_q.group_log2) - 1);
  assign tap_last_index = cfg_q.taps - 1'b1;
  assign lanes4 = cfg_q.int4 & ~cfg_q.depthwise;
  assign chan_step = cfg_q.depthwise ? 3'd2 : 3'd1;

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

  assign weight_room = (state_q == PE_RUN) & ~cfg_idle & (fill_pass_q < cfg_q.passes)
      & (weight_loaded_q < (cfg_q.weight_double ? 2'd2 : 2'd1));
  assign weight_ready = weight_room & (weight_flit.tag.pass_parity == fill_pass_q[0])
      & (weight_flit.tag.layer_parity == cfg_q.layer_parity);
  assign weight_pass_parity = fill_pass_q[0];
  assign fill_last_word = (fill_word_q == cfg_q.weight_flits - 1'b1);
  assign fill_done = weight_take & fill_last_word;
  assign fill_index = (cfg_q.weight_double & fill_half_q) ? HalfWordBase + WEIGHT_WORD_W'(fill_word_q)
      : WEIGHT_WORD_W'(fill_word_q);

  // Store weight words
  always_ff @(posedge clk) begin
    if (weight_take) begin
      weight_q[fill_index] <= weight_flit.data;
    end
  end

  // Track the fill position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pass_q <= '0;
      fill_word_q <= '0;
      fill_half_q <= 1'b0;
    end else if (flush || cfg_take) begin
      fill_pass_q <= '0;
      fill_word_q <= '0;
      fill_half_q <= 1'b0;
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
    end else if (flush || cfg_take) begin
      weight_loaded_q <= '0;
    end else if (fill_done != pass_end) begin
      weight_loaded_q <= fill_done ? weight_loaded_q + 1'b1 : weight_loaded_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Activation window
  // ---------------------------------------------------------------------------

  logic [PE_ACT_BYTES-1:0][ACT_W-1:0] act_q;
  logic [POSITION_W-1:0] act_pos_q;
  logic [GROUP_LOG2_W-1:0] act_group_q;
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
  logic [GROUP_LOG2_W-1:0] group_q;
  logic [TAP_W-1:0] tap_q;
  logic [ChannelW-1:0] chan_q;
  logic [FilterIndexW-1:0] filt_q;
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
  )) || (group_q > act_group_q) || ((group_q == act_group_q) && ($signed(
      {3'b000, tap_q}
  ) > ahead_excess)));
  assign act_room = (state_q == PE_RUN) & ~cfg_idle & (act_pos_q < cfg_q.positions)
      & (act_room_free | act_room_read);
  assign act_ready = act_room & (act_flit.tag.pass_parity == pass_q[0])
      & (act_flit.tag.layer_parity == cfg_q.layer_parity);
  assign act_pass_parity = pass_q[0];
  assign act_position_done = act_take & (act_group_q == group_last_index);

  // Locate the slot group of the incoming flit
  assign act_write_base = ACT_BYTE_W'((act_pos_q[ACT_BYTE_W-1:0] << (chan_log2 + 3'(cfg_q.group_log2)))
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
      if (act_group_q == group_last_index) begin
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
  // Issue and operand read
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] pixel_q;
  logic [ACT_BYTE_W-1:0] pixel_base_q;
  logic [WEIGHT_BYTE_W-1:0] wptr_q;
  logic comp_half_q;
  logic issue_bank_q;
  logic [1:0] bank_busy_q;
  logic [1:0] drain_count_q;
  logic start_ok;
  logic bank_free;
  logic filt_last;
  logic chan_last;
  logic tap_last;
  logic group_last;
  logic pixel_end_of_pass;
  logic layer_last_pixel;
  logic [WEIGHT_BYTE_W-1:0] wptr_next;
  logic [FILTER_W-1:0] filt_wide;

  assign bank_free = cfg_q.psum_double ? ~bank_busy_q[issue_bank_q] : (bank_busy_q == 2'b00);
  assign start_ok = (state_q == PE_RUN) & ~cfg_idle & ~issue_active_q & (weight_loaded_q != '0)
      & (act_ahead_q >= $signed(
      {3'b000, cfg_q.taps}
  )) & (drain_count_q < 2'(DrainDepth)) & bank_free;
  assign reading = issue_active_q | start_ok;

  // Detect the end of each loop
  assign filt_wide = FILTER_W'(filt_q) + (lanes4 ? FILTER_W'(4) : FILTER_W'(2));
  assign filt_last = cfg_q.depthwise | (filt_wide >= cfg_q.filters);
  assign chan_last = (4'(chan_q) + 4'(chan_step) >= chan_count);
  assign tap_last = (tap_q == tap_last_index);
  assign group_last = (group_q == group_last_index);
  assign pixel_last_read = filt_last & chan_last & tap_last & group_last;
  assign pixel_end_of_pass = (pixel_q == cfg_q.outputs - 1'b1);
  assign pass_end = reading & pixel_last_read & pixel_end_of_pass;
  assign layer_last_pixel = pixel_end_of_pass & (pass_q == cfg_q.passes - 1'b1);

  assign wptr_next = wptr_q + ((cfg_q.depthwise & cfg_q.int4) ? WEIGHT_BYTE_W'(1) : WEIGHT_BYTE_W'(2));

  // Step the loop nest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      filt_q <= '0;
      chan_q <= '0;
      tap_q <= '0;
      group_q <= '0;
    end else if (flush || cfg_take) begin
      issue_active_q <= 1'b0;
      filt_q <= '0;
      chan_q <= '0;
      tap_q <= '0;
      group_q <= '0;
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
            tap_q   <= '0;
            group_q <= group_last ? '0 : group_q + 1'b1;
          end
        end
      end
    end
  end

  // Step the weight pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_q <= '0;
    end else if (flush || cfg_take) begin
      wptr_q <= '0;
    end else if (reading) begin
      wptr_q <= pixel_last_read ? ((cfg_q.weight_double & (comp_half_q ^ pass_end)) ? HalfBase : '0)
          : wptr_next;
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
      comp_half_q <= 1'b0;
    end else if (reading && pixel_last_read) begin
      if (pixel_end_of_pass) begin
        pixel_q <= '0;
        pixel_base_q <= '0;
        pass_q <= pass_q + 1'b1;
        comp_half_q <= comp_half_q ^ cfg_q.weight_double;
      end else begin
        pixel_q <= pixel_q + 1'b1;
        pixel_base_q <= pixel_base_q + cfg_q.pixel_step;
      end
    end
  end

  // Switch layers after the last product
  assign layer_done = (state_q == PE_RUN) & (cfg_idle | (pass_end & (pass_q == cfg_q.passes - 1'b1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PE_WAIT;
    end else if (flush) begin
      state_q <= PE_WAIT;
    end else if (cfg_take) begin
      state_q <= PE_RUN;
    end else if (layer_done) begin
      state_q <= PE_WAIT;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      cfg_q <= cfg;
    end
  end

  // Read operands
  logic [ACT_BYTE_W-1:0] act_addr;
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

  assign act_addr = pixel_base_q + ACT_BYTE_W'(5'(tap_q) << (chan_log2 + 3'(cfg_q.group_log2)))
      + ACT_BYTE_W'(ACT_BYTE_W'(group_q) << chan_log2) + ACT_BYTE_W'(chan_q);
  assign act_byte0 = act_q[act_addr];
  assign act_byte1 = act_q[act_addr|ACT_BYTE_W'(1)];
  assign weight_pairs = weight_q;
  assign weight_nibbles = wptr_q[0] ? weight_pair[2*WEIGHT_W-1:WEIGHT_W] : weight_pair[WEIGHT_W-1:0];
  assign psum_base = (cfg_q.psum_double & issue_bank_q) ? PSUM_INDEX_W'(PSUM_BANK_ENTRIES) : '0;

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
  logic [MULTS_PER_PE-1:0][ACT_W-1:0] op_act_q;
  logic [MULTS_PER_PE-1:0][WEIGHT_W-1:0] op_weight_q;
  logic [LaneCount-1:0] op_adders_q;
  logic [PsumGroupW-1:0] op_group_q;
  logic op_lanes4_q;
  logic op_upper_q;
  logic op_int4_q;
  logic op_last_q;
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
      op_adders_q <= read_adders;
      op_group_q  <= read_entry[PSUM_INDEX_W-1:2];
      op_lanes4_q <= lanes4;
      op_upper_q  <= read_entry[1];
      op_int4_q   <= cfg_q.int4;
      op_last_q   <= pixel_last_read;
    end
  end

  for (genvar mult = 0; mult < MULTS_PER_PE; mult++) begin : g_operand
    always_ff @(posedge clk) begin
      if (reading && read_need[mult] && !read_zero[mult]) begin
        op_act_q[mult] <= read_act[mult];
        op_weight_q[mult] <= read_weight[mult];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------

  // Each 8x8 multiplier is two 4x8 halves; INT4 keeps the halves apart
  logic [MULTS_PER_PE-1:0][PRODUCT_W-1:0] mult_full;
  logic [MULTS_PER_PE-1:0][PRODUCT_W-1:0] mult_low;
  logic [MULTS_PER_PE-1:0][PRODUCT_W-1:0] mult_high;
  logic [LaneCount-1:0][PRODUCT_W-1:0] mult_lanes;

  for (genvar mult = 0; mult < MULTS_PER_PE; mult++) begin : g_mult
    logic signed [PRODUCT_W-1:0] act_operand;
    logic signed [PRODUCT_W-1:0] low_operand;
    logic signed [PRODUCT_W-1:0] high_operand;
    logic signed [PRODUCT_W-1:0] low_product;
    logic signed [PRODUCT_W-1:0] high_product;

    // Sign-extend operands; the low nibble is unsigned in INT8 mode
    assign act_operand = {{(PRODUCT_W - ACT_W) {op_act_q[mult][ACT_W-1]}}, op_act_q[mult]};
    assign low_operand = {
      {(PRODUCT_W - 4) {op_int4_q & op_weight_q[mult][3]}}, op_weight_q[mult][3:0]
    };
    assign high_operand = {{(PRODUCT_W - 4) {op_weight_q[mult][7]}}, op_weight_q[mult][7:4]};
    assign low_product = act_operand * low_operand;
    assign high_product = act_operand * high_operand;
    assign mult_low[mult] = low_product;
    assign mult_high[mult] = high_product;
    assign mult_full[mult] = PRODUCT_W'(low_product + (high_product <<< 4));
  end

  always_comb begin
    mult_lanes = '0;
    if (op_lanes4_q) begin
      mult_lanes = {mult_high[1], mult_low[1], mult_high[0], mult_low[0]};
    end else if (op_upper_q) begin
      mult_lanes = {mult_full[1], mult_full[0], {2 * PRODUCT_W{1'b0}}};
    end else begin
      mult_lanes = {{2 * PRODUCT_W{1'b0}}, mult_full[1], mult_full[0]};
    end
  end

  logic mul_valid_q;
  logic [LaneCount-1:0][PRODUCT_W-1:0] mul_product_q;
  logic [LaneCount-1:0] mul_adders_q;
  logic [PsumGroupW-1:0] mul_group_q;
  logic mul_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
    end else if (flush) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_q) begin
      mul_adders_q <= op_adders_q;
      mul_group_q  <= op_group_q;
      mul_last_q   <= op_last_q;
    end
  end

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_product
    always_ff @(posedge clk) begin
      if (op_valid_q && op_adders_q[lane]) begin
        mul_product_q[lane] <= mult_lanes[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate
  // ---------------------------------------------------------------------------

  // Read, add and write back in one stage, so back-to-back products see the latest sum
  logic [PE_PSUM_ENTRIES-1:0][PE_PSUM_W-1:0] psum_q;
  logic [PE_PSUM_ENTRIES-1:0] live_q;
  logic [LaneCount-1:0][PE_PSUM_W-1:0] adder_sum;
  logic [PE_PSUM_ENTRIES-1:0] psum_write;
  logic [PE_PSUM_ENTRIES-1:0] psum_clear;

  for (genvar adder = 0; adder < LaneCount; adder++) begin : g_adder
    logic [PSUM_INDEX_W-1:0] entry;
    logic [PE_PSUM_W-1:0] current;

    assign entry = {mul_group_q, 2'(adder)};
    assign current = live_q[entry] ? psum_q[entry] : '0;
    assign adder_sum[adder] = current + PE_PSUM_W'($signed(mul_product_q[adder]));
  end

  for (genvar entry = 0; entry < PE_PSUM_ENTRIES; entry++) begin : g_psum
    assign psum_write[entry] = mul_valid_q & mul_adders_q[entry%4]
        & (mul_group_q == PsumGroupW'(entry / 4));

    always_ff @(posedge clk) begin
      if (psum_write[entry]) begin
        psum_q[entry] <= adder_sum[entry%4];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (flush) begin
      live_q <= '0;
    end else if ((psum_write | psum_clear) != '0) begin
      live_q <= (live_q | psum_write) & ~psum_clear;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------

  drain_entry_t [DrainDepth-1:0] drain_q;
  logic drain_head_q;
  logic drain_tail_q;
  logic [1:0] accum_done_q;
  logic [PAIR_W-1:0] drain_pair_q;
  drain_entry_t drain_push_entry;
  drain_entry_t drain_head;
  logic drain_push;
  logic drain_ok;
  logic drain_fire;
  logic drain_last_pair;
  logic drain_pop;
  logic out_free;
  logic [PSUM_INDEX_W-1:0] drain_entry0;
  logic [PSUM_INDEX_W-1:0] drain_entry1;
  logic [1:0][PE_PSUM_W-1:0] drain_own;
  logic [1:0] bank_claim;
  logic [1:0] bank_release;
  logic pair_valid_q;
  logic [1:0][PE_PSUM_W-1:0] pair_own_q;
  logic pair_parity_q;
  logic pair_end_q;
  logic [1:0] pair_lanes_q;
  logic pair_chain_start_q;
  logic pair_chain_end_q;
  logic pair_free;
  logic out_fire;
  logic out_valid_q;
  hn_pe_psum_t out_q;
  logic out_chain_end_q;

  assign drain_push = start_ok;
  assign drain_push_entry = '{
          bank: cfg_q.psum_double & issue_bank_q,
          single: ~cfg_q.psum_double,
          pairs: cfg_q.pairs,
          odd: cfg_q.filters[0],
          last: layer_last_pixel,
          parity: cfg_q.layer_parity,
          chain_start: cfg_q.chain_start,
          chain_end: cfg_q.chain_end
      };
  assign drain_head = drain_q[drain_head_q];
  assign drain_ok = (drain_count_q != '0) & (accum_done_q != '0);
  assign out_free = ~out_valid_q | psum_out_ready;
  assign out_fire = pair_valid_q & out_free & (pair_chain_start_q | psum_in_valid);
  assign psum_in_ready = pair_valid_q & out_free & ~pair_chain_start_q;
  assign pair_free = ~pair_valid_q | out_fire;
  assign drain_fire = drain_ok & pair_free;
  assign drain_last_pair = (drain_pair_q == drain_head.pairs - 1'b1);
  assign drain_pop = drain_fire & drain_last_pair;
  // Place the pair in its bank with an OR, since a double-buffered bank holds at most four pairs
  assign drain_entry0 = PSUM_INDEX_W'({drain_head.bank, 3'b000}) | PSUM_INDEX_W'({drain_pair_q, 1'b0});
  assign drain_entry1 = drain_entry0 | PSUM_INDEX_W'(1);
  assign drain_own[0] = live_q[drain_entry0] ? psum_q[drain_entry0] : '0;
  assign drain_own[1] = live_q[drain_entry1] ? psum_q[drain_entry1] : '0;

  always_comb begin
    psum_clear = '0;
    if (drain_fire) begin
      psum_clear[drain_entry0] = 1'b1;
      psum_clear[drain_entry1] = 1'b1;
    end
  end

  // Queue pixels in issue order
  always_ff @(posedge clk) begin
    if (drain_push) begin
      drain_q[drain_tail_q] <= drain_push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_head_q  <= 1'b0;
      drain_tail_q  <= 1'b0;
      drain_count_q <= '0;
      accum_done_q  <= '0;
      drain_pair_q  <= '0;
    end else if (flush) begin
      drain_head_q  <= 1'b0;
      drain_tail_q  <= 1'b0;
      drain_count_q <= '0;
      accum_done_q  <= '0;
      drain_pair_q  <= '0;
    end else begin
      if (drain_push) begin
        drain_tail_q <= ~drain_tail_q;
      end
      if (drain_pop) begin
        drain_head_q <= ~drain_head_q;
      end
      if (drain_push != drain_pop) begin
        drain_count_q <= drain_push ? drain_count_q + 1'b1 : drain_count_q - 1'b1;
      end
      if ((mul_valid_q && mul_last_q) != drain_pop) begin
        accum_done_q <= drain_pop ? accum_done_q - 1'b1 : accum_done_q + 1'b1;
      end
      if (drain_fire) begin
        drain_pair_q <= drain_last_pair ? '0 : drain_pair_q + 1'b1;
      end
    end
  end

  // Claim psum banks at pixel start, release after the drain
  always_comb begin
    bank_claim   = '0;
    bank_release = '0;
    if (drain_push) begin
      bank_claim = drain_push_entry.single ? 2'b11 : (drain_push_entry.bank ? 2'b10 : 2'b01);
    end
    if (drain_pop) begin
      bank_release = drain_head.single ? 2'b11 : (drain_head.bank ? 2'b10 : 2'b01);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q  <= '0;
      issue_bank_q <= 1'b0;
    end else if (flush) begin
      bank_busy_q  <= '0;
      issue_bank_q <= 1'b0;
    end else begin
      if ((bank_claim | bank_release) != '0) begin
        bank_busy_q <= (bank_busy_q & ~bank_release) | bank_claim;
      end
      if (reading && pixel_last_read && cfg_q.psum_double) begin
        issue_bank_q <= ~issue_bank_q;
      end
    end
  end

  // Read the pair one stage ahead of the add, so the psum select and the column add sit in separate
  // cycles. The entries are cleared as the pair is read, so the next pixel may reuse the bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else if (flush) begin
      pair_valid_q <= 1'b0;
    end else if (pair_free) begin
      pair_valid_q <= drain_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_fire) begin
      pair_own_q         <= drain_own;
      pair_parity_q      <= drain_head.parity;
      pair_end_q         <= drain_head.last & drain_last_pair;
      pair_lanes_q       <= {~(drain_last_pair & drain_head.odd), 1'b1};
      pair_chain_start_q <= drain_head.chain_start;
      pair_chain_end_q   <= drain_head.chain_end;
    end
  end

  // Add the pair from above and register the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      out_q.layer_parity <= pair_parity_q;
      out_q.end_marker   <= pair_end_q;
      out_q.lane_valid   <= pair_lanes_q;
      for (int lane = 0; lane < 2; lane++) begin
        out_q.value[lane] <= pair_own_q[lane] + (pair_chain_start_q ? '0 : psum_in.value[lane]);
      end
      out_chain_end_q <= pair_chain_end_q;
    end
  end

  // The chained pair's tag is checked by the bound checker, and the port choice is the switch's
  logic unused_tag;
  assign unused_tag = ^{psum_in.layer_parity, psum_in.end_marker, psum_in.lane_valid, cfg_q.act_port,
                        read_entry[0]};

  assign psum_out_valid = out_valid_q;
  assign psum_out = out_q;
  assign psum_out_chain_end = out_chain_end_q;
  assign mac_lanes = mac_lanes_q;

endmodule
