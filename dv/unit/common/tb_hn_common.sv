// Common library and memory wrapper testbench

module tb_hn_common;

  localparam int UnitCount = 9;
  localparam longint CycleLimit = 100000;

  logic clk;
  logic [UnitCount-1:0] unit_done;
  int unit_passed[UnitCount];
  int unit_failed[UnitCount];
  longint cycle_count;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Units under test
  tb_hn_stream_unit #(
      .NAME    ("fifo4"),
      .USE_SKID(1'b0),
      .DEPTH   (4)
  ) u_fifo4 (
      .clk   (clk),
      .done  (unit_done[0]),
      .passed(unit_passed[0]),
      .failed(unit_failed[0])
  );

  tb_hn_stream_unit #(
      .NAME    ("fifo3"),
      .USE_SKID(1'b0),
      .DEPTH   (3)
  ) u_fifo3 (
      .clk   (clk),
      .done  (unit_done[1]),
      .passed(unit_passed[1]),
      .failed(unit_failed[1])
  );

  tb_hn_stream_unit #(
      .NAME    ("fifo2"),
      .USE_SKID(1'b0),
      .DEPTH   (2)
  ) u_fifo2 (
      .clk   (clk),
      .done  (unit_done[2]),
      .passed(unit_passed[2]),
      .failed(unit_failed[2])
  );

  tb_hn_stream_unit #(
      .NAME    ("skid"),
      .USE_SKID(1'b1),
      .DEPTH   (2)
  ) u_skid (
      .clk   (clk),
      .done  (unit_done[3]),
      .passed(unit_passed[3]),
      .failed(unit_failed[3])
  );

  tb_hn_rr_arb_unit #(
      .NAME("arb4"),
      .N   (4)
  ) u_arb4 (
      .clk   (clk),
      .done  (unit_done[4]),
      .passed(unit_passed[4]),
      .failed(unit_failed[4])
  );

  tb_hn_rr_arb_unit #(
      .NAME("arb5"),
      .N   (5)
  ) u_arb5 (
      .clk   (clk),
      .done  (unit_done[5]),
      .passed(unit_passed[5]),
      .failed(unit_failed[5])
  );

  tb_hn_sram_sp_unit #(
      .NAME("sram")
  ) u_sram (
      .clk   (clk),
      .done  (unit_done[6]),
      .passed(unit_passed[6]),
      .failed(unit_failed[6])
  );

  tb_hn_rf_1r1w_unit #(
      .NAME("rf")
  ) u_rf (
      .clk   (clk),
      .done  (unit_done[7]),
      .passed(unit_passed[7]),
      .failed(unit_failed[7])
  );

  tb_hn_clock_unit #(
      .NAME("clock")
  ) u_clock (
      .clk   (clk),
      .done  (unit_done[8]),
      .passed(unit_passed[8]),
      .failed(unit_failed[8])
  );

  // Stop a hung run
  initial begin
    cycle_count = 0;
    while (cycle_count < CycleLimit) begin
      @(posedge clk);
      cycle_count++;
    end
    $fatal(1, "tb_hn_common: watchdog expired after %0d cycles", CycleLimit);
  end

  // Report once every unit is done
  initial begin
    int passed;
    int failed;

    wait (unit_done === '1);
    repeat (2) @(posedge clk);
    passed = 0;
    failed = 0;
    for (int unit = 0; unit < UnitCount; unit++) begin
      passed += unit_passed[unit];
      failed += unit_failed[unit];
    end
    $display("tb_hn_common: %0d cycles", cycle_count);
    $display("tb_hn_common: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_hn_common: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
