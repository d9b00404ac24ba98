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
  localparam int CROSS_W = HALF_W * 2 + 1;
  localparam int MID_W = CROSS_W + 1;
  localparam logic signed [PRODUCT_W-1:0] ClampMax = PRODUCT_W'((1 << (LANE_CLAMP_W - 1)) - 1);
  localparam logic signed [PRODUCT_W-1:0] ClampMin = -PRODUCT_W'(1 << (LANE_CLAMP_W - 1));

  // Stage valids
  logic valid_s0;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;

  // Stage data
  logic [PSUM_W-1:0] psum_s0;
  hn_post_param_t param_s0;
  logic [PSUM_W-1:0] sum_s1;
  logic [PSUM_W-1:0] scale_s1;
  logic [SHIFT_W-1:0] shift_s1;
  logic [2*HALF_W-1:0] low_low_s2;
  logic signed [CROSS_W-1:0] low_high_s2;
  logic signed [CROSS_W-1:0] high_low_s2;
  logic signed [2*HALF_W-1:0] high_high_s2;
  logic [SHIFT_W-1:0] shift_s2;
  logic [2*HALF_W-1:0] low_low_s3;
  logic signed [MID_W-1:0] middle_s3;
  logic signed [2*HALF_W-1:0] high_high_s3;
  logic [PRODUCT_W-1:0] round_s3;
  logic [SHIFT_W-1:0] shift_s3;
  logic signed [PRODUCT_W-1:0] rounded_s4;
  logic [SHIFT_W-1:0] shift_s4;
  logic [LANE_CLAMP_W-1:0] value_s5;

  // Combinational stage results
  logic [2*HALF_W-1:0] low_low_next;
  logic signed [CROSS_W-1:0] low_high_next;
  logic signed [CROSS_W-1:0] high_low_next;
  logic signed [2*HALF_W-1:0] high_high_next;
  logic signed [MID_W-1:0] middle_next;
  logic [PRODUCT_W-1:0] round_next;
  logic signed [PRODUCT_W-1:0] rounded_next;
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
    end else begin
      valid_s0 <= in_valid & ~flush;
      valid_s1 <= valid_s0 & ~flush;
      valid_s2 <= valid_s1 & ~flush;
      valid_s3 <= valid_s2 & ~flush;
      valid_s4 <= valid_s3 & ~flush;
      valid_s5 <= valid_s4 & ~flush;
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

  // Form partial products
  assign low_low_next = sum_s1[HALF_W-1:0] * scale_s1[HALF_W-1:0];
  assign low_high_next = CROSS_W'($signed(
      {1'b0, sum_s1[HALF_W-1:0]}
  )) * CROSS_W'($signed(
      scale_s1[PSUM_W-1:HALF_W]
  ));
  assign high_low_next = CROSS_W'($signed(
      sum_s1[PSUM_W-1:HALF_W]
  )) * CROSS_W'($signed(
      {1'b0, scale_s1[HALF_W-1:0]}
  ));
  assign high_high_next = (2 * HALF_W)'($signed(
      sum_s1[PSUM_W-1:HALF_W]
  )) * (2 * HALF_W)'($signed(
      scale_s1[PSUM_W-1:HALF_W]
  ));

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      low_low_s2   <= low_low_next;
      low_high_s2  <= low_high_next;
      high_low_s2  <= high_low_next;
      high_high_s2 <= high_high_next;
      shift_s2     <= shift_s1;
    end
  end

  // Sum the cross terms and decode the rounding constant
  assign middle_next = MID_W'(low_high_s2) + MID_W'(high_low_s2);
  assign round_next  = (shift_s2 == '0) ? '0 : PRODUCT_W'(1) << (shift_s2 - 1'b1);

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      low_low_s3   <= low_low_s2;
      middle_s3    <= middle_next;
      high_high_s3 <= high_high_s2;
      round_s3     <= round_next;
      shift_s3     <= shift_s2;
    end
  end

  // Assemble the product with the rounding constant, wrapping at 64 bits
  assign rounded_next = {high_high_s3, low_low_s3} + (PRODUCT_W'(middle_s3) <<< HALF_W) + round_s3;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      rounded_s4 <= rounded_next;
      shift_s4   <= shift_s3;
    end
  end

  // Shift and clamp to a range that saturates exactly like the full value after the residual add
  assign shifted = rounded_s4 >>> shift_s4;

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
    if (valid_s4) begin
      value_s5 <= value_next;
    end
  end

  // Drive outputs
  assign out_valid = valid_s5;
  assign out_value = value_s5;

endmodule
