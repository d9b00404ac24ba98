// Clock gate and reset synchronizer test

module tb_hn_clock_unit #(
    parameter string NAME = "clock",
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  logic enable;
  logic test_enable;
  logic clk_gated;
  logic rst_n_async;
  logic rst_n_sync;

  // Devices under test
  hn_clock_gate u_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .clk_gated  (clk_gated)
  );

  hn_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  int gated_edges;
  int expected_edges;
  bit gate_expected;
  bit running;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%0t ERROR [%s] %s", $time, NAME, what);
    end
  endfunction

  // Count gated clock edges, so a glitch shows as an extra edge
  always @(posedge clk_gated) begin
    gated_edges++;
  end

  // Predict each gated edge from the enables held through the low phase
  always @(posedge clk) begin
    gate_expected = enable | test_enable;
    if (gate_expected) begin
      expected_edges++;
    end
    #1;
    if (running) begin
      check(clk_gated == gate_expected, $sformatf(
            "gated clock %0b, expected %0b", clk_gated, gate_expected));
    end
  end

  always @(negedge clk) begin
    #1;
    if (running) begin
      check(clk_gated == 1'b0, "gated clock high while the clock is low");
    end
  end

  // Move the enables between clock edges, in both phases
  initial begin
    enable = 1'b0;
    test_enable = 1'b0;
    forever begin
      @(clk);
      repeat ($urandom_range(4, 1)) #1;
      enable = ($urandom_range(1, 0) == 1);
      if ($urandom_range(9, 0) == 0) begin
        test_enable = !test_enable;
      end
    end
  end

  // Run the phases
  initial begin
    int release_edges;

    done = 1'b0;
    passed = 0;
    failed = 0;
    gated_edges = 0;
    expected_edges = 0;
    running = 1'b0;
    rst_n_async = 1'b0;
    repeat (2) @(posedge clk);

    // Gate the clock with random enables
    $display("[%s] clock gate", NAME);
    @(negedge clk);
    gated_edges = 0;
    expected_edges = 0;
    running = 1'b1;
    repeat (CYCLES) @(posedge clk);
    #2;
    running = 1'b0;
    check(gated_edges == expected_edges, $sformatf(
          "%0d gated edges, expected %0d", gated_edges, expected_edges));

    // Assert the reset between edges and check the release takes two edges
    $display("[%s] reset synchronizer", NAME);
    for (int trial = 0; trial < 50; trial++) begin
      @(posedge clk);
      repeat ($urandom_range(8, 1)) #1;
      rst_n_async = 1'b0;
      #1;
      check(rst_n_sync == 1'b0, "reset not asserted at once");
      repeat ($urandom_range(3, 1)) @(posedge clk);
      repeat ($urandom_range(8, 1)) #1;
      rst_n_async   = 1'b1;
      release_edges = 0;
      while (release_edges < 4 && !rst_n_sync) begin
        @(posedge clk);
        #1;
        release_edges++;
      end
      check(release_edges == 2, $sformatf("reset released after %0d edges", release_edges));
    end

    $display("[%s] done: %0d passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  end

endmodule
