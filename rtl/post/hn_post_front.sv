// Post-processing pair front end

module hn_post_front
  import hn_pkg::*;
  import hn_post_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  hn_post_layer_t [1:0] layer,
    input  logic           [1:0] layer_valid,
    input  logic           [1:0] layer_member,
    input  logic           [1:0] layer_release,
    // cluster input
    input  logic                 cluster_valid,
    output logic                 cluster_ready,
    input  hn_psum_pair_t        cluster_psum,
    // admission head
    output logic                 head_valid,
    input  logic                 head_ready,
    output hn_post_head_t        head,
    // end markers taken, per parity
    output logic           [1:0] ended
);

  // Pair after the channel filter
  typedef struct packed {
    logic parity;
    logic end_marker;
    logic [1:0] lane_valid;
    logic [OUT_CH_W-1:0] channel;
    logic [OUT_CH_W-1:0] word_channel;
    logic [OUT_ROW_W-1:0] row;
    logic [OUT_COL_W-1:0] col;
    logic [GB_INDEX_W-1:0] store_row;
    logic [GB_INDEX_W-1:0] store_col;
    logic [15:0] out_channels;
    logic [GB_INDEX_W-1:0] out_width;
    logic [GB_INDEX_W-1:0] out_w_eff;
    logic [GB_INDEX_W-1:0] cgroups;
    logic [1:0][PSUM_W-1:0] value;
  } filtered_t;

  // Pair with its pixel number
  typedef struct packed {
    logic parity;
    logic end_marker;
    logic [1:0] lane_valid;
    logic [OUT_CH_W-1:0] channel;
    logic [GROUP_W-1:0] group;
    logic [BLOCK_W-1:0] block;
    logic [WORD_BYTES-1:0] need_mask;
    logic [GB_INDEX_W-1:0] pixel;
    logic [GB_INDEX_W-1:0] residual_pixel;
    logic [GB_INDEX_W-1:0] cgroups;
    logic [1:0][PSUM_W-1:0] value;
  } pixel_t;

  // Input register
  logic skid_valid;
  logic skid_ready;
  hn_psum_pair_t skid_psum;

  hn_skid #(
      .WIDTH($bits(hn_psum_pair_t))
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (cluster_valid & ~flush),
      .in_ready (cluster_ready),
      .in_data  (cluster_psum),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_psum)
  );

  // Filter, split and gate the incoming pair
  logic in_open;
  logic [15:0] in_out_channels;
  logic [GB_INDEX_W-1:0] in_out_width;
  logic [GB_INDEX_W-1:0] in_out_w_eff;
  logic [GB_INDEX_W-1:0] in_cgroups;
  logic [15:0] in_pooled_rows;
  logic in_pooled;
  logic [15:0] in_channel0;
  logic [15:0] in_channel1;
  logic [1:0] in_lanes;
  logic in_outside;
  logic in_straddle;
  logic [1:0] emit_lanes;
  logic emit_end;
  logic emit;
  logic in_fire;
  logic in_pop;
  logic split_q;
  logic [1:0] ended_q;
  filtered_t filtered_next;

  logic filtered_valid_q;
  logic filtered_ready;
  filtered_t filtered_q;
  logic pixel_valid_q;
  logic pixel_ready;
  pixel_t pixel_q;
  logic head_valid_q;
  logic head_free;
  hn_post_head_t head_q;

  // Read the fields of the pair's layer
  assign in_out_channels = layer[skid_psum.layer_parity].out_channels;
  assign in_out_width = layer[skid_psum.layer_parity].out_width;
  assign in_out_w_eff = layer[skid_psum.layer_parity].out_w_eff;
  assign in_cgroups = layer[skid_psum.layer_parity].cgroups;
  assign in_pooled_rows = layer[skid_psum.layer_parity].pooled_rows;
  assign in_pooled = layer[skid_psum.layer_parity].pooled;

  // A pair waits while its parity's slot holds an older layer this cluster has no part in
  assign in_open = layer_valid[skid_psum.layer_parity] & layer_member[skid_psum.layer_parity]
      & ~ended_q[skid_psum.layer_parity];
  assign in_channel0 = 16'(skid_psum.channel);
  assign in_channel1 = in_channel0 + 16'd1;

  // Drop the last row and column of an odd-sized pooled tile, which belong to no window
  assign in_outside = in_pooled
      & ((16'(skid_psum.row[OUT_ROW_W-1:1]) >= in_pooled_rows)
         | (16'(skid_psum.col[OUT_COL_W-1:1]) >= 16'(in_out_w_eff)));
  assign in_lanes[0] = skid_psum.lane_valid[0] & (in_channel0 < in_out_channels) & ~in_outside;
  assign in_lanes[1] = skid_psum.lane_valid[1] & (in_channel1 < in_out_channels) & ~in_outside;

  // A pair that crosses an 8-channel boundary leaves as two single-lane pairs
  assign in_straddle = (in_lanes == 2'b11) & (skid_psum.channel[2:0] == 3'd7);
  assign emit_lanes = in_straddle ? (split_q ? 2'b10 : 2'b01) : in_lanes;
  assign emit_end = skid_psum.end_marker & (~in_straddle | split_q);
  assign emit = (emit_lanes != 2'b00) | emit_end;
  assign in_fire = skid_valid & in_open & ~flush & (~emit | filtered_ready);
  assign in_pop = in_fire & (~in_straddle | split_q);
  assign skid_ready = in_pop | flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= 1'b0;
    end else if (flush) begin
      split_q <= 1'b0;
    end else if (in_fire && in_straddle) begin
      split_q <= ~split_q;
    end
  end

  // Track end markers per parity
  for (genvar parity = 0; parity < 2; parity++) begin : gen_ended
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ended_q[parity] <= 1'b0;
      end else if (flush || layer_release[parity]) begin
        ended_q[parity] <= 1'b0;
      end else if (in_pop && skid_psum.end_marker && skid_psum.layer_parity == 1'(parity)) begin
        ended_q[parity] <= 1'b1;
      end
    end
  end

  assign ended = ended_q;

  always_comb begin
    filtered_next.parity = skid_psum.layer_parity;
    filtered_next.end_marker = emit_end;
    filtered_next.lane_valid = emit_lanes;
    filtered_next.channel = skid_psum.channel;
    filtered_next.word_channel = emit_lanes[0] ? skid_psum.channel : in_channel1[OUT_CH_W-1:0];
    filtered_next.row = skid_psum.row;
    filtered_next.col = skid_psum.col;
    filtered_next.store_row = in_pooled ? GB_INDEX_W'(skid_psum.row[OUT_ROW_W-1:1])
        : GB_INDEX_W'(skid_psum.row);
    filtered_next.store_col = in_pooled ? GB_INDEX_W'(skid_psum.col[OUT_COL_W-1:1])
        : GB_INDEX_W'(skid_psum.col);
    filtered_next.out_channels = in_out_channels;
    filtered_next.out_width = in_out_width;
    filtered_next.out_w_eff = in_out_w_eff;
    filtered_next.cgroups = in_cgroups;
    filtered_next.value = skid_psum.value;
  end

  // Filtered stage
  assign filtered_ready = ~filtered_valid_q | pixel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered_valid_q <= 1'b0;
    end else if (flush) begin
      filtered_valid_q <= 1'b0;
    end else if (filtered_ready) begin
      filtered_valid_q <= in_fire & emit;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && emit && filtered_ready) begin
      filtered_q <= filtered_next;
    end
  end

  // Compute the pixel number and the word's channel group. The layer fields were registered
  // with the pair, so the multiplies start from flops and not from the parity select.
  pixel_t pixel_next;
  logic [15:0] group_first;
  logic [15:0] group_left;

  assign group_first = {4'b0, filtered_q.word_channel[OUT_CH_W-1:3], 3'b000};
  assign group_left  = filtered_q.out_channels - group_first;

  always_comb begin
    pixel_next.parity = filtered_q.parity;
    pixel_next.end_marker = filtered_q.end_marker;
    pixel_next.lane_valid = filtered_q.lane_valid;
    pixel_next.channel = filtered_q.channel;
    pixel_next.group = filtered_q.word_channel[OUT_CH_W-1:3];
    pixel_next.block = filtered_q.word_channel[OUT_CH_W-1:4];
    pixel_next.need_mask = (group_left >= 16'd8) ? '1 : (8'd1 << group_left[2:0]) - 8'd1;
    pixel_next.pixel = filtered_q.store_row * filtered_q.out_w_eff + filtered_q.store_col;
    pixel_next.residual_pixel = GB_INDEX_W'(filtered_q.row) * filtered_q.out_width
        + GB_INDEX_W'(filtered_q.col);
    pixel_next.cgroups = filtered_q.cgroups;
    pixel_next.value = filtered_q.value;
  end

  assign pixel_ready = ~pixel_valid_q | head_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid_q <= 1'b0;
    end else if (flush) begin
      pixel_valid_q <= 1'b0;
    end else if (pixel_ready) begin
      pixel_valid_q <= filtered_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (filtered_valid_q && pixel_ready) begin
      pixel_q <= pixel_next;
    end
  end

  // Compute the output word index
  assign head_free = ~head_valid_q | head_ready;

  hn_post_head_t head_next;

  always_comb begin
    head_next.parity = pixel_q.parity;
    head_next.end_marker = pixel_q.end_marker;
    head_next.lane_valid = pixel_q.lane_valid;
    head_next.channel = pixel_q.channel;
    head_next.block = pixel_q.block;
    head_next.index = pixel_q.pixel * pixel_q.cgroups + GB_INDEX_W'(pixel_q.group);
    head_next.residual_index = pixel_q.residual_pixel * pixel_q.cgroups + GB_INDEX_W'(pixel_q.group);
    head_next.need_mask = pixel_q.need_mask;
    head_next.value = pixel_q.value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (flush) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= pixel_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pixel_valid_q && head_free) begin
      head_q <= head_next;
    end
  end

  // Drive outputs
  assign head_valid = head_valid_q;
  assign head = head_q;

endmodule
