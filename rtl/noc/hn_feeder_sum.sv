// Four-level running sum of a loop nest

module hn_feeder_sum #(
    parameter int WIDTH = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        load,
    input  logic [WIDTH-1:0]            load_value,
    input  logic [      3:0][WIDTH-1:0] stride,
    input  logic                        advance,
    input  logic [      1:0]            advance_level,
    output logic [WIDTH-1:0]            value
);

  // Level k holds the base plus every term of levels k and above
  logic [3:0][WIDTH-1:0] level_sum_q;
  logic [3:0][WIDTH-1:0] level_step;
  logic [WIDTH-1:0] step_sum;

  // Add each level's stride in parallel, then pick the advancing one
  always_comb begin
    for (int level = 0; level < 4; level++) begin
      level_step[level] = level_sum_q[level] + stride[level];
    end
    step_sum = level_step[advance_level];
  end

  // Restart the levels inside the advancing one from its new sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_sum_q <= '0;
    end else if (load || advance) begin
      for (int level = 0; level < 4; level++) begin
        if (load) begin
          level_sum_q[level] <= load_value;
        end else if (level <= 32'(advance_level)) begin
          level_sum_q[level] <= step_sum;
        end
      end
    end
  end

  assign value = level_sum_q[0];

endmodule
