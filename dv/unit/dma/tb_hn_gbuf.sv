// Global buffer unit testbench

module tb_hn_gbuf;
  import hn_pkg::*;

  localparam int Ports = gb_port_count(4);
  localparam int Cycles = 30_000;
  localparam int Regions = 4;
  localparam int WaitBound = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic       [   Ports-1:0]             port_req_valid;
  logic       [   Ports-1:0]             port_req_ready;
  hn_gb_req_t [   Ports-1:0]             port_req;
  logic       [   Ports-1:0]             port_rsp_valid;
  logic       [   Ports-1:0][WORD_W-1:0] port_rsp_data;
  logic       [GB_BANKS-1:0]             power_gbuf_sleep_req;
  logic       [GB_BANKS-1:0]             gbuf_power_awake;
  logic       [GB_BANKS-1:0]             gbuf_power_bank_demand;
  logic       [ GB_BANK_W:0]             gbuf_regs_access_count;

  hn_gbuf #(
      .PORTS(Ports)
  ) u_gbuf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_req_valid        (port_req_valid),
      .port_req_ready        (port_req_ready),
      .port_req              (port_req),
      .port_rsp_valid        (port_rsp_valid),
      .port_rsp_data         (port_rsp_data),
      .power_gbuf_sleep_req  (power_gbuf_sleep_req),
      .gbuf_power_awake      (gbuf_power_awake),
      .gbuf_power_bank_demand(gbuf_power_bank_demand),
      .gbuf_regs_access_count(gbuf_regs_access_count)
  );

  typedef struct {
    longint unsigned due;
    logic [63:0] data;
  } expect_t;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  logic [63:0] shadow[GB_BANKS][GB_ROWS];
  hn_region_t regions[Regions];
  expect_t expected[Ports][$];
  int waited[Ports];
  int wait_max = 0;
  longint unsigned reads = 0;
  longint unsigned writes = 0;
  longint unsigned accesses = 0;
  int load_pct = 60;
  int sleep_pct = 0;
  int bank_sleeps = 0;
  int granted_before = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL [%0d]: %s", cycle, message);
    end
  endfunction

  // Backdoor into the macro models
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_backdoor
    function automatic void poke(int row, logic [63:0] value);
      u_gbuf.g_bank[bank].u_sram.gen_column[0].u_macro.mem[row] = value[38:0];
      u_gbuf.g_bank[bank].u_sram.gen_column[1].u_macro.mem[row] = {14'b0, value[63:39]};
    endfunction
  end

  function automatic void buffer_poke(int bank, int row, logic [63:0] value);
    case (bank)
      0: g_backdoor[0].poke(row, value);
      1: g_backdoor[1].poke(row, value);
      2: g_backdoor[2].poke(row, value);
      3: g_backdoor[3].poke(row, value);
      4: g_backdoor[4].poke(row, value);
      5: g_backdoor[5].poke(row, value);
      6: g_backdoor[6].poke(row, value);
      default: g_backdoor[7].poke(row, value);
    endcase
  endfunction

  // Word i of a region, from the region formula
  function automatic void locate(hn_region_t region, int index, output int bank, output int row);
    int k;
    int low;
    int high;
    k = int'(region.bank_log2);
    low = index & ((1 << k) - 1);
    high = (index >> k) & ((1 << k) - 1);
    bank = int'(region.first_bank) | (low ^ high);
    row = (int'(region.base_row) + (index >> k)) % GB_ROWS;
  endfunction

  // In streaming mode port p < 8 uses bank p only
  bit streaming = 0;

  function automatic hn_gb_req_t random_request(int port);
    hn_gb_req_t request;
    int region;
    int words;
    if (streaming) begin
      int high = $urandom_range(7);
      int row = $urandom_range(int'(regions[0].row_count) / 8 - 1);
      request.write  = ($urandom_range(2) == 0);
      request.region = regions[0];
      request.index  = GB_INDEX_W'((row << 6) | (high << 3) | ((port % 8) ^ high));
      request.wdata  = {$urandom(), $urandom()};
      return request;
    end
    region = $urandom_range(Regions - 1);
    words = int'(regions[region].row_count) << regions[region].bank_log2;
    request.write = ($urandom_range(2) == 0);
    request.region = regions[region];
    request.index = GB_INDEX_W'($urandom_range(words - 1));
    request.wdata = {$urandom(), $urandom()};
    return request;
  endfunction

  // Requesters hold each request until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_req_valid <= '0;
      port_req <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (!port_req_valid[port] || port_req_ready[port]) begin
          port_req_valid[port] <= ($urandom_range(
              99
          ) < load_pct) && (!streaming || port < GB_BANKS);
          port_req[port] <= random_request(port);
        end
      end
    end
  end

  // Sleep idle banks at random; hold each request until acknowledged
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_gbuf_sleep_req <= '0;
    end else begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        if (gbuf_power_bank_demand[bank] && (!power_gbuf_sleep_req[bank] || u_gbuf.bank_sleep_ack[bank])) begin
          power_gbuf_sleep_req[bank] <= 1'b0;
        end else if (!power_gbuf_sleep_req[bank] && $urandom_range(999) < 10 * sleep_pct) begin
          power_gbuf_sleep_req[bank] <= 1'b1;
          bank_sleeps++;
        end
      end
    end
  end

  // Model accepted requests and check responses against the model
  always @(posedge clk) begin
    if (rst_n) begin
      int granted;
      bit [GB_BANKS-1:0] banks_used;
      cycle++;
      granted = 0;
      banks_used = '0;
      for (int port = 0; port < Ports; port++) begin
        if (port_rsp_valid[port]) begin
          if (expected[port].size() == 0) begin
            check(0, $sformatf("port %0d response without a read", port));
          end else begin
            expect_t head;
            head = expected[port].pop_front();
            check(head.due == cycle && port_rsp_data[port] === head.data, $sformatf(
                  "port %0d response %h at %0d, expected %h at %0d",
                  port,
                  port_rsp_data[port],
                  cycle,
                  head.data,
                  head.due
                  ));
          end
        end else if (expected[port].size() > 0 && expected[port][0].due <= cycle) begin
          check(0, $sformatf("port %0d response missing", port));
          void'(expected[port].pop_front());
        end
      end
      for (int port = 0; port < Ports; port++) begin
        if (port_req_valid[port] && port_req_ready[port]) begin
          int bank;
          int row;
          locate(port_req[port].region, int'(port_req[port].index), bank, row);
          if (banks_used[bank]) check(0, $sformatf("bank %0d taken twice in one cycle", bank));
          banks_used[bank] = 1'b1;
          if (!gbuf_power_awake[bank])
            check(0, $sformatf("bank %0d granted while not awake", bank));
          if (port_req[port].write) begin
            shadow[bank][row] = port_req[port].wdata;
            writes++;
          end else begin
            expect_t entry;
            entry.due  = cycle + longint'(GB_READ_LATENCY);
            entry.data = shadow[bank][row];
            expected[port].push_back(entry);
            reads++;
          end
          granted++;
          waited[port] = 0;
        end else if (port_req_valid[port]) begin
          waited[port]++;
          if (waited[port] > wait_max) wait_max = waited[port];
        end
      end
      accesses += longint'(granted);
      if (int'(gbuf_regs_access_count) != granted_before) begin
        check(0, $sformatf("access count %0d, %0d granted", gbuf_regs_access_count, granted_before
              ));
      end
      granted_before = granted;
    end
  end

  task automatic run(string phase, int cycles, int load, int sleep);
    longint unsigned start_accesses = accesses;
    $display("tb_hn_gbuf: %s, load %0d%%, sleep %0d", phase, load, sleep);
    load_pct  = load;
    sleep_pct = sleep;
    repeat (cycles) @(posedge clk);
    load_pct  = 0;
    sleep_pct = 0;
    repeat (40) @(posedge clk);
    $display("tb_hn_gbuf: %0d bank accesses, %0.2f per cycle", accesses - start_accesses,
             real'(accesses - start_accesses) / real'(cycles));
    for (int port = 0; port < Ports; port++)
      check(expected[port].size() == 0, $sformatf("port %0d reads lost", port));
  endtask

  initial begin
    for (int port = 0; port < Ports; port++) waited[port] = 0;
    regions[0] = '0;
    regions[0].bank_log2 = 2'd3;
    regions[0].row_count = 12'd64;
    regions[1] = '0;
    regions[1].bank_log2 = 2'd2;
    regions[1].first_bank = 3'd4;
    regions[1].base_row = 11'd100;
    regions[1].row_count = 12'd40;
    regions[2] = '0;
    regions[2].bank_log2 = 2'd1;
    regions[2].first_bank = 3'd2;
    regions[2].base_row = 11'd2000;
    regions[2].row_count = 12'd48;
    regions[3] = '0;
    regions[3].first_bank = 3'd6;
    regions[3].base_row = 11'd500;
    regions[3].row_count = 12'd30;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int row = 0; row < GB_ROWS; row++) begin
        automatic logic [63:0] value = {$urandom(), $urandom()};
        buffer_poke(bank, row, value);
        shadow[bank][row] = value;
      end
    end

    streaming = 1;
    run("one port per bank", Cycles / 10, 100, 0);
    check(real'(accesses) / real'(Cycles / 10) > 7.9,
          "one port per bank does not reach 8 accesses per cycle");
    streaming = 0;
    run("full load", Cycles, 100, 0);
    run("random load", Cycles, 30, 0);
    run("random load with bank sleep", Cycles, 10, 5);
    $display("tb_hn_gbuf: %0d sleep requests, %0d reads, %0d writes, longest wait %0d cycles",
             bank_sleeps, reads, writes, wait_max);
    check(bank_sleeps > 0, "no bank was put to sleep");
    check(wait_max < WaitBound, $sformatf("a request waited %0d cycles", wait_max));
    $display("tb_hn_gbuf: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
