// Round-robin arbiter test

module tb_hn_rr_arb_unit #(
    parameter string NAME = "arb",
    parameter int N = 4,
    parameter int RANDOM_CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;

  // Device under test
  hn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  int next_first;
  int req_percent;
  int advance_percent;
  int grant_count[N];

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%0t ERROR [%s] %s", $time, NAME, what);
    end
  endfunction

  // Expected grant: the first requester at or after the round-robin pointer
  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] request, input int first);
    logic [N-1:0] result = '0;
    for (int offset = 0; offset < N; offset++) begin
      int index = (first + offset) % N;
      if (request[index]) begin
        result[index] = 1'b1;
        break;
      end
    end
    return result;
  endfunction

  // Score each cycle and choose the next inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      next_first <= 0;
      req <= '0;
      advance <= 1'b0;
    end else begin
      logic [N-1:0] expected;
      expected = expected_grant(req, next_first);
      check(grant == expected, $sformatf("req %b grant %b, expected %b", req, grant, expected));

      if (advance && (req != '0)) begin
        for (int index = 0; index < N; index++) begin
          if (expected[index]) begin
            next_first <= (index + 1) % N;
            grant_count[index]++;
          end
        end
      end

      for (int index = 0; index < N; index++) begin
        req[index] <= ($urandom_range(99, 0) < req_percent);
      end
      advance <= ($urandom_range(99, 0) < advance_percent);
    end
  end

  // Run the phases
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    req_percent = 0;
    advance_percent = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Run random requests and grants
    $display("[%s] random requests", NAME);
    for (int block = 0; block < RANDOM_CYCLES / 100; block++) begin
      req_percent = $urandom_range(100, 5);
      advance_percent = $urandom_range(100, 20);
      repeat (100) @(posedge clk);
    end

    // Reset under traffic
    $display("[%s] reset under traffic", NAME);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // Hold every request and check each requester gets an equal share
    $display("[%s] fairness", NAME);
    req_percent = 100;
    advance_percent = 100;
    repeat (4) @(posedge clk);
    for (int index = 0; index < N; index++) begin
      grant_count[index] = 0;
    end
    repeat (N * 50) @(posedge clk);
    for (int index = 0; index < N; index++) begin
      check(grant_count[index] >= 49 && grant_count[index] <= 51, $sformatf(
            "requester %0d got %0d of %0d grants", index, grant_count[index], N * 50));
    end

    req_percent = 0;
    repeat (4) @(posedge clk);
    $display("[%s] done: %0d passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  end

endmodule
