// Feeder program rules

module hn_cmd_feeder_check
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Only the input tile shape and region are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_layer_t layer,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   beat_valid,
    input logic [DESC_BEAT_W-1:0] beat_index,
    input logic [ AXI_DATA_W-1:0] beat_data,

    output logic beat_fail,
    output logic busy
);

  localparam int FirstBeat = DESC_OFF_FEEDERS / AXI_BEAT_BYTES;
  localparam int LastBeat = DESC_OFF_ACT_ROUTES / AXI_BEAT_BYTES - 1;
  localparam int Beats = DESC_FEEDER_BYTES / AXI_BEAT_BYTES;
  localparam int ProgramW = $bits(hn_feeder_prog_t);
  localparam int IndexW = 16;
  localparam int SumW = 56;
  localparam int Stages = 5;
  localparam logic [SumW-1:0] WrapWords = SumW'(1) << IndexW;

  typedef logic signed [SumW-1:0] sum_t;

  // Assemble each program from its two beats
  logic program_beat;
  logic program_push;
  logic [AXI_DATA_W-1:0] low_half_q;
  logic [Beats-1:0][AXI_DATA_W-1:0] halves;
  hn_feeder_prog_t program_now;
  logic [2:0] program_number;

  assign program_beat = beat_valid && (beat_index >= DESC_BEAT_W'(FirstBeat)) &&
      (beat_index <= DESC_BEAT_W'(LastBeat));
  assign program_push = program_beat && beat_index[0];
  assign halves = {beat_data, low_half_q};
  assign program_now = ProgramW'(halves);
  assign program_number = 3'((beat_index - DESC_BEAT_W'(FirstBeat)) >> 1);

  always_ff @(posedge clk) begin
    if (program_beat && !beat_index[0]) begin
      low_half_q <= beat_data;
    end
  end

  // Stage valids
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], program_push};
    end
  end

  assign busy = (valid_q != '0);

  function automatic sum_t widen(logic [IndexW-1:0] value);
    return sum_t'($signed(value));
  endfunction

  // Multiply a 17-bit count or coordinate by a 16-bit field at their own widths. The sum width
  // would otherwise set the width of the multiplier.
  function automatic sum_t narrow_product(logic signed [IndexW:0] left,
                                          logic signed [IndexW-1:0] right);
    logic signed [2*IndexW:0] result;
    result = left * right;
    return sum_t'(result);
  endfunction

  function automatic sum_t least(sum_t left, sum_t right);
    return (right < left) ? right : left;
  endfunction

  function automatic sum_t most(sum_t left, sum_t right);
    return (right > left) ? right : left;
  endfunction

  // Take the pass shifts and the products of the start coordinates and the steps
  // The tag fields are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  hn_feeder_prog_t program_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic simple_bad_q;
  sum_t x_shift_q;
  sum_t y_shift_q;
  sum_t x_origin_q;
  sum_t y_origin_q;
  sum_t x_pass_words_q;
  sum_t y_pass_words_q;
  sum_t channel_span_q;

  always_ff @(posedge clk) begin
    if (program_push) begin
      logic signed [IndexW:0] last_pass;
      logic signed [IndexW:0] last_channel;
      last_pass = $signed({1'b0, program_now.count3}) - (IndexW + 1)'(1);
      last_channel = $signed({1'b0, program_now.count0}) - (IndexW + 1)'(1);
      program_q <= program_now;
      simple_bad_q <= program_now.enable && ((32'(program_number % 3'(MAX_MESH_DIM)) >= MESH_DIM) ||
          (program_now.count0 == '0) || (program_now.count1 == '0) ||
          (program_now.count2 == '0) || (program_now.count3 == '0));
      x_shift_q <= narrow_product(last_pass, program_now.x_pass_step);
      y_shift_q <= narrow_product(last_pass, program_now.y_pass_step);
      x_origin_q <= narrow_product(
          (IndexW + 1)'($signed(program_now.x_start)), program_now.stride1
      );
      y_origin_q <= narrow_product(
          (IndexW + 1)'($signed(program_now.y_start)), program_now.stride2
      );
      x_pass_words_q <= narrow_product(
          (IndexW + 1)'($signed(program_now.x_pass_step)), program_now.stride1
      );
      y_pass_words_q <= narrow_product(
          (IndexW + 1)'($signed(program_now.y_pass_step)), program_now.stride2
      );
      channel_span_q <= narrow_product(last_channel, program_now.stride0);
    end
  end

  // Bound the columns and rows over every pass, and move the base to column and row 0
  sum_t x_low_q;
  sum_t x_high_q;
  sum_t y_low_q;
  sum_t y_high_q;
  sum_t origin_q;
  sum_t pass_step_q;
  sum_t channel_low_q;
  sum_t channel_high_q;
  logic enable2_q;
  logic [IndexW-1:0] count3_q;
  logic [IndexW-1:0] stride1_q;
  logic [IndexW-1:0] stride2_q;
  logic simple_bad2_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      x_low_q <= widen(program_q.x_start) + least(x_shift_q, '0);
      x_high_q <= widen(
          program_q.x_start
      ) + sum_t'(program_q.count1) - sum_t'(1) + most(
          x_shift_q, '0
      );
      y_low_q <= widen(program_q.y_start) + least(y_shift_q, '0);
      y_high_q <= widen(
          program_q.y_start
      ) + sum_t'(program_q.count2) - sum_t'(1) + most(
          y_shift_q, '0
      );
      origin_q <= widen(program_q.base) - x_origin_q - y_origin_q;
      pass_step_q <= widen(program_q.stride3) - x_pass_words_q - y_pass_words_q;
      channel_low_q <= least(channel_span_q, '0);
      channel_high_q <= most(channel_span_q, '0);
      enable2_q <= program_q.enable;
      count3_q <= program_q.count3;
      stride1_q <= program_q.stride1;
      stride2_q <= program_q.stride2;
      simple_bad2_q <= simple_bad_q;
    end
  end

  // Clip the columns and rows to the input tile
  sum_t x_first_q;
  sum_t x_last_q;
  sum_t y_first_q;
  sum_t y_last_q;
  sum_t pass_words_q;
  sum_t fixed_low_q;
  sum_t fixed_high_q;
  logic reads_q;
  logic [IndexW-1:0] stride1_3_q;
  logic [IndexW-1:0] stride2_3_q;
  logic simple_bad3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      sum_t x_first;
      sum_t x_last;
      sum_t y_first;
      sum_t y_last;
      x_first = most(x_low_q, '0);
      x_last  = least(x_high_q, sum_t'(layer.in_width) - sum_t'(1));
      y_first = most(y_low_q, '0);
      y_last  = least(y_high_q, sum_t'(layer.in_height) - sum_t'(1));
      x_first_q <= x_first;
      x_last_q <= x_last;
      y_first_q <= y_first;
      y_last_q <= y_last;
      reads_q <= enable2_q && (x_first <= x_last) && (y_first <= y_last);
      pass_words_q <= (sum_t'(count3_q) - sum_t'(1)) * pass_step_q;
      fixed_low_q <= origin_q + channel_low_q;
      fixed_high_q <= origin_q + channel_high_q;
      stride1_3_q <= stride1_q;
      stride2_3_q <= stride2_q;
      simple_bad3_q <= simple_bad2_q;
    end
  end

  // Word extremes of each term
  sum_t column_low_q;
  sum_t column_high_q;
  sum_t row_low_q;
  sum_t row_high_q;
  sum_t fixed_low4_q;
  sum_t fixed_high4_q;
  logic reads4_q;
  logic simple_bad4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sum_t column_first;
      sum_t column_last;
      sum_t row_first;
      sum_t row_last;
      column_first = x_first_q * widen(stride1_3_q);
      column_last = x_last_q * widen(stride1_3_q);
      row_first = y_first_q * widen(stride2_3_q);
      row_last = y_last_q * widen(stride2_3_q);
      column_low_q <= least(column_first, column_last);
      column_high_q <= most(column_first, column_last);
      row_low_q <= least(row_first, row_last);
      row_high_q <= most(row_first, row_last);
      fixed_low4_q <= fixed_low_q + least(pass_words_q, '0);
      fixed_high4_q <= fixed_high_q + most(pass_words_q, '0);
      reads4_q <= reads_q;
      simple_bad4_q <= simple_bad3_q;
    end
  end

  // Lowest and highest word, then the span against the wrap and the region
  sum_t low_q;
  sum_t high_q;
  logic reads5_q;
  logic simple_bad5_q;
  sum_t span;
  sum_t reach;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      low_q <= fixed_low4_q + column_low_q + row_low_q;
      high_q <= fixed_high4_q + column_high_q + row_high_q;
      reads5_q <= reads4_q;
      simple_bad5_q <= simple_bad4_q;
    end
  end

  assign span = high_q - low_q;
  assign reach = sum_t'(low_q[IndexW-1:0]) + span;

  assign beat_fail = valid_q[4] && (simple_bad5_q || (reads5_q && ((span >= sum_t'(WrapWords)) ||
      (reach >= sum_t'(region_words(
      layer.input_region
  ))))));

endmodule
