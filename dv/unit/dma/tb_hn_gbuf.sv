// Global buffer unit testbench

module tb_hn_gbuf;
  import hn_pkg::*;

  localparam int Ports = gb_port_count(4);
  localparam int Cycles = 30_000;
  localparam int Regions = 4;
  localparam int WaitBound = 64;
  localparam int MacroBits = 39;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic             [   Ports-1:0]             port_req_valid;
  logic             [   Ports-1:0]             port_req_ready;
  hn_gb_req_t       [   Ports-1:0]             port_req;
  logic             [   Ports-1:0]             port_rsp_valid;
  logic             [   Ports-1:0][WORD_W-1:0] port_rsp_data;
  logic             [   Ports-1:0]             port_rsp_error;
  hn_gb_location_t  [   Ports-1:0]             port_rsp_location;
  logic             [GB_BANKS-1:0]             power_gbuf_sleep_req;
  logic             [GB_BANKS-1:0]             gbuf_power_awake;
  logic             [GB_BANKS-1:0]             gbuf_power_bank_demand;
  logic             [ GB_BANK_W:0]             gbuf_regs_access_count;
  logic                                        regs_gbuf_ecc_enable;
  logic                                        regs_gbuf_inject_valid;
  hn_gb_inject_t                               regs_gbuf_inject;
  logic                                        gbuf_regs_inject_taken;
  hn_gb_ecc_event_t                            gbuf_regs_ecc_event;
  logic                                        gbuf_regs_clearing;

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
      .port_rsp_error        (port_rsp_error),
      .port_rsp_location     (port_rsp_location),
      .power_gbuf_sleep_req  (power_gbuf_sleep_req),
      .gbuf_power_awake      (gbuf_power_awake),
      .gbuf_power_bank_demand(gbuf_power_bank_demand),
      .gbuf_regs_access_count(gbuf_regs_access_count),
      .regs_gbuf_ecc_enable  (regs_gbuf_ecc_enable),
      .regs_gbuf_inject_valid(regs_gbuf_inject_valid),
      .regs_gbuf_inject      (regs_gbuf_inject),
      .gbuf_regs_inject_taken(gbuf_regs_inject_taken),
      .gbuf_regs_ecc_event   (gbuf_regs_ecc_event),
      .gbuf_regs_clearing    (gbuf_regs_clearing)
  );

  typedef struct {
    longint unsigned due;
    logic [63:0] data;
    bit check_data;
    bit error;
    hn_gb_location_t location;
  } expect_t;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  logic [63:0] shadow[GB_BANKS][GB_ROWS];
  logic [GB_CODE_W-1:0] stored[GB_BANKS][GB_ROWS];
  hn_region_t regions[Regions];
  expect_t expected[Ports][$];
  hn_gb_req_t directed[Ports][$];
  hn_gb_ecc_event_t event_due[longint unsigned];
  longint unsigned taken_due[$];
  int waited[Ports];
  int port_reads[Ports];
  int wait_max = 0;
  longint unsigned reads = 0;
  longint unsigned writes = 0;
  longint unsigned accesses = 0;
  int load_pct = 0;
  int sleep_pct = 0;
  int bank_sleeps = 0;
  int granted_before = 0;
  logic [GB_BANKS-1:0] sleep_force = '0;

  // Counts of what the buffer reported
  int corrected_seen = 0;
  int uncorrectable_seen = 0;
  int taken_seen = 0;
  int most_corrected = 0;

  // Clear progress seen by the monitor
  int clear_cycles = 0;
  bit clearing_before = 1'b0;
  bit clear_ended = 1'b0;
  logic [Ports-1:0] ready_after_clear = '0;
  logic [Ports-1:0] waiting_after_clear = '0;

  // Injection as the register file holds it
  bit inject_spent = 1'b0;
  bit arm_pending = 1'b0;
  hn_gb_inject_t arm_value;
  bit disarm_at_next = 1'b0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL [%0d]: %s", cycle, message);
    end
  endfunction

  function automatic logic [GB_CODE_W-1:0] flip_mask(hn_gb_inject_t inject);
    logic [GB_CODE_W-1:0] mask;
    mask = '0;
    if (int'(inject.bit0) < GB_CODE_W) mask[inject.bit0] = 1'b1;
    if (inject.second && int'(inject.bit1) < GB_CODE_W) mask[inject.bit1] ^= 1'b1;
    return mask;
  endfunction

  // Backdoor into the macro models: stored bit k sits in macro k / 39 at bit k % 39
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_backdoor
    function automatic void poke(int row, logic [GB_CODE_W-1:0] code);
      u_gbuf.g_bank[bank].u_sram.gen_column[0].u_macro.mem[row] = code[MacroBits-1:0];
      u_gbuf.g_bank[bank].u_sram.gen_column[1].u_macro.mem[row] = {
        (2 * MacroBits - GB_CODE_W)'(0), code[GB_CODE_W-1:MacroBits]
      };
    endfunction

    function automatic logic [GB_CODE_W-1:0] peek(int row);
      logic [2*MacroBits-1:0] both;
      both = {
        u_gbuf.g_bank[bank].u_sram.gen_column[1].u_macro.mem[row],
        u_gbuf.g_bank[bank].u_sram.gen_column[0].u_macro.mem[row]
      };
      return both[GB_CODE_W-1:0];
    endfunction

    task automatic flip(int row, int position);
      if (position < MacroBits) begin
        u_gbuf.g_bank[bank].u_sram.gen_column[0].u_macro.flip_bit(row, position);
      end else begin
        u_gbuf.g_bank[bank].u_sram.gen_column[1].u_macro.flip_bit(row, position - MacroBits);
      end
    endtask
  end

  function automatic void buffer_poke(int bank, int row, logic [GB_CODE_W-1:0] code);
    case (bank)
      0: g_backdoor[0].poke(row, code);
      1: g_backdoor[1].poke(row, code);
      2: g_backdoor[2].poke(row, code);
      3: g_backdoor[3].poke(row, code);
      4: g_backdoor[4].poke(row, code);
      5: g_backdoor[5].poke(row, code);
      6: g_backdoor[6].poke(row, code);
      default: g_backdoor[7].poke(row, code);
    endcase
  endfunction

  function automatic logic [GB_CODE_W-1:0] buffer_peek(int bank, int row);
    case (bank)
      0: return g_backdoor[0].peek(row);
      1: return g_backdoor[1].peek(row);
      2: return g_backdoor[2].peek(row);
      3: return g_backdoor[3].peek(row);
      4: return g_backdoor[4].peek(row);
      5: return g_backdoor[5].peek(row);
      6: return g_backdoor[6].peek(row);
      default: return g_backdoor[7].peek(row);
    endcase
  endfunction

  // Flip a stored bit through the macro model and note it in the expected contents
  task automatic buffer_flip(int bank, int row, int position);
    case (bank)
      0: g_backdoor[0].flip(row, position);
      1: g_backdoor[1].flip(row, position);
      2: g_backdoor[2].flip(row, position);
      3: g_backdoor[3].flip(row, position);
      4: g_backdoor[4].flip(row, position);
      5: g_backdoor[5].flip(row, position);
      6: g_backdoor[6].flip(row, position);
      default: g_backdoor[7].flip(row, position);
    endcase
    stored[bank][row][position] = ~stored[bank][row][position];
  endtask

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

  // A one-word region that names one bank and row
  function automatic hn_gb_req_t word_request(bit write, int bank, int row, logic [63:0] data);
    hn_gb_req_t request;
    request = '0;
    request.write = write;
    request.region.first_bank = GB_BANK_W'(bank);
    request.region.base_row = GB_ROW_W'(row);
    request.region.row_count = 12'd1;
    request.index = '0;
    request.wdata = data;
    return request;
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

  // Requesters hold each request until it is taken; directed requests go ahead of random ones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_req_valid <= '0;
      port_req <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (!port_req_valid[port] || port_req_ready[port]) begin
          if (directed[port].size() > 0) begin
            port_req_valid[port] <= 1'b1;
            port_req[port] <= directed[port].pop_front();
          end else begin
            port_req_valid[port] <= ($urandom_range(
                99
            ) < load_pct) && (!streaming || port < GB_BANKS);
            port_req[port] <= random_request(port);
          end
        end
      end
    end
  end

  // Sleep idle banks at random; hold each request until acknowledged. A forced request ignores
  // the demand, as a power manager that broke the rule would.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_gbuf_sleep_req <= sleep_force;
    end else begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        if (sleep_force[bank]) begin
          power_gbuf_sleep_req[bank] <= 1'b1;
        end else if (gbuf_power_bank_demand[bank] && (!power_gbuf_sleep_req[bank] || u_gbuf.bank_sleep_ack[bank])) begin
          power_gbuf_sleep_req[bank] <= 1'b0;
        end else if (!power_gbuf_sleep_req[bank] && $urandom_range(999) < 10 * sleep_pct) begin
          power_gbuf_sleep_req[bank] <= 1'b1;
          bank_sleeps++;
        end
      end
    end
  end

  // Injection register: armed by the test, cleared one or two cycles after the taken pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_gbuf_inject_valid <= 1'b0;
      regs_gbuf_inject <= '0;
      disarm_at_next = 1'b0;
    end else begin
      if (arm_pending) begin
        regs_gbuf_inject_valid <= 1'b1;
        regs_gbuf_inject <= arm_value;
        arm_pending = 1'b0;
      end else if (disarm_at_next) begin
        regs_gbuf_inject_valid <= 1'b0;
        disarm_at_next = 1'b0;
      end else if (gbuf_regs_inject_taken) begin
        if ($urandom_range(1) == 0) begin
          regs_gbuf_inject_valid <= 1'b0;
        end else begin
          disarm_at_next = 1'b1;
        end
      end
    end
  end

  // Add one read's outcome to the error report due in a cycle
  function automatic void expect_event(longint unsigned due, int bank, int row, bit uncorrectable,
                                       logic [7:0] syndrome);
    hn_gb_ecc_event_t report;
    report = event_due.exists(due) ? event_due[due] : '0;
    if (uncorrectable) begin
      report.any_uncorrectable = 1'b1;
    end else begin
      report.corrected += 1'b1;
    end
    if (!report.detected || int'(report.location.bank) > bank) begin
      report.capture_uncorrectable = uncorrectable;
      report.location.bank = GB_BANK_W'(bank);
      report.location.row = GB_ROW_W'(row);
      report.syndrome = syndrome;
    end
    report.detected = 1'b1;
    event_due[due]  = report;
  endfunction

  // Model accepted requests and check responses, reports and the clear against the model
  always @(posedge clk) begin
    if (rst_n) begin
      int granted;
      bit [GB_BANKS-1:0] banks_used;
      hn_gb_ecc_event_t report;
      cycle++;
      granted = 0;
      banks_used = '0;

      // Clear progress and grants during the clear
      if (gbuf_regs_clearing) begin
        clear_cycles++;
        if (port_req_ready != '0)
          check(0, $sformatf("port granted during the clear, %b", port_req_ready));
      end else if (clearing_before) begin
        clear_ended = 1'b1;
        ready_after_clear = port_req_ready;
        waiting_after_clear = port_req_valid;
      end
      clearing_before = gbuf_regs_clearing;

      // Read responses
      for (int port = 0; port < Ports; port++) begin
        if (port_rsp_valid[port]) begin
          if (expected[port].size() == 0) begin
            check(0, $sformatf("port %0d response without a read", port));
          end else begin
            expect_t head;
            head = expected[port].pop_front();
            check(
                head.due == cycle && (!head.check_data || port_rsp_data[port] === head.data)
                  && port_rsp_error[port] === head.error
                  && port_rsp_location[port] === head.location,
                $sformatf(
                "port %0d response %h error %0d at bank %0d row %0d cycle %0d, expected %h error %0d at bank %0d row %0d cycle %0d",
                port,
                port_rsp_data[port],
                port_rsp_error[port],
                port_rsp_location[port].bank,
                port_rsp_location[port].row,
                cycle,
                head.data,
                head.error,
                head.location.bank,
                head.location.row,
                head.due
                ));
          end
        end else if (expected[port].size() > 0 && expected[port][0].due <= cycle) begin
          check(0, $sformatf("port %0d response missing", port));
          void'(expected[port].pop_front());
        end
      end

      // Error reports and the injection taken pulse
      report = event_due.exists(cycle) ? event_due[cycle] : '0;
      if (event_due.exists(cycle)) event_due.delete(cycle);
      check(gbuf_regs_ecc_event === report, $sformatf(
            "error report %p, expected %p", gbuf_regs_ecc_event, report));
      corrected_seen += int'(gbuf_regs_ecc_event.corrected);
      if (int'(gbuf_regs_ecc_event.corrected) > most_corrected)
        most_corrected = int'(gbuf_regs_ecc_event.corrected);
      if (gbuf_regs_ecc_event.any_uncorrectable) uncorrectable_seen++;
      if (taken_due.size() > 0 && taken_due[0] == cycle) begin
        void'(taken_due.pop_front());
        check(gbuf_regs_inject_taken === 1'b1, "injection taken pulse missing");
      end else begin
        check(gbuf_regs_inject_taken === 1'b0, "injection taken pulse without a take");
      end
      if (gbuf_regs_inject_taken) taken_seen++;

      // Accepted requests
      if (!regs_gbuf_inject_valid) inject_spent = 1'b0;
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
            stored[bank][row] = hn_ecc_model_pkg::encode(port_req[port].wdata);
            if (regs_gbuf_inject_valid && !inject_spent && int'(regs_gbuf_inject.bank) == bank) begin
              stored[bank][row] ^= flip_mask(regs_gbuf_inject);
              inject_spent = 1'b1;
              taken_due.push_back(cycle + 2);
            end
            writes++;
          end else begin
            expect_t entry;
            logic [GB_CODE_W-1:0] code;
            int differ;
            code = stored[bank][row];
            differ = $countones(code ^ hn_ecc_model_pkg::encode(shadow[bank][row]));
            entry.due = cycle + longint'(GB_READ_LATENCY);
            entry.location.bank = GB_BANK_W'(bank);
            entry.location.row = GB_ROW_W'(row);
            entry.check_data = 1'b1;
            entry.error = 1'b0;
            if (!regs_gbuf_ecc_enable) begin
              entry.data = code[63:0];
            end else begin
              entry.data = shadow[bank][row];
              if (differ == 1) begin
                expect_event(entry.due + 1, bank, row, 1'b0, hn_ecc_model_pkg::syndrome(code));
              end else if (differ == 2) begin
                entry.check_data = 1'b0;
                entry.error = 1'b1;
                expect_event(entry.due + 1, bank, row, 1'b1, hn_ecc_model_pkg::syndrome(code));
              end else if (differ != 0) begin
                check(0, $sformatf("bank %0d row %0d holds %0d flipped bits", bank, row, differ));
              end
            end
            expected[port].push_back(entry);
            port_reads[port]++;
            reads++;
          end
          granted++;
          waited[port] = 0;
        end else if (port_req_valid[port] && !gbuf_regs_clearing) begin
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

  // Reset the buffer and forget what was in flight
  task automatic start_reset(int cycles);
    rst_n = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      expected[port].delete();
      directed[port].delete();
    end
    event_due.delete();
    taken_due.delete();
    inject_spent = 1'b0;
    arm_pending  = 1'b0;
    for (int port = 0; port < Ports; port++) waited[port] = 0;
    granted_before = 0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int row = 0; row < GB_ROWS; row++) begin
        stored[bank][row] = '0;
        shadow[bank][row] = '0;
      end
    end
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    clear_cycles = 0;
    clearing_before = 1'b0;
    clear_ended = 1'b0;
    rst_n = 1'b1;
  endtask

  // Wait for the clear and expect every stored bit zero but in the words written since
  task automatic finish_clear(int limit, string phase);
    int waited_cycles = 0;
    while (!clear_ended && waited_cycles < limit) begin
      @(posedge clk);
      waited_cycles++;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    check(clear_ended, $sformatf("%s: clear not finished after %0d cycles", phase, limit));
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      int dirty = 0;
      for (int row = 0; row < GB_ROWS; row++) begin
        if (buffer_peek(bank, row) !== stored[bank][row]) dirty++;
      end
      check(dirty == 0, $sformatf("%s: bank %0d has %0d rows not cleared", phase, bank, dirty));
    end
  endtask

  // Wait until every directed request is taken and every read and report has come back
  task automatic drain();
    bit busy;
    do begin
      @(posedge clk);
      busy = (port_req_valid != '0);
      for (int port = 0; port < Ports; port++) begin
        if (directed[port].size() > 0 || expected[port].size() > 0) busy = 1'b1;
      end
    end while (busy);
    repeat (4) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic write_word(int port, int bank, int row, logic [63:0] data);
    directed[port].push_back(word_request(1'b1, bank, row, data));
  endtask

  task automatic read_word(int port, int bank, int row);
    directed[port].push_back(word_request(1'b0, bank, row, '0));
  endtask

  task automatic arm(int bank, int bit0, bit second, int bit1);
    @(negedge clk);
    arm_value = '0;
    arm_value.bank = GB_BANK_W'(bank);
    arm_value.bit0 = GB_CODE_BIT_W'(bit0);
    arm_value.second = second;
    arm_value.bit1 = GB_CODE_BIT_W'(bit1);
    arm_pending = 1'b1;
    @(negedge clk);
  endtask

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

  // Fill the buffer with random code words through the backdoor
  task automatic fill_random();
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int row = 0; row < GB_ROWS; row++) begin
        automatic logic [63:0] value = {$urandom(), $urandom()};
        buffer_poke(bank, row, hn_ecc_model_pkg::encode(value));
        shadow[bank][row] = value;
        stored[bank][row] = hn_ecc_model_pkg::encode(value);
      end
    end
  endtask

  // Fill the macros with words that are no code words, for the clear to overwrite
  task automatic fill_garbage();
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int row = 0; row < GB_ROWS; row++) begin
        buffer_poke(bank, row, GB_CODE_W'({$urandom(), $urandom(), $urandom()}));
      end
    end
  endtask

  // Reset, with requests waiting through the clear, which must end after exactly its rows
  task automatic test_clear();
    $display("tb_hn_gbuf: clear after reset with requests waiting");
    fill_garbage();
    start_reset(4);
    for (int bank = 0; bank < GB_BANKS; bank++) read_word(bank, bank, 3 * bank);
    write_word(GB_BANKS, 0, 5, 64'h0123_4567_89ab_cdef);
    finish_clear(3 * GB_CLEAR_CYCLES, "clear");
    check(clear_cycles == GB_CLEAR_CYCLES, $sformatf(
          "clear took %0d cycles, expected %0d", clear_cycles, GB_CLEAR_CYCLES));
    check(ready_after_clear[GB_BANKS-1:0] == '1 && waiting_after_clear[GB_BANKS-1:0] == '1,
          $sformatf(
          "first cycle after the clear granted %b of %b", ready_after_clear, waiting_after_clear));
    drain();
    read_word(0, 0, 5);
    drain();
  endtask

  // A reset in the middle of the clear starts it again from row 0
  task automatic test_clear_reset();
    $display("tb_hn_gbuf: reset in the middle of the clear");
    fill_garbage();
    start_reset(3);
    read_word(1, 2, 7);
    repeat (GB_CLEAR_CYCLES / 2) @(posedge clk);
    check(gbuf_regs_clearing, "clear ended early");
    fill_garbage();
    start_reset(2);
    read_word(1, 2, 7);
    finish_clear(3 * GB_CLEAR_CYCLES, "clear after a second reset");
    check(clear_cycles == GB_CLEAR_CYCLES, $sformatf(
          "clear after a second reset took %0d cycles", clear_cycles));
    drain();
  endtask

  // Sleep asked of a bank right at reset and again during the clear only stretches the clear
  task automatic test_clear_sleep();
    $display("tb_hn_gbuf: sleep requested during the clear");
    fill_garbage();
    sleep_force = 8'b0000_1000;
    start_reset(3);
    repeat (20) @(posedge clk);
    sleep_force = '0;
    repeat (500) @(posedge clk);
    sleep_force = 8'b0100_0001;
    repeat (30) @(posedge clk);
    sleep_force = '0;
    finish_clear(3 * GB_CLEAR_CYCLES, "clear with sleep");
    check(clear_cycles > GB_CLEAR_CYCLES, $sformatf(
          "clear with sleep took %0d cycles, no stall", clear_cycles));
    for (int bank = 0; bank < GB_BANKS; bank++) read_word(bank, bank, GB_ROWS - 1 - bank);
    drain();
  endtask

  // Every one of the 72 stored bits flipped alone is corrected and reported
  task automatic test_single_flips();
    int corrected_before = corrected_seen;
    $display("tb_hn_gbuf: every single-bit flip");
    for (int position = 0; position < GB_CODE_W; position++) begin
      int bank = position % GB_BANKS;
      int row = $urandom_range(GB_ROWS - 1);
      logic [GB_CODE_W-1:0] flipped;
      write_word(position % Ports, bank, row, {$urandom(), $urandom()});
      drain();
      buffer_flip(bank, row, position);
      flipped = stored[bank][row];
      read_word((position + 3) % Ports, bank, row);
      drain();
      check(buffer_peek(bank, row) === flipped, $sformatf(
            "bank %0d row %0d rewritten after a corrected read", bank, row));
    end
    check(
        corrected_seen - corrected_before == GB_CODE_W, $sformatf(
        "%0d corrected errors reported for %0d flips", corrected_seen - corrected_before, GB_CODE_W
        ));
  endtask

  // Two flipped bits are flagged, the edges of the data and check fields included
  task automatic test_double_flips();
    int uncorrectable_before = uncorrectable_seen;
    int pairs[$][2];
    $display("tb_hn_gbuf: double-bit flips");
    pairs.push_back('{0, 71});
    pairs.push_back('{63, 64});
    pairs.push_back('{64, 71});
    pairs.push_back('{70, 71});
    pairs.push_back('{0, 1});
    for (int pair = 0; pair < 60; pair++) begin
      int first = $urandom_range(GB_CODE_W - 1);
      int second = $urandom_range(GB_CODE_W - 2);
      if (second >= first) second++;
      pairs.push_back('{first, second});
    end
    foreach (pairs[pair]) begin
      int bank = $urandom_range(GB_BANKS - 1);
      int row = $urandom_range(GB_ROWS - 1);
      write_word(pair % Ports, bank, row, {$urandom(), $urandom()});
      drain();
      buffer_flip(bank, row, pairs[pair][0]);
      buffer_flip(bank, row, pairs[pair][1]);
      read_word((pair + 5) % Ports, bank, row);
      drain();
    end
    check(uncorrectable_seen - uncorrectable_before == pairs.size(), $sformatf(
          "%0d uncorrectable reports for %0d double flips",
          uncorrectable_seen - uncorrectable_before,
          pairs.size()
          ));
  endtask

  // Errors on several banks in one cycle are all counted and the lowest bank is captured
  task automatic test_bank_errors();
    int row = 77;
    int corrected_before = corrected_seen;
    $display("tb_hn_gbuf: errors on several banks in one cycle");
    for (int round = 0; round < 3; round++) begin
      for (int bank = 0; bank < GB_BANKS; bank++)
      write_word(bank, bank, row, {$urandom(), $urandom()});
      drain();
      case (round)
        0: begin
          buffer_flip(2, row, 5);
          buffer_flip(3, row, 66);
          buffer_flip(5, row, 40);
          buffer_flip(6, row, 1);
          buffer_flip(6, row, 2);
        end
        1: begin
          buffer_flip(1, row, 10);
          buffer_flip(1, row, 11);
          buffer_flip(4, row, 0);
          buffer_flip(7, row, 71);
        end
        default: begin
          for (int bank = 0; bank < GB_BANKS; bank++) buffer_flip(bank, row, 8 * bank + 3);
        end
      endcase
      // Issue all eight reads in one cycle on eight ports
      @(negedge clk);
      for (int bank = 0; bank < GB_BANKS; bank++) read_word(GB_BANKS + bank, bank, row);
      drain();
      row++;
    end
    check(corrected_seen - corrected_before == 3 + 2 + 8, $sformatf(
          "%0d corrected errors counted, expected 13", corrected_seen - corrected_before));
    check(most_corrected == GB_BANKS, $sformatf(
          "at most %0d corrected errors in one cycle, expected %0d", most_corrected, GB_BANKS));
  endtask

  // Injected flips land in the next port write to the armed bank, once for each arming
  task automatic test_inject();
    int taken_before = taken_seen;
    int corrected_before = corrected_seen;
    int uncorrectable_before = uncorrectable_seen;
    $display("tb_hn_gbuf: error injection");
    arm(3, 17, 1'b0, 0);
    write_word(0, 2, 100, 64'h1111);
    write_word(1, 3, 100, 64'h2222);
    write_word(1, 3, 101, 64'h3333);
    write_word(1, 3, 102, 64'h4444);
    drain();
    check(buffer_peek(3, 100) === (hn_ecc_model_pkg::encode(64'h2222) ^ (GB_CODE_W'(1) << 17)),
          "single injection not stored");
    check(buffer_peek(3, 101) === hn_ecc_model_pkg::encode(64'h3333) && buffer_peek(3, 102
          ) === hn_ecc_model_pkg::encode(64'h4444), "injection applied twice");
    check(!regs_gbuf_inject_valid, "injection still armed after it was taken");
    read_word(2, 3, 100);
    read_word(3, 3, 101);
    drain();
    arm(5, 64, 1'b1, 3);
    write_word(4, 5, 200, 64'h5555);
    drain();
    check(buffer_peek(5, 200) === (hn_ecc_model_pkg::encode(64'h5555
          ) ^ (GB_CODE_W'(1) << 64) ^ (GB_CODE_W'(1) << 3)), "double injection not stored");
    read_word(4, 5, 200);
    drain();
    // Positions above the last stored bit flip nothing, and equal positions cancel
    arm(6, 100, 1'b1, 127);
    write_word(5, 6, 300, 64'h6666);
    drain();
    arm(6, 9, 1'b1, 9);
    write_word(5, 6, 301, 64'h7777);
    drain();
    check(buffer_peek(6, 300) === hn_ecc_model_pkg::encode(64'h6666) && buffer_peek(6, 301
          ) === hn_ecc_model_pkg::encode(64'h7777),
          "out-of-range or equal injected positions flipped a bit");
    // Back-to-back writes to the armed bank while the arm is still high
    arm(7, 70, 1'b0, 0);
    for (int row = 400; row < 406; row++) write_word(row - 400, 7, row, 64'(row));
    drain();
    for (int row = 400; row < 406; row++) begin
      logic [GB_CODE_W-1:0] word = buffer_peek(7, row);
      check((word ^ hn_ecc_model_pkg::encode(64'(row)
            )) === ((row == 400) ? (GB_CODE_W'(1) << 70) : '0), $sformatf(
            "back-to-back write to row %0d stored %h", row, word));
    end
    check(taken_seen - taken_before == 5, $sformatf(
          "%0d injections taken, expected 5", taken_seen - taken_before));
    check(corrected_seen - corrected_before == 1 && uncorrectable_seen - uncorrectable_before == 1,
          "injected errors not reported as one corrected and one uncorrectable");
  endtask

  // An injection armed during the clear waits for the first port write
  task automatic test_inject_clear();
    $display("tb_hn_gbuf: injection armed during the clear");
    start_reset(3);
    repeat (100) @(posedge clk);
    arm(4, 30, 1'b0, 0);
    finish_clear(3 * GB_CLEAR_CYCLES, "clear with an armed injection");
    check(regs_gbuf_inject_valid, "injection taken by the clear");
    write_word(0, 4, 0, 64'hfeed);
    drain();
    check(buffer_peek(4, 0) === (hn_ecc_model_pkg::encode(64'hfeed) ^ (GB_CODE_W'(1) << 30)),
          "injection armed during the clear not applied to the first write");
    read_word(0, 4, 0);
    drain();
  endtask

  // With ECC disabled the stored data bits return unchanged, and check bits are still written
  task automatic test_disabled();
    $display("tb_hn_gbuf: ECC disabled");
    @(negedge clk);
    regs_gbuf_ecc_enable = 1'b0;
    repeat (3) @(posedge clk);
    for (int word = 0; word < 6; word++)
      write_word(word, word, 500 + word, {$urandom(), $urandom()});
    drain();
    for (int word = 0; word < 6; word++) begin
      check(buffer_peek(word, 500 + word) === hn_ecc_model_pkg::encode(shadow[word][500+word]),
            "check bits not written with ECC disabled");
    end
    buffer_flip(1, 501, 7);
    buffer_flip(2, 502, 65);
    buffer_flip(3, 503, 8);
    buffer_flip(3, 503, 60);
    for (int word = 0; word < 6; word++) read_word(word + 10, word, 500 + word);
    drain();
    @(negedge clk);
    regs_gbuf_ecc_enable = 1'b1;
    repeat (3) @(posedge clk);
    for (int word = 0; word < 6; word++) read_word(word + 10, word, 500 + word);
    drain();
  endtask

  // Every port reads with the latency of the specification
  task automatic test_latency();
    $display("tb_hn_gbuf: read latency on every port");
    for (int port = 0; port < Ports; port++) begin
      read_word(port, port % GB_BANKS, port);
      drain();
    end
    for (int port = 0; port < Ports; port++)
      check(port_reads[port] > 0, $sformatf("port %0d never read", port));
  endtask

  longint unsigned stream_start;

  initial begin
    for (int port = 0; port < Ports; port++) begin
      waited[port] = 0;
      port_reads[port] = 0;
    end
    regs_gbuf_ecc_enable = 1'b1;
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

    test_clear();
    test_latency();
    test_single_flips();
    test_double_flips();
    test_bank_errors();
    test_inject();
    test_disabled();
    test_clear_reset();
    test_clear_sleep();
    test_inject_clear();

    fill_random();
    streaming = 1;
    stream_start = accesses;
    run("one port per bank", Cycles / 10, 100, 0);
    check(real'(accesses - stream_start) / real'(Cycles / 10) > 7.9,
          "one port per bank does not reach 8 accesses per cycle");
    streaming = 0;
    run("full load", Cycles, 100, 0);
    run("random load", Cycles, 30, 0);
    run("random load with bank sleep", Cycles, 10, 5);
    $display("tb_hn_gbuf: %0d sleep requests, %0d reads, %0d writes, longest wait %0d cycles",
             bank_sleeps, reads, writes, wait_max);
    $display("tb_hn_gbuf: %0d corrected and %0d uncorrectable errors reported, %0d injections",
             corrected_seen, uncorrectable_seen, taken_seen);
    check(bank_sleeps > 0, "no bank was put to sleep");
    check(wait_max < WaitBound, $sformatf("a request waited %0d cycles", wait_max));
    $display("tb_hn_gbuf: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
