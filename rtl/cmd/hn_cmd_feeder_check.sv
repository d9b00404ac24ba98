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
  localparam int FieldW = 16;
  localparam int ByteW = 8;
  localparam int Stages = 9;

  // The pass shift of a coordinate is capped at 2^17, which lies past every tile edge from any
  // start, so coordinates stay within 19 bits
  localparam int ShiftCapW = 17;
  localparam int ShiftW = ShiftCapW + 1;
  localparam int ShiftNarrowW = 9;
  localparam int CoordW = FieldW + 3;
  localparam int EndW = FieldW + 2;

  // The pass stride is exact, because its products can cancel
  localparam int ProductW = 2 * FieldW;
  localparam int PassW = ProductW + 2;

  // Each word range term is capped at 2^16, which already fails the wrap rule
  localparam int TermW = SAT_WORDS_W + 1;
  localparam int SpanW = SAT_WORDS_W + 3;
  localparam int ReachW = SpanW + 1;
  localparam logic [SpanW-1:0] WrapWords = SpanW'(1) << SAT_WORDS_W;

  typedef logic signed [FieldW-1:0] field_t;
  typedef logic signed [CoordW-1:0] coord_t;

  // Capped product of a pass count and a coordinate step, in three cycles: the operands are
  // sorted, then multiplied by bytes, and the byte products are added into the coordinate bounds
  typedef struct packed {
    logic big;
    logic [ShiftNarrowW-1:0] narrow;
    logic [FieldW-1:0] wide;
  } shift_operands_t;

  localparam int ShiftPartialW = ShiftNarrowW + ByteW;

  typedef struct packed {
    logic big;
    logic [ShiftPartialW-1:0] high;
    logic [ShiftPartialW-1:0] low;
  } shift_partials_t;

  function automatic shift_operands_t shift_operands(logic [FieldW-1:0] left,
                                                     logic [FieldW-1:0] right);
    shift_operands_t operands;
    logic left_big;
    logic right_big;
    left_big = (left[FieldW-1:ShiftNarrowW] != '0);
    right_big = (right[FieldW-1:ShiftNarrowW] != '0);
    operands.big = left_big && right_big;
    operands.narrow = left_big ? right[ShiftNarrowW-1:0] : left[ShiftNarrowW-1:0];
    operands.wide = left_big ? left : right;
    return operands;
  endfunction

  function automatic shift_partials_t shift_partials(shift_operands_t operands);
    shift_partials_t partials;
    partials.big = operands.big;
    partials.high = ShiftPartialW'(operands.narrow) * ShiftPartialW'(operands.wide[FieldW-1:ByteW]);
    partials.low = ShiftPartialW'(operands.narrow) * ShiftPartialW'(operands.wide[ByteW-1:0]);
    return partials;
  endfunction

  // Bound moved down or up by a shift. The two byte products enter the sum as terms of their
  // own, and the capped shift replaces them once the product passes 2^17.
  function automatic logic shift_capped(shift_partials_t partials);
    logic [ShiftW-1:0] sum;
    sum = (ShiftW'(partials.high[ShiftCapW-ByteW-1:0]) << ByteW) + ShiftW'(partials.low);
    return partials.big || (partials.high[ShiftPartialW-1:ShiftCapW-ByteW] != '0) || sum[ShiftCapW];
  endfunction

  function automatic coord_t shift_down(coord_t base, shift_partials_t partials);
    coord_t high;
    coord_t low;
    high = coord_t'(partials.high[ShiftCapW-ByteW-1:0]) <<< ByteW;
    low  = coord_t'(partials.low);
    return shift_capped(partials) ? (base - (coord_t'(1) <<< ShiftCapW)) : (base - high - low);
  endfunction

  function automatic coord_t shift_up(coord_t base, shift_partials_t partials);
    coord_t high;
    coord_t low;
    high = coord_t'(partials.high[ShiftCapW-ByteW-1:0]) <<< ByteW;
    low  = coord_t'(partials.low);
    return shift_capped(partials) ? (base + (coord_t'(1) <<< ShiftCapW)) : (base + high + low);
  endfunction

  // Signed product of a pass step and a stride, as four byte products: the high bytes are
  // signed, the low ones not
  typedef struct packed {
    logic signed [FieldW-1:0] high_high;
    logic signed [FieldW-1:0] high_low;
    logic signed [FieldW-1:0] low_high;
    logic [FieldW-1:0] low_low;
  } pass_products_t;

  function automatic pass_products_t pass_products(field_t step, field_t stride);
    pass_products_t products;
    products.high_high = FieldW'($signed(step[FieldW-1:ByteW]) * $signed(stride[FieldW-1:ByteW]));
    products.high_low = FieldW'($signed(step[FieldW-1:ByteW]) * $signed({1'b0, stride[ByteW-1:0]}));
    products.low_high = FieldW'($signed({1'b0, step[ByteW-1:0]}) * $signed(stride[FieldW-1:ByteW]));
    products.low_low = FieldW'(step[ByteW-1:0] * stride[ByteW-1:0]);
    return products;
  endfunction

  function automatic logic signed [ProductW-1:0] pass_sum(pass_products_t products);
    return (ProductW'($signed(products.high_high)) <<< FieldW) +
        (ProductW'($signed(products.high_low)) <<< ByteW) +
        (ProductW'($signed(products.low_high)) <<< ByteW) + ProductW'(products.low_low);
  endfunction

  function automatic logic [FieldW-1:0] magnitude(logic [FieldW-1:0] value);
    return value[FieldW-1] ? (FieldW'(0) - value) : value;
  endfunction

  // Low 16 bits of a product, which is all the word index modulo 2^16 needs
  function automatic logic [FieldW-1:0] low_product(logic [FieldW-1:0] left,
                                                    logic [FieldW-1:0] right);
    return left * right;
  endfunction

  // Assemble each program from its two beats
  logic program_beat;
  logic program_push;
  logic [AXI_DATA_W-1:0] low_half_q;
  logic [Beats-1:0][AXI_DATA_W-1:0] halves;
  // The tag fields are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  hn_feeder_prog_t program_now;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Stage 1: take the fields, the last index of each count and the step magnitudes
  typedef struct packed {
    logic enable;
    logic simple_bad;
    logic [FieldW-1:0] last_pass;
    field_t stride1;
    field_t stride2;
    field_t stride3;
    logic [FieldW-1:0] stride1_magnitude;
    logic [FieldW-1:0] stride2_magnitude;
  } carry_t;

  typedef struct packed {
    carry_t carry;
    logic [FieldW-1:0] base;
    field_t x_start;
    field_t y_start;
    logic [FieldW-1:0] last_channel;
    logic [FieldW-1:0] last_col;
    logic [FieldW-1:0] last_row;
    field_t x_pass_step;
    field_t y_pass_step;
    field_t stride0;
    logic [FieldW-1:0] stride0_magnitude;
    shift_operands_t x_shift_operands;
    shift_operands_t y_shift_operands;
  } stage1_t;

  stage1_t s1_q;

  typedef struct packed {
    carry_t carry;
    logic [FieldW-1:0] base;
    field_t x_start;
    field_t y_start;
    logic x_step_negative;
    logic y_step_negative;
    logic stride0_negative;
  } stage2_t;

  typedef struct packed {
    logic simple_bad;
    logic [FieldW-1:0] last_pass;
    field_t stride1;
    field_t stride2;
    logic [FieldW-1:0] stride1_magnitude;
    logic [FieldW-1:0] stride2_magnitude;
  } stage5_t;

  always_ff @(posedge clk) begin
    if (program_push) begin
      logic [FieldW-1:0] last_pass;
      last_pass = program_now.count3 - FieldW'(1);
      s1_q.carry.enable <= program_now.enable;
      s1_q.carry.simple_bad <= program_now.enable &&
          ((32'(program_number % 3'(MAX_MESH_DIM)) >= MESH_DIM) ||
           (program_now.count0 == '0) || (program_now.count1 == '0) ||
           (program_now.count2 == '0) || (program_now.count3 == '0));
      s1_q.carry.last_pass <= last_pass;
      s1_q.carry.stride1 <= program_now.stride1;
      s1_q.carry.stride2 <= program_now.stride2;
      s1_q.carry.stride3 <= program_now.stride3;
      s1_q.carry.stride1_magnitude <= magnitude(program_now.stride1);
      s1_q.carry.stride2_magnitude <= magnitude(program_now.stride2);
      s1_q.base <= program_now.base;
      s1_q.x_start <= program_now.x_start;
      s1_q.y_start <= program_now.y_start;
      s1_q.last_channel <= program_now.count0 - FieldW'(1);
      s1_q.last_col <= program_now.count1 - FieldW'(1);
      s1_q.last_row <= program_now.count2 - FieldW'(1);
      s1_q.x_pass_step <= program_now.x_pass_step;
      s1_q.y_pass_step <= program_now.y_pass_step;
      s1_q.stride0 <= program_now.stride0;
      s1_q.stride0_magnitude <= magnitude(program_now.stride0);
      s1_q.x_shift_operands <= shift_operands(last_pass, magnitude(program_now.x_pass_step));
      s1_q.y_shift_operands <= shift_operands(last_pass, magnitude(program_now.y_pass_step));
    end
  end

  // Stage 2: byte products of the pass shifts and of the pass strides, and the low words of the
  // origin
  shift_partials_t x_shift_q;
  shift_partials_t y_shift_q;
  logic signed [EndW-1:0] x_end_q;
  logic signed [EndW-1:0] y_end_q;
  pass_products_t x_pass_q;
  pass_products_t y_pass_q;
  logic [FieldW-1:0] x_origin_word_q;
  logic [FieldW-1:0] y_origin_word_q;
  logic [FieldW-1:0] channel_word_q;
  hn_cmd_sat_partials_t channel_partials_q;
  stage2_t s2_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      x_shift_q <= shift_partials(s1_q.x_shift_operands);
      y_shift_q <= shift_partials(s1_q.y_shift_operands);
      x_end_q <= EndW'(s1_q.x_start) + $signed(EndW'(s1_q.last_col));
      y_end_q <= EndW'(s1_q.y_start) + $signed(EndW'(s1_q.last_row));
      x_pass_q <= pass_products(s1_q.x_pass_step, s1_q.carry.stride1);
      y_pass_q <= pass_products(s1_q.y_pass_step, s1_q.carry.stride2);
      x_origin_word_q <= low_product(s1_q.x_start, s1_q.carry.stride1);
      y_origin_word_q <= low_product(s1_q.y_start, s1_q.carry.stride2);
      channel_word_q <= low_product(s1_q.last_channel, s1_q.stride0);
      channel_partials_q <= sat_partials(
          SAT_OPERAND_W'(s1_q.last_channel), SAT_OPERAND_W'(s1_q.stride0_magnitude)
      );
      s2_q.carry <= s1_q.carry;
      s2_q.base <= s1_q.base;
      s2_q.x_start <= s1_q.x_start;
      s2_q.y_start <= s1_q.y_start;
      s2_q.x_step_negative <= s1_q.x_pass_step[FieldW-1];
      s2_q.y_step_negative <= s1_q.y_pass_step[FieldW-1];
      s2_q.stride0_negative <= s1_q.stride0[FieldW-1];
    end
  end

  // Stage 3: column and row bounds over every pass, the pass stride products, the origin word
  coord_t x_low_q;
  coord_t x_high_q;
  coord_t y_low_q;
  coord_t y_high_q;
  logic signed [ProductW-1:0] x_pass_words_q;
  logic signed [ProductW-1:0] y_pass_words_q;
  logic [FieldW-1:0] origin_word_q;
  logic [FieldW-1:0] channel_least_q;
  logic [TermW-1:0] channel_range_q;
  carry_t s3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      coord_t x_start;
      coord_t y_start;
      x_start = CoordW'(s2_q.x_start);
      y_start = CoordW'(s2_q.y_start);
      x_low_q <= s2_q.x_step_negative ? shift_down(x_start, x_shift_q) : x_start;
      x_high_q <= s2_q.x_step_negative ? CoordW'(x_end_q) : shift_up(CoordW'(x_end_q), x_shift_q);
      y_low_q <= s2_q.y_step_negative ? shift_down(y_start, y_shift_q) : y_start;
      y_high_q <= s2_q.y_step_negative ? CoordW'(y_end_q) : shift_up(CoordW'(y_end_q), y_shift_q);
      x_pass_words_q <= pass_sum(x_pass_q);
      y_pass_words_q <= pass_sum(y_pass_q);
      origin_word_q <= s2_q.base - x_origin_word_q - y_origin_word_q;
      channel_least_q <= s2_q.stride0_negative ? channel_word_q : '0;
      channel_range_q <= sat_total(channel_partials_q);
      s3_q <= s2_q.carry;
    end
  end

  // Stage 4: clip the columns and rows to the input tile, and sum the pass products
  coord_t x_first_q;
  coord_t x_last_q;
  coord_t y_first_q;
  coord_t y_last_q;
  logic signed [ProductW:0] pass_words_q;
  logic [FieldW-1:0] fixed_word_q;
  logic [TermW-1:0] channel_range4_q;
  carry_t s4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      coord_t width;
      coord_t height;
      width  = coord_t'(layer.in_width);
      height = coord_t'(layer.in_height);
      x_first_q <= x_low_q[CoordW-1] ? coord_t'(0) : x_low_q;
      x_last_q <= (x_high_q >= width) ? (width - coord_t'(1)) : x_high_q;
      y_first_q <= y_low_q[CoordW-1] ? coord_t'(0) : y_low_q;
      y_last_q <= (y_high_q >= height) ? (height - coord_t'(1)) : y_high_q;
      pass_words_q <= (ProductW + 1)'(x_pass_words_q) + (ProductW + 1)'(y_pass_words_q);
      fixed_word_q <= origin_word_q + channel_least_q;
      channel_range4_q <= channel_range_q;
      s4_q <= s3_q;
    end
  end

  // Stage 5: whether anything is read, the clipped widths, the lower ends, the pass stride
  logic reads_q;
  logic [FieldW-1:0] x_width_q;
  logic [FieldW-1:0] y_width_q;
  logic [FieldW-1:0] x_least_q;
  logic [FieldW-1:0] y_least_q;
  logic signed [PassW-1:0] pass_stride_q;
  logic [FieldW-1:0] fixed_word5_q;
  logic [TermW-1:0] channel_range5_q;
  stage5_t s5_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      coord_t x_width;
      coord_t y_width;
      x_width = x_last_q - x_first_q;
      y_width = y_last_q - y_first_q;
      reads_q <= s4_q.enable && !x_width[CoordW-1] && !y_width[CoordW-1];
      x_width_q <= FieldW'(x_width);
      y_width_q <= FieldW'(y_width);
      x_least_q <= FieldW'(s4_q.stride1[FieldW-1] ? x_last_q : x_first_q);
      y_least_q <= FieldW'(s4_q.stride2[FieldW-1] ? y_last_q : y_first_q);
      pass_stride_q <= PassW'(s4_q.stride3) - PassW'(pass_words_q);
      fixed_word5_q <= fixed_word_q;
      channel_range5_q <= channel_range4_q;
      s5_q.simple_bad <= s4_q.simple_bad;
      s5_q.last_pass <= s4_q.last_pass;
      s5_q.stride1 <= s4_q.stride1;
      s5_q.stride2 <= s4_q.stride2;
      s5_q.stride1_magnitude <= s4_q.stride1_magnitude;
      s5_q.stride2_magnitude <= s4_q.stride2_magnitude;
    end
  end

  // Stage 6: byte products of the column and row ranges, their lower words, the pass stride size
  hn_cmd_sat_partials_t x_range_partials_q;
  hn_cmd_sat_partials_t y_range_partials_q;
  logic [FieldW-1:0] x_least_word_q;
  logic [FieldW-1:0] y_least_word_q;
  logic pass_negative_q;
  logic [SAT_OPERAND_W-1:0] pass_magnitude_q;
  logic [FieldW-1:0] pass_stride_word_q;
  logic reads6_q;
  logic [FieldW-1:0] fixed_word6_q;
  logic [TermW-1:0] channel_range6_q;
  logic [FieldW-1:0] last_pass6_q;
  logic simple_bad6_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      logic negative;
      logic big;
      logic [FieldW-1:0] low;
      logic [FieldW-1:0] low_negated;
      negative = pass_stride_q[PassW-1];
      low = pass_stride_q[FieldW-1:0];
      low_negated = FieldW'(0) - low;

      // A negative stride reaches 2^16 in magnitude at -2^16 itself
      if (negative) begin
        big = !(&pass_stride_q[PassW-1:FieldW]) || (low == '0);
      end else begin
        big = |pass_stride_q[PassW-1:FieldW];
      end
      x_range_partials_q <= sat_partials(
          SAT_OPERAND_W'(x_width_q), SAT_OPERAND_W'(s5_q.stride1_magnitude)
      );
      y_range_partials_q <= sat_partials(
          SAT_OPERAND_W'(y_width_q), SAT_OPERAND_W'(s5_q.stride2_magnitude)
      );
      x_least_word_q <= low_product(x_least_q, s5_q.stride1);
      y_least_word_q <= low_product(y_least_q, s5_q.stride2);
      pass_negative_q <= negative;
      pass_magnitude_q <= big ? (SAT_OPERAND_W'(1) << SAT_WORDS_W) :
          SAT_OPERAND_W'(negative ? low_negated : low);
      pass_stride_word_q <= low;
      reads6_q <= reads_q;
      fixed_word6_q <= fixed_word5_q;
      channel_range6_q <= channel_range5_q;
      last_pass6_q <= s5_q.last_pass;
      simple_bad6_q <= s5_q.simple_bad;
    end
  end

  // Stage 7: column and row ranges, byte products of the pass range, the lower word of the passes
  logic [TermW-1:0] x_range_q;
  logic [TermW-1:0] y_range_q;
  hn_cmd_sat_partials_t pass_range_partials_q;
  logic [FieldW-1:0] pass_least_word_q;
  logic [FieldW-1:0] low_partial_q;
  logic reads7_q;
  logic [TermW-1:0] channel_range7_q;
  logic simple_bad7_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      x_range_q <= sat_total(x_range_partials_q);
      y_range_q <= sat_total(y_range_partials_q);
      pass_range_partials_q <= sat_partials(SAT_OPERAND_W'(last_pass6_q), pass_magnitude_q);
      pass_least_word_q <= pass_negative_q ? low_product(last_pass6_q, pass_stride_word_q) : '0;
      low_partial_q <= fixed_word6_q + x_least_word_q + y_least_word_q;
      reads7_q <= reads6_q;
      channel_range7_q <= channel_range6_q;
      simple_bad7_q <= simple_bad6_q;
    end
  end

  // Stage 8: pass range, the sum of the other ranges, and the lowest word modulo 2^16
  logic [TermW-1:0] pass_range_q;
  logic [SpanW-1:0] span_partial_q;
  logic [FieldW-1:0] low_word_q;
  logic reads8_q;
  logic simple_bad8_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      pass_range_q <= sat_total(pass_range_partials_q);
      span_partial_q <= SpanW'(channel_range7_q) + SpanW'(x_range_q) + SpanW'(y_range_q);
      low_word_q <= low_partial_q + pass_least_word_q;
      reads8_q <= reads7_q;
      simple_bad8_q <= simple_bad7_q;
    end
  end

  // Stage 9: span of the words read, and its reach from the lowest word
  logic [SpanW-1:0] span_q;
  logic [ReachW-1:0] reach_q;
  logic reads9_q;
  logic simple_bad9_q;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      span_q <= span_partial_q + SpanW'(pass_range_q);
      reach_q <= ReachW'(low_word_q) + ReachW'(span_partial_q) + ReachW'(pass_range_q);
      reads9_q <= reads8_q;
      simple_bad9_q <= simple_bad8_q;
    end
  end

  assign beat_fail = valid_q[Stages-1] && (simple_bad9_q || (reads9_q && ((span_q >= WrapWords) ||
      (reach_q >= ReachW'(region_words(
      layer.input_region
  ))))));

endmodule
