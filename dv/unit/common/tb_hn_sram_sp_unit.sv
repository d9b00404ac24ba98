// Single-port SRAM wrapper test

module tb_hn_sram_sp_unit #(
    parameter string NAME = "sram",
    parameter int RANDOM_CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int Rows = 2048;
  localparam int Width = 64;
  localparam int AddrWidth = $clog2(Rows);
  localparam int ReadLatency = 2;
  localparam int HandshakeLimit = 16;
  localparam int RetentionRows = 64;
  localparam int HotRows = 256;
  localparam int SleepLatency = 3;
  localparam int WakeLatency = 5;

  typedef enum {
    ModelAwake,
    ModelEntering,
    ModelAsleep,
    ModelWaking
  } power_model_e;

  typedef struct {
    longint due;
    logic [AddrWidth-1:0] addr;
    bit known;
    logic [Width-1:0] data;
  } read_t;

  logic rst_n;
  logic req;
  logic write;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0] wdata;
  logic rdata_valid;
  logic [Width-1:0] rdata;
  logic sleep_req;
  logic sleep_ack;
  logic awake;

  // Device under test
  hn_sram_sp #(
      .ROWS (Rows),
      .WIDTH(Width)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .write      (write),
      .addr       (addr),
      .wdata      (wdata),
      .rdata_valid(rdata_valid),
      .rdata      (rdata),
      .sleep_req  (sleep_req),
      .sleep_ack  (sleep_ack),
      .awake      (awake)
  );

  logic [Width-1:0] model_mem[Rows];
  bit model_written[Rows];
  read_t pending_q[$];
  longint cycle;

  // Stimulus controls
  int req_percent;
  int write_percent;
  bit random_sleep;
  int sleep_percent;
  int sleep_hold_limit;
  logic sleep_command;
  bit hot_rows;
  bit directed;
  logic directed_write;
  logic [AddrWidth-1:0] directed_addr;
  logic [Width-1:0] directed_data;
  bit directed_pending;

  int sleep_hold;
  int sleep_wait;
  int wake_wait;
  int reads_checked;
  int sleep_latency;
  int wake_latency;
  int sleep_count;
  int wake_count;
  power_model_e power_model;
  int power_model_left;
  int entries_overridden;
  int wakes_overridden;
  logic sleep_ack_seen;
  logic awake_seen;
  bit blocked_probe;
  logic req_is_probe;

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
      return AddrWidth'($urandom_range(HotRows - 1, 0));
    end
    return AddrWidth'($urandom_range(Rows - 1, 0));
  endfunction

  // Score each cycle and choose the next inputs
  always @(posedge clk) begin
    // Record a write of the cycle that just ended, which reaches the macro even in reset
    if (req && write && !req_is_probe) begin
      model_mem[addr] = wdata;
      model_written[addr] = 1'b1;
    end

    if (!rst_n) begin
      pending_q.delete();
      req <= 1'b0;
      req_is_probe <= 1'b0;
      write <= 1'b0;
      sleep_req <= 1'b0;
      sleep_hold <= 0;
      sleep_wait <= 0;
      wake_wait <= 0;
      sleep_ack_seen <= 1'b0;
      awake_seen <= 1'b1;
      power_model <= ModelAwake;
      power_model_left <= 0;
      cycle <= 0;
    end else begin
      bit may_access;

      // Check read data against the model and its due cycle
      if (rdata_valid) begin
        if (pending_q.size() == 0) begin
          check(1'b0, "read data with no read outstanding");
        end else begin
          read_t expected;
          expected = pending_q.pop_front();
          check(expected.due == cycle, $sformatf(
                "read of row %0d arrived at %0d, due %0d", expected.addr, cycle, expected.due));
          if (expected.known) begin
            check(rdata == expected.data, $sformatf(
                  "row %0d read %h, expected %h", expected.addr, rdata, expected.data));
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

      // Check the handshake outputs against the model
      check(!(sleep_ack && awake), "sleep_ack and awake together");
      check(awake == (power_model == ModelAwake) && sleep_ack == (power_model == ModelAsleep),
            $sformatf(
            "awake %b and sleep_ack %b in model state %s", awake, sleep_ack, power_model.name()));

      // Advance the model, which finishes every started entry or wake
      unique case (power_model)
        ModelAwake: begin
          if (sleep_req) begin
            power_model <= ModelEntering;
            power_model_left <= SleepLatency - 1;
          end
        end
        ModelEntering: begin
          entries_overridden <= entries_overridden + int'(!sleep_req && power_model_left == 1);
          power_model_left   <= power_model_left - 1;
          if (power_model_left == 1) begin
            power_model <= ModelAsleep;
          end
        end
        ModelAsleep: begin
          if (!sleep_req) begin
            power_model <= ModelWaking;
            power_model_left <= WakeLatency - 1;
          end
        end
        ModelWaking: begin
          wakes_overridden <= wakes_overridden + int'(sleep_req && power_model_left == 1);
          power_model_left <= power_model_left - 1;
          if (power_model_left == 1) begin
            power_model <= ModelAwake;
          end
        end
      endcase

      // Measure each handshake from the request level it follows
      sleep_wait <= (sleep_req && !sleep_ack) ? sleep_wait + 1 : 0;
      wake_wait <= (!sleep_req && !awake) ? wake_wait + 1 : 0;
      sleep_ack_seen <= sleep_ack;
      awake_seen <= awake;
      if (sleep_ack && !sleep_ack_seen) begin
        sleep_latency <= sleep_wait;
        sleep_count   <= sleep_count + 1;
      end
      if (awake && !awake_seen) begin
        wake_latency <= wake_wait;
        wake_count   <= wake_count + 1;
      end
      if (sleep_wait > HandshakeLimit) begin
        check(1'b0, "sleep not acknowledged in time");
      end
      if (wake_wait > HandshakeLimit) begin
        check(1'b0, "not awake in time after the wake request");
      end

      // Record a read of the cycle that just ended
      if (req && !write && !req_is_probe) begin
        pending_q.push_back('{due: cycle + longint'(ReadLatency), addr: addr,
                            known: model_written[addr], data: model_mem[addr]});
      end

      // Access only where the wrapper stays awake through the next cycle
      may_access = awake && !sleep_req;
      req_is_probe <= blocked_probe;
      if (blocked_probe) begin
        req   <= 1'b1;
        write <= directed_write;
        addr  <= directed_addr;
        wdata <= directed_data;
      end else if (directed) begin
        req   <= may_access && directed_pending;
        write <= directed_write;
        addr  <= directed_addr;
        wdata <= directed_data;
      end else begin
        req   <= may_access && ($urandom_range(99, 0) < req_percent);
        write <= ($urandom_range(99, 0) < write_percent);
        addr  <= pick_addr();
        wdata <= {$urandom, $urandom};
      end

      // Toggle sleep at random, holding each request a while
      if (!random_sleep) begin
        sleep_req <= sleep_command;
      end else if (sleep_hold > 0) begin
        sleep_hold <= sleep_hold - 1;
      end else if ($urandom_range(99, 0) < sleep_percent) begin
        sleep_req  <= !sleep_req;
        sleep_hold <= $urandom_range(sleep_hold_limit, 0);
      end
      cycle <= cycle + 1;
    end
  end

  // Issue one directed access when the wrapper can take it
  task automatic directed_access(input logic is_write, input logic [AddrWidth-1:0] row,
                                 input logic [Width-1:0] data);
    directed_write = is_write;
    directed_addr = row;
    directed_data = data;
    directed_pending = 1'b1;
    do begin
      @(posedge clk);
    end while (!(req && directed_addr == row && write == is_write));
    directed_pending = 1'b0;
  endtask

  // Run the phases
  initial begin
    logic [Width-1:0] pattern[RetentionRows];
    int wait_cycles;
    int handshakes;

    done = 1'b0;
    passed = 0;
    failed = 0;
    reads_checked = 0;
    sleep_count = 0;
    wake_count = 0;
    entries_overridden = 0;
    wakes_overridden = 0;
    sleep_percent = 0;
    sleep_hold_limit = 0;
    req_percent = 0;
    write_percent = 0;
    random_sleep = 1'b0;
    sleep_command = 1'b0;
    blocked_probe = 1'b0;
    hot_rows = 1'b0;
    directed = 1'b0;
    directed_pending = 1'b0;
    directed_write = 1'b0;
    directed_addr = '0;
    directed_data = '0;
    for (int row = 0; row < Rows; row++) begin
      model_written[row] = 1'b0;
    end

    // Assert reset on a falling edge, which the wrapper's flops need before the first clock edge
    // when reset starts low
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(awake && !sleep_ack, "not awake after reset");

    // Fill the hot rows so that most reads can be compared
    $display("[%s] fill", NAME);
    directed = 1'b1;
    for (int row = 0; row < HotRows; row++) begin
      directed_access(1'b1, AddrWidth'(row), {$urandom, $urandom});
    end
    directed = 1'b0;

    // Run random reads and writes, awake throughout
    $display("[%s] random access", NAME);
    for (int block = 0; block < RANDOM_CYCLES / 200; block++) begin
      req_percent = $urandom_range(100, 20);
      write_percent = $urandom_range(70, 20);
      hot_rows = ($urandom_range(3, 0) != 0);
      repeat (100) @(posedge clk);
    end

    // Run random access with sleep and wake between
    $display("[%s] random access with sleep", NAME);
    random_sleep = 1'b1;
    for (int block = 0; block < RANDOM_CYCLES / 200; block++) begin
      req_percent = $urandom_range(100, 20);
      write_percent = $urandom_range(70, 20);
      hot_rows = ($urandom_range(3, 0) != 0);

      // Alternate long sleep periods with pulses that change level during an entry or a wake
      if (block % 2 == 0) begin
        sleep_percent = 2;
        sleep_hold_limit = 40;
      end else begin
        sleep_percent = $urandom_range(60, 10);
        sleep_hold_limit = $urandom_range(WakeLatency + 1, 0);
      end
      repeat (100) @(posedge clk);
    end
    random_sleep  = 1'b0;
    sleep_command = 1'b0;
    req_percent   = 0;
    wait_cycles   = 0;
    while (!awake && wait_cycles < 4 * HandshakeLimit) begin
      @(posedge clk);
      wait_cycles++;
    end

    // Write a pattern, sleep, wake, and read it back
    $display("[%s] retention through sleep", NAME);
    directed = 1'b1;
    for (int row = 0; row < RetentionRows; row++) begin
      pattern[row] = {$urandom, $urandom};
      directed_access(1'b1, AddrWidth'(row * 29 + 3), pattern[row]);
    end
    handshakes = sleep_count;
    sleep_command = 1'b1;
    wait_cycles = 0;

    // Wait for this handshake's own latency, which is recorded one edge after sleep_ack rises
    while (sleep_count == handshakes && wait_cycles < 4 * HandshakeLimit) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(sleep_ack && !awake && sleep_count == handshakes + 1, "sleep not acknowledged");
    check(sleep_latency == SleepLatency, $sformatf(
          "sleep acknowledged after %0d cycles, expected %0d", sleep_latency, SleepLatency));
    repeat (10) @(posedge clk);

    // Drive accesses into the sleeping wrapper with its checker off; they must not land
    $display("[%s] blocked access while asleep", NAME);
    $assertoff;
    directed_write = 1'b1;
    directed_addr  = AddrWidth'(3);
    directed_data  = ~pattern[0];
    blocked_probe  = 1'b1;
    repeat (4) @(posedge clk);
    directed_write = 1'b0;
    repeat (4) @(posedge clk);
    blocked_probe = 1'b0;
    repeat (2) @(posedge clk);
    $asserton;
    repeat (40) @(posedge clk);
    check(sleep_ack && !awake && !rdata_valid, "left sleep while requested");
    handshakes = wake_count;
    sleep_command = 1'b0;
    wait_cycles = 0;
    while (wake_count == handshakes && wait_cycles < 4 * HandshakeLimit) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(awake && !sleep_ack && wake_count == handshakes + 1, "did not wake");
    check(wake_latency == WakeLatency, $sformatf(
          "awake after %0d cycles, expected %0d", wake_latency, WakeLatency));
    for (int row = 0; row < RetentionRows; row++) begin
      directed_access(1'b0, AddrWidth'(row * 29 + 3), '0);
    end
    directed = 1'b0;
    repeat (ReadLatency + 4) @(posedge clk);
    check(pending_q.size() == 0, "reads left outstanding");
    check(model_mem[3] == pattern[0], "model lost the retention pattern");

    // Reset under traffic, with a write in flight
    $display("[%s] reset under traffic", NAME);
    req_percent   = 80;
    write_percent = 50;
    repeat (30) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(awake && !rdata_valid, "reset left a read or sleep behind");
    repeat (400) @(posedge clk);
    req_percent = 0;
    repeat (ReadLatency + 4) @(posedge clk);

    check(reads_checked > 1000, $sformatf("only %0d reads compared", reads_checked));
    check(entries_overridden >= 10 && wakes_overridden >= 10, $sformatf(
          "only %0d entries and %0d wakes finished against a changed request",
          entries_overridden,
          wakes_overridden
          ));
    $display(
        "[%s] done: %0d passed, %0d failed, %0d reads compared, %0d sleeps, %0d entries and %0d wakes against a changed request",
        NAME, passed, failed, reads_checked, sleep_count, entries_overridden, wakes_overridden);
    done = 1'b1;
  end

endmodule
