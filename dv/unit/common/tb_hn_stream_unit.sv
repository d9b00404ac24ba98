// FIFO and skid buffer test

module tb_hn_stream_unit #(
    parameter string NAME = "fifo",
    parameter bit USE_SKID = 1'b0,
    parameter int DEPTH = 4,
    parameter int RANDOM_CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int Width = 16;
  localparam int Capacity = USE_SKID ? 2 : DEPTH;
  localparam int LevelWidth = $clog2(DEPTH + 1);
  localparam int ThroughputWindow = 200;

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [Width-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [Width-1:0] out_data;
  logic [LevelWidth-1:0] level;

  // Device under test
  if (USE_SKID) begin : gen_skid
    hn_skid #(
        .WIDTH(Width)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign level = '0;
  end else begin : gen_fifo
    hn_fifo #(
        .WIDTH(Width),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .level    (level)
    );
  end

  logic [Width-1:0] model_q[$];
  int in_percent;
  int out_percent;
  int out_count;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%0t ERROR [%s] %s", $time, NAME, what);
    end
  endfunction

  // Score each cycle and choose the next inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (!USE_SKID) begin
        check(int'(level) == model_q.size(), $sformatf(
              "level %0d, model holds %0d", level, model_q.size()));
      end
      check(in_ready == (model_q.size() < Capacity), $sformatf(
            "in_ready %0b with %0d held", in_ready, model_q.size()));
      check(out_valid == (model_q.size() != 0), $sformatf(
            "out_valid %0b with %0d held", out_valid, model_q.size()));

      if (out_valid && out_ready) begin
        out_count++;
        if (model_q.size() != 0) begin
          check(out_data == model_q[0], $sformatf("out_data %h, expected %h", out_data, model_q[0]
                ));
          void'(model_q.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        model_q.push_back(in_data);
      end

      // Hold an offered word until it is taken
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99, 0) < in_percent);
        in_data  <= Width'($urandom);
      end
      out_ready <= ($urandom_range(99, 0) < out_percent);
    end
  end

  // Run the phases
  initial begin
    int first_count;

    done = 1'b0;
    passed = 0;
    failed = 0;
    out_count = 0;
    in_percent = 0;
    out_percent = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Run random traffic with changing backpressure
    $display("[%s] random traffic", NAME);
    for (int block = 0; block < RANDOM_CYCLES / 100; block++) begin
      in_percent  = $urandom_range(100, 10);
      out_percent = $urandom_range(100, 10);
      repeat (100) @(posedge clk);
    end

    // Reset under traffic
    $display("[%s] reset under traffic", NAME);
    in_percent  = 80;
    out_percent = 30;
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    // Fill to capacity, then drain
    $display("[%s] fill and drain", NAME);
    in_percent  = 100;
    out_percent = 0;
    repeat (Capacity + 4) @(posedge clk);
    check(!in_ready && (model_q.size() == Capacity), "not full after filling");
    in_percent  = 0;
    out_percent = 100;
    repeat (Capacity + 4) @(posedge clk);
    check(!out_valid && (model_q.size() == 0), "not empty after draining");

    // Measure throughput with no backpressure
    $display("[%s] throughput", NAME);
    in_percent  = 100;
    out_percent = 100;
    repeat (10) @(posedge clk);
    first_count = out_count;
    repeat (ThroughputWindow) @(posedge clk);
    check(out_count - first_count == ThroughputWindow, $sformatf(
          "throughput %0d words in %0d cycles", out_count - first_count, ThroughputWindow));

    in_percent = 0;
    repeat (Capacity + 4) @(posedge clk);
    $display("[%s] done: %0d passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  end

endmodule
