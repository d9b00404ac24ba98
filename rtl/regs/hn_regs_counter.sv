// 64-bit event counter

module hn_regs_counter
  import hn_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   freeze,
    input  logic [AXIL_DATA_W-1:0] increment,
    input  logic                   read_lo,
    output logic [AXIL_DATA_W-1:0] value_lo,
    output logic [AXIL_DATA_W-1:0] hi_latched
);

  localparam int Width = AXIL_DATA_W;

  // The carry out of the low half reaches the high half one cycle later, so a
  // read of the low half adds the pending carry when it latches the high half
  logic [Width-1:0] low_q;
  logic [Width-1:0] high_q;
  logic carry_q;
  logic [Width-1:0] latched_q;
  logic [Width:0] low_sum;
  logic count_enable;

  assign count_enable = ~freeze;
  assign low_sum = {1'b0, low_q} + {1'b0, increment};

  // Count, with clear winning over an increment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= 1'b0;
    end else if (clear) begin
      low_q   <= '0;
      carry_q <= 1'b0;
    end else if (count_enable) begin
      low_q   <= low_sum[Width-1:0];
      carry_q <= low_sum[Width];
    end else begin
      carry_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
    end else if (clear) begin
      high_q <= '0;
    end else if (carry_q) begin
      high_q <= high_q + 1'b1;
    end
  end

  // Latch the high half on a low read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latched_q <= '0;
    end else if (read_lo) begin
      latched_q <= high_q + Width'(carry_q);
    end
  end

  assign value_lo   = low_q;
  assign hi_latched = latched_q;

endmodule
