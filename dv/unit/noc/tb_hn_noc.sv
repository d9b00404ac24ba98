// Network, feeder and weight path testbench

module tb_hn_noc;

  localparam int UnitCount = 6;
  localparam longint CycleLimit = 400000;

  logic clk;
  logic [UnitCount-1:0] unit_done;
  int unit_passed[UnitCount];
  int unit_failed[UnitCount];
  longint cycle_count;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Units under test
  tb_hn_mesh_unit #(
      .NAME       ("mesh4"),
      .MESH_DIM   (4),
      .LOCAL_PORTS(2),
      .LAYERS     (10)
  ) u_mesh4 (
      .clk   (clk),
      .done  (unit_done[0]),
      .passed(unit_passed[0]),
      .failed(unit_failed[0])
  );

  tb_hn_mesh_unit #(
      .NAME       ("mesh2"),
      .MESH_DIM   (2),
      .LOCAL_PORTS(2),
      .LAYERS     (10)
  ) u_mesh2 (
      .clk   (clk),
      .done  (unit_done[1]),
      .passed(unit_passed[1]),
      .failed(unit_failed[1])
  );

  tb_hn_mesh_unit #(
      .NAME       ("weight4"),
      .MESH_DIM   (4),
      .LOCAL_PORTS(1),
      .LAYERS     (10)
  ) u_weight4 (
      .clk   (clk),
      .done  (unit_done[2]),
      .passed(unit_passed[2]),
      .failed(unit_failed[2])
  );

  tb_hn_feeder_unit #(
      .NAME    ("feeders4"),
      .MESH_DIM(4),
      .LAYERS  (12)
  ) u_feeders4 (
      .clk   (clk),
      .done  (unit_done[3]),
      .passed(unit_passed[3]),
      .failed(unit_failed[3])
  );

  tb_hn_feeder_unit #(
      .NAME    ("feeders2"),
      .MESH_DIM(2),
      .LAYERS  (12)
  ) u_feeders2 (
      .clk   (clk),
      .done  (unit_done[4]),
      .passed(unit_passed[4]),
      .failed(unit_failed[4])
  );

  tb_hn_wpath_unit #(
      .NAME  ("wpath"),
      .LAYERS(12)
  ) u_wpath (
      .clk   (clk),
      .done  (unit_done[5]),
      .passed(unit_passed[5]),
      .failed(unit_failed[5])
  );

  // Wait for every unit, with a cycle watchdog
  initial begin
    int passed;
    int failed;
    cycle_count = 0;
    // Let every unit clear its done flag, which starts random
    @(posedge clk);
    while (unit_done !== '1 && cycle_count < CycleLimit) begin
      @(posedge clk);
      cycle_count++;
    end
    passed = 0;
    failed = 0;
    for (int unit = 0; unit < UnitCount; unit++) begin
      passed += unit_passed[unit];
      failed += unit_failed[unit];
    end
    if (unit_done !== '1) begin
      $display("tb_hn_noc: ERROR watchdog expired after %0d cycles, done %b", cycle_count,
               unit_done);
      failed++;
    end
    if (passed == 0) begin
      $display("tb_hn_noc: ERROR no test passed");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
