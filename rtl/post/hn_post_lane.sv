// Post-processing arithmetic lane

module hn_post_lane
  import hn_pkg::*;
  import hn_post_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              in_valid,
    input  logic           [      PSUM_W-1:0] in_psum,
    input  hn_post_param_t                    in_param,
    output logic                              out_valid,
    output logic           [LANE_CLAMP_W-1:0] out_value
);

  localparam int HALF_W = PSUM_W / 2;
  localparam int OPERAND_W = HALF_W + 1;
  localparam int CROSS_W = HALF_W * 2 + 1;
  localparam int WORD_HALF_W = PRODUCT_W / 2;
  localparam int QUARTER_W = WORD_HALF_W / 2;
  localparam logic signed [PRODUCT_W-1:0] ClampMax = PRODUCT_W'((1 << (LANE_CLAMP_W - 1)) - 1);
  localparam logic signed [PRODUCT_W-1:0] ClampMin = -PRODUCT_W'(1 << (LANE_CLAMP_W - 1));

  // Partial product in carry-save form
  typedef struct packed {
    logic [CROSS_W-1:0] save;
    logic [CROSS_W-1:0] carry;
  } cross_save_t;

  typedef struct packed {
    logic [2*HALF_W-1:0] save;
    logic [2*HALF_W-1:0] carry;
  } half_save_t;

  // Stage valids
  logic valid_s0;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;

  // Stage data
  logic [PSUM_W-1:0] psum_s0;
  hn_post_param_t param_s0;
  logic [PSUM_W-1:0] sum_s1;
  logic [PSUM_W-1:0] scale_s1;
  logic [SHIFT_W-1:0] shift_s1;
  half_save_t low_low_s2;
  cross_save_t low_high_s2;
  cross_save_t high_low_s2;
  half_save_t high_high_s2;
  logic [SHIFT_W-1:0] shift_s2;
  logic [2*HALF_W-1:0] low_low_s3;
  logic [CROSS_W-1:0] low_high_s3;
  logic [CROSS_W-1:0] high_low_s3;
  logic [2*HALF_W-1:0] high_high_s3;
  logic [PRODUCT_W-1:0] round_s3;
  logic [SHIFT_W-1:0] shift_s3;
  logic [WORD_HALF_W-1:0] low_s4;
  logic carry_s4;
  logic [WORD_HALF_W-1:0] save_high_s4;
  logic [WORD_HALF_W-1:0] carry_high_s4;
  logic [SHIFT_W-1:0] shift_s4;
  logic signed [PRODUCT_W-1:0] rounded_s5;
  logic [SHIFT_W-1:0] shift_s5;
  logic [LANE_CLAMP_W-1:0] value_s6;

  // Combinational stage results
  logic [OPERAND_W-1:0] sum_low;
  logic [OPERAND_W-1:0] sum_high;
  logic [OPERAND_W-1:0] scale_low;
  logic [OPERAND_W-1:0] scale_high;
  half_save_t low_low_next;
  cross_save_t low_high_next;
  cross_save_t high_low_next;
  half_save_t high_high_next;
  logic [PRODUCT_W-1:0] round_next;
  logic [PRODUCT_W-1:0] term_product;
  logic [PRODUCT_W-1:0] term_low_high;
  logic [PRODUCT_W-1:0] term_high_low;
  logic [PRODUCT_W-1:0] first_save;
  logic [PRODUCT_W-1:0] first_carry;
  logic [PRODUCT_W-1:0] save_next;
  logic [PRODUCT_W-1:0] carry_next;
  logic [WORD_HALF_W:0] low_next;
  logic [QUARTER_W:0] quarter_low;
  logic [WORD_HALF_W-QUARTER_W-1:0] quarter_high_clear;
  logic [WORD_HALF_W-QUARTER_W-1:0] quarter_high_carry;
  logic [WORD_HALF_W-1:0] high_next;
  logic signed [PRODUCT_W-1:0] shifted;
  logic [LANE_CLAMP_W-1:0] value_next;

  // Advance the valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s0 <= in_valid & ~flush;
      valid_s1 <= valid_s0 & ~flush;
      valid_s2 <= valid_s1 & ~flush;
      valid_s3 <= valid_s2 & ~flush;
      valid_s4 <= valid_s3 & ~flush;
      valid_s5 <= valid_s4 & ~flush;
      valid_s6 <= valid_s5 & ~flush;
    end
  end

  // Capture operands
  always_ff @(posedge clk) begin
    if (in_valid) begin
      psum_s0  <= in_psum;
      param_s0 <= in_param;
    end
  end

  // Add bias
  always_ff @(posedge clk) begin
    if (valid_s0) begin
      sum_s1   <= psum_s0 + param_s0.bias;
      scale_s1 <= param_s0.scale;
      shift_s1 <= param_s0.shift;
    end
  end

  // Split the operands into a zero-extended low half and a signed high half
  assign sum_low = {1'b0, sum_s1[HALF_W-1:0]};
  assign sum_high = {sum_s1[PSUM_W-1], sum_s1[PSUM_W-1:HALF_W]};
  assign scale_low = {1'b0, scale_s1[HALF_W-1:0]};
  assign scale_high = {scale_s1[PSUM_W-1], scale_s1[PSUM_W-1:HALF_W]};

  // Reduce the four 16x16 partial products to carry-save pairs
  hn_post_multiply #(
      .WIDTH   (OPERAND_W),
      .RESULT_W(2 * HALF_W)
  ) u_low_low (
      .multiplicand (sum_low),
      .multiplier   (scale_low),
      .product_save (low_low_next.save),
      .product_carry(low_low_next.carry)
  );

  hn_post_multiply #(
      .WIDTH   (OPERAND_W),
      .RESULT_W(CROSS_W)
  ) u_low_high (
      .multiplicand (sum_low),
      .multiplier   (scale_high),
      .product_save (low_high_next.save),
      .product_carry(low_high_next.carry)
  );

  hn_post_multiply #(
      .WIDTH   (OPERAND_W),
      .RESULT_W(CROSS_W)
  ) u_high_low (
      .multiplicand (sum_high),
      .multiplier   (scale_low),
      .product_save (high_low_next.save),
      .product_carry(high_low_next.carry)
  );

  hn_post_multiply #(
      .WIDTH   (OPERAND_W),
      .RESULT_W(2 * HALF_W)
  ) u_high_high (
      .multiplicand (sum_high),
      .multiplier   (scale_high),
      .product_save (high_high_next.save),
      .product_carry(high_high_next.carry)
  );

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      low_low_s2   <= low_low_next;
      low_high_s2  <= low_high_next;
      high_low_s2  <= high_low_next;
      high_high_s2 <= high_high_next;
      shift_s2     <= shift_s1;
    end
  end

  // Resolve each partial product and decode the rounding constant
  assign round_next = (shift_s2 == '0) ? '0 : PRODUCT_W'(1) << (shift_s2 - 1'b1);

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      low_low_s3   <= low_low_s2.save + low_low_s2.carry;
      low_high_s3  <= low_high_s2.save + low_high_s2.carry;
      high_low_s3  <= high_low_s2.save + high_low_s2.carry;
      high_high_s3 <= high_high_s2.save + high_high_s2.carry;
      round_s3     <= round_next;
      shift_s3     <= shift_s2;
    end
  end

  // Compress the four terms to two, then add the low halves
  assign term_product = {high_high_s3, low_low_s3};
  assign term_low_high = PRODUCT_W'($signed(low_high_s3)) << HALF_W;
  assign term_high_low = PRODUCT_W'($signed(high_low_s3)) << HALF_W;
  assign first_save = term_product ^ term_low_high ^ term_high_low;
  assign first_carry = ((term_product & term_low_high) | (term_product & term_high_low)
      | (term_low_high & term_high_low)) << 1;
  assign save_next = first_save ^ first_carry ^ round_s3;
  assign carry_next = ((first_save & first_carry) | (first_save & round_s3)
      | (first_carry & round_s3)) << 1;
  assign low_next = (WORD_HALF_W + 1)'(save_next[WORD_HALF_W-1:0])
      + (WORD_HALF_W + 1)'(carry_next[WORD_HALF_W-1:0]);

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      low_s4        <= low_next[WORD_HALF_W-1:0];
      carry_s4      <= low_next[WORD_HALF_W];
      save_high_s4  <= save_next[PRODUCT_W-1:WORD_HALF_W];
      carry_high_s4 <= carry_next[PRODUCT_W-1:WORD_HALF_W];
      shift_s4      <= shift_s3;
    end
  end

  // Add the high halves with the low carry, wrapping at 64 bits. Synthesis builds ripple adders,
  // so the sum is split in two quarters and the upper one is formed for both carries and picked
  // by the lower one's carry out.
  assign quarter_low = (QUARTER_W + 1)'(save_high_s4[QUARTER_W-1:0])
      + (QUARTER_W + 1)'(carry_high_s4[QUARTER_W-1:0]) + (QUARTER_W + 1)'(carry_s4);
  assign quarter_high_clear = save_high_s4[WORD_HALF_W-1:QUARTER_W]
      + carry_high_s4[WORD_HALF_W-1:QUARTER_W];
  assign quarter_high_carry = save_high_s4[WORD_HALF_W-1:QUARTER_W]
      + carry_high_s4[WORD_HALF_W-1:QUARTER_W] + (WORD_HALF_W - QUARTER_W)'(1);
  assign high_next = {
    quarter_low[QUARTER_W] ? quarter_high_carry : quarter_high_clear, quarter_low[QUARTER_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      rounded_s5 <= {high_next, low_s4};
      shift_s5   <= shift_s4;
    end
  end

  // Shift and clamp to a range that saturates exactly like the full value after the residual add
  assign shifted = rounded_s5 >>> shift_s5;

  always_comb begin
    if (shifted > ClampMax) begin
      value_next = ClampMax[LANE_CLAMP_W-1:0];
    end else if (shifted < ClampMin) begin
      value_next = ClampMin[LANE_CLAMP_W-1:0];
    end else begin
      value_next = shifted[LANE_CLAMP_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      value_s6 <= value_next;
    end
  end

  // Drive outputs
  assign out_valid = valid_s6;
  assign out_value = value_s6;

endmodule
