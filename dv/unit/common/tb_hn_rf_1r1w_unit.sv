// Register file wrapper test

module tb_hn_rf_1r1w_unit #(
    parameter string NAME = "rf",
    parameter int RANDOM_CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int Rows = 512;
  localparam int Width = 128;
  localparam int AddrWidth = $clog2(Rows);
  localparam int ReadLatency = 2;

  typedef struct {
    longint due;
    logic [AddrWidth-1:0] addr;
    bit known;
    logic [Width-1:0] data;
  } read_t;

  logic rst_n;
  logic wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic rd_valid;
  logic [Width-1:0] rd_data;

  // Device under test
  hn_rf_1r1w #(
      .ROWS (Rows),
      .WIDTH(Width)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_valid(rd_valid),
      .rd_data (rd_data)
  );

  logic [Width-1:0] model_mem[Rows];
  bit model_written[Rows];
  read_t pending_q[$];
  longint cycle;
  int write_percent;
  int read_percent;
  bit hot_rows;
  int reads_checked;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%0t ERROR [%s] %s", $time, NAME, what);
    end
  endfunction

  function automatic logic [AddrWidth-1:0] pick_addr();
    if (hot_rows) begin
      // Spread a few rows over every bank
      return AddrWidth'($urandom_range(3, 0) * 128 + $urandom_range(3, 0));
    end
    return AddrWidth'($urandom_range(Rows - 1, 0));
  endfunction

  // Score each cycle and choose the next inputs
  always @(posedge clk) begin
    logic [AddrWidth-1:0] next_rd_addr;
    logic [AddrWidth-1:0] next_wr_addr;
    logic next_rd_en;
    logic next_wr_en;

    // Record a read of the cycle that just ended, before its write lands
    if (rst_n && rd_en) begin
      pending_q.push_back('{due: cycle + longint'(ReadLatency), addr: rd_addr,
                          known: model_written[rd_addr], data: model_mem[rd_addr]});
    end
    if (wr_en) begin
      model_mem[wr_addr] = wr_data;
      model_written[wr_addr] = 1'b1;
    end

    if (!rst_n) begin
      pending_q.delete();
      wr_en <= 1'b0;
      rd_en <= 1'b0;
      cycle <= 0;
    end else begin
      // Check read data against the model and its due cycle
      if (rd_valid) begin
        if (pending_q.size() == 0) begin
          check(1'b0, "read data with no read outstanding");
        end else begin
          read_t expected;
          expected = pending_q.pop_front();
          check(expected.due == cycle, $sformatf(
                "read of row %0d arrived at %0d, due %0d", expected.addr, cycle, expected.due));
          if (expected.known) begin
            check(rd_data == expected.data, $sformatf(
                  "row %0d read %h, expected %h", expected.addr, rd_data, expected.data));
            reads_checked++;
          end
        end
      end else if (pending_q.size() != 0) begin
        check(pending_q[0].due > cycle, $sformatf(
              "read of row %0d missing at %0d", pending_q[0].addr, cycle));
        if (pending_q[0].due <= cycle) begin
          void'(pending_q.pop_front());
        end
      end

      // Keep a read away from the row written in the same cycle
      next_wr_en   = ($urandom_range(99, 0) < write_percent);
      next_rd_en   = ($urandom_range(99, 0) < read_percent);
      next_wr_addr = pick_addr();
      next_rd_addr = pick_addr();
      if (next_wr_en && next_rd_en && next_rd_addr == next_wr_addr) begin
        next_rd_addr = next_wr_addr + 1'b1;
      end
      wr_en   <= next_wr_en;
      rd_en   <= next_rd_en;
      wr_addr <= next_wr_addr;
      rd_addr <= next_rd_addr;
      wr_data <= {$urandom, $urandom, $urandom, $urandom};
      cycle   <= cycle + 1;
    end
  end

  // Run the phases
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    reads_checked = 0;
    write_percent = 0;
    read_percent = 0;
    hot_rows = 1'b0;
    for (int row = 0; row < Rows; row++) begin
      model_written[row] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Run random reads and writes on both ports
    $display("[%s] random access", NAME);
    for (int block = 0; block < RANDOM_CYCLES / 100; block++) begin
      write_percent = $urandom_range(100, 10);
      read_percent = $urandom_range(100, 10);
      hot_rows = ($urandom_range(1, 0) == 1);
      repeat (100) @(posedge clk);
    end

    // Reset under traffic
    $display("[%s] reset under traffic", NAME);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    write_percent = 60;
    read_percent  = 60;
    repeat (400) @(posedge clk);

    write_percent = 0;
    read_percent  = 0;
    repeat (ReadLatency + 4) @(posedge clk);
    check(pending_q.size() == 0, "reads left outstanding");
    check(reads_checked > 1000, $sformatf("only %0d reads compared", reads_checked));
    $display("[%s] done: %0d passed, %0d failed, %0d reads compared", NAME, passed, failed,
             reads_checked);
    done = 1'b1;
  end

endmodule
