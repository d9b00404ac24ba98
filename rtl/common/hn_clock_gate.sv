// Clock gate wrapper

module hn_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

`ifdef HN_SYNTH_ASAP7_ICG

  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(clk_gated),
      .ENA (enable),
      .SE  (test_enable),
      .CLK (clk)
  );

`else

  logic enable_latched;

  // Hold the enable while the clock is high so the gated clock never glitches
  always_latch begin
    if (!clk) begin
      enable_latched = enable | test_enable;
    end
  end

  assign clk_gated = clk & enable_latched;

`endif

endmodule
