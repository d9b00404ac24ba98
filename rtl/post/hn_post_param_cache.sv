// Post-processing parameter cache

module hn_post_param_cache
  import hn_pkg::*;
  import hn_post_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  hn_post_layer_t   [        1:0]      layer,
    input  logic             [        1:0]      layer_valid,
    input  logic             [        1:0]      layer_ended,
    input  logic             [        1:0]      layer_release,
    // lookup by the admission head
    input  logic                                lookup_valid,
    input  logic                                lookup_parity,
    input  logic             [BLOCK_W-1:0]      lookup_block,
    input  logic             [        1:0][3:0] lookup_channel,
    input  logic                                lookup_take,
    output logic                                lookup_hit,
    output hn_post_param_t   [        1:0]      lookup_param,
    // buffer reads
    output logic                                read_valid,
    input  logic                                read_ready,
    output hn_gb_req_t                          read_req,
    output logic                                read_parity,
    input  logic                                rsp_valid,
    input  logic             [ WORD_W-1:0]      rsp_data,
    input  logic                                rsp_error,
    input  hn_gb_location_t                     rsp_location,
    // uncorrectable words of fills for live layers
    output logic                                ecc_valid,
    output hn_gb_ecc_fault_t                    ecc_fault
);

  localparam int ENTRIES = 2;
  localparam int WORD_SELECT_W = $clog2(PARAM_USED_WORDS);
  localparam logic [WORD_SELECT_W-1:0] WordLast = WORD_SELECT_W'(PARAM_SHIFT_WORD);

  typedef enum logic [0:0] {
    FILL_IDLE,
    FILL_ACTIVE
  } fill_state_e;

  // Entry tags and contents
  logic [ENTRIES-1:0] entry_valid_q;
  logic [ENTRIES-1:0] entry_parity_q;
  logic [ENTRIES-1:0][BLOCK_W-1:0] entry_block_q;
  logic [ENTRIES-1:0][PARAM_BLOCK_CHANNELS-1:0][WORD_W-1:0] entry_word;
  logic [ENTRIES-1:0][PARAM_BLOCK_CHANNELS-1:0][SHIFT_W-1:0] entry_shift;
  logic last_used_q;

  // Block predictor
  logic current_known_q;
  logic current_parity_q;
  logic [BLOCK_W-1:0] current_block_q;
  logic [BLOCK_W-1:0] stride_q;

  // Fill engine
  fill_state_e fill_state_q;
  logic fill_entry_q;
  logic fill_parity_q;
  logic [BLOCK_W-1:0] fill_block_q;
  logic fill_two_groups_q;
  logic fill_cancel_q;
  logic issue_done_q;
  logic issue_half_q;
  logic [WORD_SELECT_W-1:0] issue_word_q;
  logic receive_half_q;
  logic [WORD_SELECT_W-1:0] receive_word_q;

  // Look up the head's block
  logic [ENTRIES-1:0] entry_hit;
  logic hit_entry;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_hit
    assign entry_hit[entry] = entry_valid_q[entry] & (entry_parity_q[entry] == lookup_parity)
        & (entry_block_q[entry] == lookup_block);
  end

  assign lookup_hit = |entry_hit;
  assign hit_entry  = entry_hit[1];

  for (genvar lane = 0; lane < 2; lane++) begin : gen_read
    always_comb begin
      lookup_param[lane].scale = entry_word[hit_entry][lookup_channel[lane]][WORD_W-1:PSUM_W];
      lookup_param[lane].bias  = entry_word[hit_entry][lookup_channel[lane]][PSUM_W-1:0];
      lookup_param[lane].shift = entry_shift[hit_entry][lookup_channel[lane]];
    end
  end

  // Track the block in use and the stride between blocks
  logic take_same_layer;

  assign take_same_layer = current_known_q & (current_parity_q == lookup_parity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_known_q <= 1'b0;
      current_parity_q <= 1'b0;
      current_block_q <= '0;
      stride_q <= BLOCK_W'(1);
      last_used_q <= 1'b0;
    end else if (flush) begin
      current_known_q <= 1'b0;
      current_parity_q <= 1'b0;
      current_block_q <= '0;
      stride_q <= BLOCK_W'(1);
      last_used_q <= 1'b0;
    end else if (lookup_take && lookup_hit) begin
      current_known_q <= 1'b1;
      current_parity_q <= lookup_parity;
      current_block_q <= lookup_block;
      last_used_q <= hit_entry;
      if (!take_same_layer) begin
        stride_q <= BLOCK_W'(1);
      end else if (lookup_block != current_block_q) begin
        stride_q <= lookup_block - current_block_q;
      end
    end else if (layer_release[current_parity_q]) begin
      current_known_q <= 1'b0;
    end
  end

  // Choose what to fill
  logic [BLOCK_W-1:0] predicted_block;
  logic predicted_present;
  logic predicted_in_layer;
  logic head_settled;
  logic demand_fill;
  logic prefetch_fill;
  logic fill_start;
  logic start_parity;
  logic [BLOCK_W-1:0] start_block;
  logic start_entry;
  logic start_two_groups;
  logic [15:0] start_second_group;

  assign predicted_block = current_block_q + stride_q;
  assign predicted_in_layer = ({4'b0, predicted_block, 4'b0000}
      < layer[current_parity_q].out_channels);

  always_comb begin
    predicted_present = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      predicted_present |= entry_valid_q[entry] & (entry_parity_q[entry] == current_parity_q)
          & (entry_block_q[entry] == predicted_block);
    end
  end

  // A prefetch never replaces the block the head is about to leave
  assign head_settled = ~lookup_valid | (lookup_hit & (hit_entry == last_used_q));
  assign demand_fill = lookup_valid & ~lookup_hit & layer_valid[lookup_parity];
  // Stop predicting once the layer's end marker has entered the pair
  assign prefetch_fill = head_settled & current_known_q & layer_valid[current_parity_q]
      & ~layer_ended[current_parity_q]
      & predicted_in_layer & ~predicted_present;
  assign fill_start = (fill_state_q == FILL_IDLE) & ~flush & (demand_fill | prefetch_fill);
  assign start_parity = demand_fill ? lookup_parity : current_parity_q;
  assign start_block = demand_fill ? lookup_block : predicted_block;

  always_comb begin
    if (!entry_valid_q[0]) begin
      start_entry = 1'b0;
    end else if (!entry_valid_q[1]) begin
      start_entry = 1'b1;
    end else begin
      start_entry = ~last_used_q;
    end
  end

  assign start_second_group = {4'b0, start_block, 4'b1000};
  assign start_two_groups   = start_second_group < layer[start_parity].out_channels;

  // Issue the reads of a fill, nine words per channel group
  logic issue_fire;
  logic issue_last;

  assign read_valid = (fill_state_q == FILL_ACTIVE) & ~issue_done_q & ~fill_cancel_q & ~flush;
  assign issue_fire = read_valid & read_ready;
  assign issue_last = (issue_word_q == WordLast) & (issue_half_q | ~fill_two_groups_q);

  always_comb begin
    read_req = '0;
    read_req.write = 1'b0;
    read_req.region = layer[fill_parity_q].param_region;
    read_req.index = GB_INDEX_W'({fill_block_q, issue_half_q, 4'(issue_word_q)});
  end

  assign read_parity = fill_parity_q;

  // Receive the words in request order
  logic receive_last;

  assign receive_last = (receive_word_q == WordLast) & (receive_half_q | ~fill_two_groups_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state_q <= FILL_IDLE;
      fill_entry_q <= 1'b0;
      fill_parity_q <= 1'b0;
      fill_block_q <= '0;
      fill_two_groups_q <= 1'b0;
      fill_cancel_q <= 1'b0;
      issue_done_q <= 1'b0;
      issue_half_q <= 1'b0;
      issue_word_q <= '0;
      receive_half_q <= 1'b0;
      receive_word_q <= '0;
    end else if (flush) begin
      fill_state_q   <= FILL_IDLE;
      fill_cancel_q  <= 1'b0;
      issue_done_q   <= 1'b0;
      issue_half_q   <= 1'b0;
      issue_word_q   <= '0;
      receive_half_q <= 1'b0;
      receive_word_q <= '0;
    end else begin
      case (fill_state_q)
        FILL_IDLE: begin
          if (fill_start) begin
            fill_state_q <= FILL_ACTIVE;
            fill_entry_q <= start_entry;
            fill_parity_q <= start_parity;
            fill_block_q <= start_block;
            fill_two_groups_q <= start_two_groups;
            fill_cancel_q <= 1'b0;
            issue_done_q <= 1'b0;
            issue_half_q <= 1'b0;
            issue_word_q <= '0;
            receive_half_q <= 1'b0;
            receive_word_q <= '0;
          end
        end
        FILL_ACTIVE: begin
          if (layer_release[fill_parity_q]) begin
            fill_cancel_q <= 1'b1;
          end
          if (issue_fire) begin
            if (issue_word_q == WordLast) begin
              issue_word_q <= '0;
              issue_half_q <= 1'b1;
            end else begin
              issue_word_q <= issue_word_q + 1'b1;
            end
            if (issue_last) begin
              issue_done_q <= 1'b1;
            end
          end
          if (rsp_valid) begin
            if (receive_word_q == WordLast) begin
              receive_word_q <= '0;
              receive_half_q <= 1'b1;
            end else begin
              receive_word_q <= receive_word_q + 1'b1;
            end
          end
          // A cancelled fill ends once every issued read has returned
          if ((rsp_valid && receive_last)
              || (fill_cancel_q && issue_half_q == receive_half_q
                  && issue_word_q == receive_word_q && !rsp_valid)) begin
            fill_state_q <= FILL_IDLE;
          end
        end
      endcase
    end
  end

  // Update entry tags
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry]  <= 1'b0;
        entry_parity_q[entry] <= 1'b0;
        entry_block_q[entry]  <= '0;
      end else if (flush) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (fill_start && start_entry == 1'(entry)) begin
        entry_valid_q[entry]  <= 1'b0;
        entry_parity_q[entry] <= start_parity;
        entry_block_q[entry]  <= start_block;
      end else if (layer_release[entry_parity_q[entry]]) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (fill_state_q == FILL_ACTIVE && fill_entry_q == 1'(entry) && rsp_valid
                   && receive_last && !fill_cancel_q) begin
        entry_valid_q[entry] <= 1'b1;
      end
    end
  end

  // Store returned words
  logic receive_scale;

  assign receive_scale = (receive_word_q != WordLast);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_store
    for (genvar channel = 0; channel < PARAM_BLOCK_CHANNELS; channel++) begin : gen_channel
      localparam logic ChannelHalf = (channel >= 8);
      localparam logic [2:0] ChannelSlot = 3'(channel % 8);
      logic store;

      assign store = rsp_valid & (fill_state_q == FILL_ACTIVE) & (fill_entry_q == 1'(entry))
          & (receive_half_q == ChannelHalf);

      logic [ WORD_W-1:0] word_q;
      logic [SHIFT_W-1:0] shift_q;

      always_ff @(posedge clk) begin
        if (store && receive_scale && receive_word_q[2:0] == ChannelSlot) begin
          word_q <= rsp_data;
        end
      end

      always_ff @(posedge clk) begin
        if (store && !receive_scale) begin
          shift_q <= rsp_data[8*ChannelSlot+:SHIFT_W];
        end
      end

      assign entry_word[entry][channel]  = word_q;
      assign entry_shift[entry][channel] = shift_q;
    end
  end

  // Hold the first flagged word of the fill until the fill ends
  logic fill_error_q;
  hn_gb_location_t fill_error_location_q;
  logic fill_error_take;
  logic fill_live_end;

  assign fill_error_take = (fill_state_q == FILL_ACTIVE) & rsp_valid & rsp_error & ~fill_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_error_q <= 1'b0;
    end else if (flush || fill_start || fill_error_take) begin
      fill_error_q <= ~flush & ~fill_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_error_location_q <= '0;
    end else if (fill_error_take) begin
      fill_error_location_q <= rsp_location;
    end
  end

  // Report a flagged fill once, as its last word fills the entry. A fill cancelled by the release
  // of its layer, or whose last word meets that release, is discarded and reports nothing.
  assign fill_live_end = (fill_state_q == FILL_ACTIVE) & rsp_valid & receive_last & ~fill_cancel_q
      & ~layer_release[fill_parity_q] & ~flush;
  assign ecc_valid = fill_live_end & (fill_error_q | rsp_error);
  assign ecc_fault.layer_parity = fill_parity_q;
  assign ecc_fault.location = fill_error_q ? fill_error_location_q : rsp_location;

endmodule
