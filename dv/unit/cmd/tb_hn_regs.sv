// Register block testbench

module tb_hn_regs;

  import hn_pkg::*;

  localparam int MeshDim = 4;
  localparam int Clusters = MeshDim * MeshDim;
  localparam longint CycleLimit = 8_000_000;
  localparam int IrqSettle = 3;
  localparam int CounterSettle = 12;
  // The cluster lane sums reach the counters two cycles after the products they count
  localparam int LaneLag = 2;

  // Address lists
  localparam logic [AXIL_ADDR_W-1:0] ReadOnly[9] = '{
      REG_ID,
      REG_VERSION,
      REG_STATUS,
      REG_RING_HEAD,
      REG_RING_TAIL,
      REG_CQ_TAIL,
      REG_POWER_STATUS,
      REG_ECC_CAPTURE,
      REG_ECC_COUNT
  };
  localparam logic [AXIL_ADDR_W-1:0] WriteOnly[4] = '{
      REG_DOORBELL,
      REG_ERROR_CLEAR,
      REG_ABORT,
      REG_ECC_CLEAR
  };
  localparam logic [AXIL_ADDR_W-1:0] Unmapped[10] = '{
      12'h034,
      12'h038,
      12'h054,
      12'h064,
      12'h084,
      12'h0B0,
      12'h0C4,
      12'h0CC,
      12'h0E4,
      12'hFFC
  };
  // Interrupt causes of the command processor, bits 3:0, and of the buffer ECC, bits 5:4
  localparam logic [31:0] IrqAll = 32'h3F;
  localparam logic [31:0] CmdIrqMask = 32'hF;

  logic clk;
  logic rst_n;

  logic awvalid;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;

  hn_ring_cfg_t ring_cfg;
  logic doorbell_valid;
  logic [RING_INDEX_W-1:0] doorbell_tail;
  logic abort;
  logic clear_overflow;
  logic clear_record_error;
  hn_cmd_status_t status;
  logic [IRQ_CAUSES-1:0] irq_event;
  logic layer_active;
  logic flush;
  logic [Clusters-1:0][MAC_COUNT_W-1:0] mac_lanes;
  logic [GB_BANK_W:0] access_count;
  logic [MAX_CLUSTERS-1:0] cluster_on;
  logic [GB_BANKS-1:0] bank_awake;
  hn_gb_ecc_event_t ecc_event;
  logic gb_clearing;
  logic inject_taken;
  logic ecc_enable;
  logic inject_valid;
  hn_gb_inject_t inject;
  logic irq;

  hn_regs #(
      .MESH_DIM(MeshDim)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axil_awvalid             (awvalid),
      .s_axil_awready             (awready),
      .s_axil_awaddr              (awaddr),
      .s_axil_awprot              (3'b000),
      .s_axil_wvalid              (wvalid),
      .s_axil_wready              (wready),
      .s_axil_wdata               (wdata),
      .s_axil_wstrb               (wstrb),
      .s_axil_bvalid              (bvalid),
      .s_axil_bready              (bready),
      .s_axil_bresp               (bresp),
      .s_axil_arvalid             (arvalid),
      .s_axil_arready             (arready),
      .s_axil_araddr              (araddr),
      .s_axil_arprot              (3'b000),
      .s_axil_rvalid              (rvalid),
      .s_axil_rready              (rready),
      .s_axil_rdata               (rdata),
      .s_axil_rresp               (rresp),
      .regs_cmd_ring_cfg          (ring_cfg),
      .regs_cmd_doorbell_valid    (doorbell_valid),
      .regs_cmd_doorbell_tail     (doorbell_tail),
      .regs_cmd_abort             (abort),
      .regs_cmd_clear_overflow    (clear_overflow),
      .regs_cmd_clear_record_error(clear_record_error),
      .cmd_regs_status            (status),
      .cmd_regs_irq_event         (irq_event),
      .cmd_regs_layer_active      (layer_active),
      .cmd_regs_flush             (flush),
      .cluster_regs_mac_lanes     (mac_lanes),
      .gbuf_regs_access_count     (access_count),
      .power_regs_cluster_on      (cluster_on),
      .power_regs_bank_awake      (bank_awake),
      .gbuf_regs_ecc_event        (ecc_event),
      .gbuf_regs_clearing         (gb_clearing),
      .gbuf_regs_inject_taken     (inject_taken),
      .regs_gbuf_ecc_enable       (ecc_enable),
      .regs_gbuf_inject_valid     (inject_valid),
      .regs_gbuf_inject           (inject),
      .irq                        (irq)
  );

  // Clock, cycle count and time limit
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("tb_hn_regs: time limit reached");
      $display("tb_hn_regs: 0 passed, 1 failed");
      $finish;
    end
  end

  // Results
  int passed;
  int failed;

  function automatic void check(logic condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_hn_regs: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Count the command processor pulses
  int doorbells;
  int aborts;
  int overflow_clears;
  int record_clears;
  logic [RING_INDEX_W-1:0] last_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doorbells <= 0;
      aborts <= 0;
      overflow_clears <= 0;
      record_clears <= 0;
    end else begin
      if (doorbell_valid) begin
        doorbells <= doorbells + 1;
        last_tail <= doorbell_tail;
      end
      if (abort) begin
        aborts <= aborts + 1;
      end
      if (clear_overflow) begin
        overflow_clears <= overflow_clears + 1;
      end
      if (clear_record_error) begin
        record_clears <= record_clears + 1;
      end
    end
  end

  // Buffer ECC events and injection takes. A meet replaces them, in the cycle in which the bus
  // accepts a write to its register or in the cycle after, by its own event and take.
  typedef enum int {
    MEET_NONE,
    MEET_SAME,
    MEET_AFTER
  } meet_e;

  meet_e meet_mode;
  logic [AXIL_ADDR_W-1:0] meet_address;
  hn_gb_ecc_event_t meet_event;
  logic meet_taken;
  hn_gb_ecc_event_t ecc_event_base;
  logic inject_taken_base;
  logic meet_accept;
  logic meet_accept_q;

  assign meet_accept = awvalid && awready && (awaddr == meet_address);

  always_ff @(posedge clk) begin
    meet_accept_q <= meet_accept;
  end

  always_comb begin
    ecc_event = ecc_event_base;
    inject_taken = inject_taken_base;
    if (((meet_mode == MEET_SAME) && meet_accept) || ((meet_mode == MEET_AFTER) && meet_accept_q))
    begin
      ecc_event = meet_event;
      inject_taken = meet_taken;
    end
  end

  // Errors of one cycle: corrected words, any uncorrectable, and the fields of the captured one
  function automatic hn_gb_ecc_event_t ecc_error(
      int corrected, bit uncorrectable, bit capture_uncorrectable, int bank, int row, int syndrome);
    hn_gb_ecc_event_t result;
    result.corrected = (GB_BANK_W + 1)'(corrected);
    result.any_uncorrectable = uncorrectable;
    result.detected = (corrected != 0) || uncorrectable;
    result.capture_uncorrectable = capture_uncorrectable;
    result.location.bank = GB_BANK_W'(bank);
    result.location.row = GB_ROW_W'(row);
    result.syndrome = GB_CHECK_W'(syndrome);
    return result;
  endfunction

  // ECC_CAPTURE as the register map lays it out
  function automatic logic [31:0] capture_value(bit uncorrectable, int bank, int row, int syndrome);
    return 32'h1 | (32'(uncorrectable) << 1) | (32'(bank & 7) << 4) | (32'(row & 'h7FF) << 8) |
        (32'(syndrome & 'hFF) << 24);
  endfunction

  // ECC_INJECT as the register map lays it out
  function automatic logic [31:0] inject_value(bit arm, int bank, int bit0, bit second, int bit1);
    return 32'(arm) | (32'(bank & 7) << 4) | (32'(bit0 & 'h7F) << 8) | (32'(second) << 15) |
        (32'(bit1 & 'h7F) << 16);
  endfunction

  task automatic pulse_ecc(hn_gb_ecc_event_t error);
    @(posedge clk);
    ecc_event_base <= error;
    @(posedge clk);
    ecc_event_base <= '0;
  endtask

  task automatic pulse_taken();
    @(posedge clk);
    inject_taken_base <= 1'b1;
    @(posedge clk);
    inject_taken_base <= 1'b0;
  endtask

  // Random backpressure, off for the exact timing sections
  int stall_percent;
  longint write_accept_cycle;

  function automatic bit stall();
    return ($urandom_range(99) < stall_percent);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // AXI4-Lite write; address and data channels start on their own random delays
  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                            input logic [3:0] strobes, output logic [1:0] response);
    bit address_done;
    bit data_done;
    int address_delay;
    int data_delay;
    address_done = 0;
    data_done = 0;
    address_delay = stall() ? $urandom_range(3) : 0;
    data_delay = stall() ? $urandom_range(3) : 0;
    while (!(address_done && data_done)) begin
      awvalid <= !address_done && (address_delay == 0);
      awaddr  <= address;
      wvalid  <= !data_done && (data_delay == 0);
      wdata   <= data;
      wstrb   <= strobes;
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1;
        write_accept_cycle = cycle;
      end
      if (wvalid && wready) begin
        data_done = 1;
      end
      if (address_delay > 0) begin
        address_delay--;
      end
      if (data_delay > 0) begin
        data_delay--;
      end
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    forever begin
      bready <= !stall();
      @(posedge clk);
      if (bvalid && bready) begin
        break;
      end
    end
    response = bresp;
    bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    forever begin
      arvalid <= 1'b1;
      araddr  <= address;
      @(posedge clk);
      if (arready) begin
        break;
      end
    end
    arvalid <= 1'b0;
    forever begin
      rready <= !stall();
      @(posedge clk);
      if (rvalid && rready) begin
        break;
      end
    end
    data = rdata;
    response = rresp;
    rready <= 1'b0;
  endtask

  // Raise one request and drop the other channels, for back-to-back traffic
  task automatic raise_request(input bit write, input logic [AXIL_ADDR_W-1:0] address,
                               input logic [31:0] data);
    awvalid <= write;
    awaddr  <= address;
    wvalid  <= write;
    wdata   <= data;
    wstrb   <= 4'hf;
    arvalid <= !write;
    araddr  <= address;
  endtask

  task automatic expect_read(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] expected,
                             input string name);
    logic [31:0] data;
    logic [ 1:0] response;
    axil_read(address, data, response);
    check(response == AXI_RESP_OKAY, $sformatf("%s read response %0d", name, response));
    check(data == expected, $sformatf("%s read 0x%08x, expected 0x%08x", name, data, expected));
  endtask

  task automatic expect_write_okay(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                                   input string name);
    logic [1:0] response;
    axil_write(address, data, 4'hf, response);
    check(response == AXI_RESP_OKAY, $sformatf("%s write response %0d", name, response));
  endtask

  // 64-bit counter read, LO first
  task automatic read_counter(input logic [AXIL_ADDR_W-1:0] low_address, output longint value,
                              output longint accept_cycle);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] response;
    axil_read(low_address, low, response);
    accept_cycle = cycle;
    check(response == AXI_RESP_OKAY, "counter LO response");
    axil_read(low_address + 12'h4, high, response);
    check(response == AXI_RESP_OKAY, "counter HI response");
    value = {high, low};
  endtask

  // Registers of section 8 that software can read
  typedef struct {
    logic [AXIL_ADDR_W-1:0] address;
    string name;
  } register_t;

  logic [31:0] read_data;
  logic [ 1:0] read_response;
  logic [ 1:0] write_response;

  initial begin
    longint value;
    longint previous;
    longint accepted;
    longint start_cycle;
    int count;
    logic [31:0] expected;

    passed = 0;
    failed = 0;
    stall_percent = 0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    status = '0;
    irq_event = '0;
    layer_active = 1'b0;
    flush = 1'b0;
    mac_lanes = '0;
    access_count = '0;
    cluster_on = '0;
    bank_awake = '0;
    ecc_event_base = '0;
    inject_taken_base = 1'b0;
    gb_clearing = 1'b0;
    meet_mode = MEET_NONE;
    meet_address = '0;
    meet_event = '0;
    meet_taken = 1'b0;

    // Access in the first cycle after reset: AW, W and AR are all offered during reset
    rst_n = 1'b0;
    $display("tb_hn_regs: access in the first cycle after reset");
    awvalid = 1'b1;
    awaddr  = REG_IRQ_ENABLE;
    wvalid  = 1'b1;
    wdata   = 32'h5;
    wstrb   = 4'hf;
    arvalid = 1'b1;
    araddr  = REG_ID;
    repeat (4) @(posedge clk);
    check(!awready && !wready && !arready, "ready during reset");
    @(negedge clk);
    rst_n = 1'b1;
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (!(awready && wready) && (count < 4));
    check(awready && wready, "write accepted within four cycles after reset");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    while (!bvalid) begin
      @(posedge clk);
    end
    check(bresp == AXI_RESP_OKAY, "first write response");
    @(posedge clk);
    bready <= 1'b0;
    rready <= 1'b1;
    while (!(arvalid && arready)) begin
      @(posedge clk);
    end
    arvalid <= 1'b0;
    while (!rvalid) begin
      @(posedge clk);
    end
    check(rdata == HN_ID_VALUE, "first read returns ID");
    @(posedge clk);
    rready <= 1'b0;
    expect_read(REG_IRQ_ENABLE, 32'h5, "IRQ_ENABLE after the first write");
    expect_write_okay(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");

    // Reset values, with the buffer clearing and the command processor idle
    $display("tb_hn_regs: reset values");
    gb_clearing = 1'b1;
    status.idle = 1'b1;
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
    expect_read(REG_ID, 32'h484E_5055, "ID");
    expect_read(REG_VERSION, 32'h0001_0001, "VERSION");
    expect_read(REG_CTRL, 32'h0, "CTRL");
    expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_read(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_read(REG_RING_BASE_LO, 32'h0, "RING_BASE_LO");
    expect_read(REG_RING_BASE_HI, 32'h0, "RING_BASE_HI");
    expect_read(REG_CQ_BASE_LO, 32'h0, "CQ_BASE_LO");
    expect_read(REG_CQ_BASE_HI, 32'h0, "CQ_BASE_HI");
    expect_read(REG_CQ_HEAD, 32'h0, "CQ_HEAD");
    expect_read(REG_COUNTER_CTRL, 32'h0, "COUNTER_CTRL");
    axil_read(REG_RING_SIZE, read_data, read_response);
    check((read_data != 0) && ((read_data & (read_data - 1)) == 0) && (read_data <= 32768),
          $sformatf("RING_SIZE resets to a legal size, read %0d", read_data));
    axil_read(REG_CQ_SIZE, read_data, read_response);
    check((read_data != 0) && ((read_data & (read_data - 1)) == 0), $sformatf(
          "CQ_SIZE resets to a power of two, read %0d", read_data));
    check(!ring_cfg.enable, "fetch disabled after reset");
    check(!irq, "irq low after reset");
    expect_read(REG_STATUS, 32'h9, "STATUS during the buffer clear");
    expect_read(REG_ECC_CTRL, 32'h1, "ECC_CTRL");
    expect_read(REG_ECC_CAPTURE, 32'h0, "ECC_CAPTURE");
    expect_read(REG_ECC_COUNT, 32'h0, "ECC_COUNT");
    expect_read(REG_ECC_INJECT, 32'h0, "ECC_INJECT");
    check(ecc_enable, "buffer ECC enabled after reset");
    check(!inject_valid, "no injection armed after reset");
    gb_clearing = 1'b0;
    status = '0;
    expect_read(REG_STATUS, 32'h0, "STATUS after the buffer clear");

    // Random backpressure from here on
    stall_percent = 40;

    // Read-only registers follow their sources and ignore writes
    $display("tb_hn_regs: read-only registers");
    for (int round = 0; round < 4; round++) begin
      status.idle = 1'($urandom);
      status.overflow_error = 1'($urandom);
      status.record_error = 1'($urandom);
      status.jobs_queued = 3'($urandom_range(4));
      status.ring_head = 16'($urandom);
      status.ring_tail = 16'($urandom);
      status.cq_tail = 16'($urandom);
      cluster_on = 16'($urandom);
      bank_awake = 8'($urandom);
      gb_clearing = 1'($urandom);
      expected = '0;
      expected[0] = status.idle;
      expected[1] = status.overflow_error;
      expected[2] = status.record_error;
      expected[3] = gb_clearing;
      expected[10:8] = status.jobs_queued;
      expect_read(REG_STATUS, expected, "STATUS");
      expect_read(REG_RING_HEAD, 32'(status.ring_head), "RING_HEAD");
      expect_read(REG_RING_TAIL, 32'(status.ring_tail), "RING_TAIL");
      expect_read(REG_CQ_TAIL, 32'(status.cq_tail), "CQ_TAIL");
      expect_read(REG_POWER_STATUS, {8'h0, bank_awake, cluster_on}, "POWER_STATUS");
    end
    foreach (ReadOnly[index]) begin
      expect_write_okay(ReadOnly[index], 32'hFFFF_FFFF, "read-only register");
    end
    expect_read(REG_ID, 32'h484E_5055, "ID after a write");
    expect_read(REG_VERSION, 32'h0001_0001, "VERSION after a write");
    expect_read(REG_RING_HEAD, 32'(status.ring_head), "RING_HEAD after a write");
    expect_read(REG_ECC_CAPTURE, 32'h0, "ECC_CAPTURE after a write");
    expect_read(REG_ECC_COUNT, 32'h0, "ECC_COUNT after a write");
    check(doorbells == 0 && aborts == 0, "writes to read-only registers send no pulse");

    // Read-write registers, with byte strobes and field widths
    $display("tb_hn_regs: read-write registers");
    for (int round = 0; round < 8; round++) begin
      logic [31:0] data;
      data = $urandom;
      expect_write_okay(REG_RING_BASE_LO, data, "RING_BASE_LO");
      expect_read(REG_RING_BASE_LO, data & 32'hFFFF_FC00, "RING_BASE_LO 1 KiB aligned");
      expect_write_okay(REG_RING_BASE_HI, data, "RING_BASE_HI");
      expect_read(REG_RING_BASE_HI, data & 32'h0000_00FF, "RING_BASE_HI 40 bits");
      check(ring_cfg.ring_base == {data[7:0], data[31:10], 10'h0}, "ring base to the processor");
      expect_write_okay(REG_CQ_BASE_LO, data, "CQ_BASE_LO");
      expect_read(REG_CQ_BASE_LO, data & 32'hFFFF_FFE0, "CQ_BASE_LO 32-byte aligned");
      expect_write_okay(REG_CQ_BASE_HI, data, "CQ_BASE_HI");
      expect_read(REG_CQ_BASE_HI, data & 32'h0000_00FF, "CQ_BASE_HI 40 bits");
      expect_write_okay(REG_RING_SIZE, 32'(1) << (round * 2), "RING_SIZE");
      expect_read(REG_RING_SIZE, 32'(1) << (round * 2), "RING_SIZE");
      check(ring_cfg.ring_size == 16'(1 << (round * 2)), "ring size to the processor");
      expect_write_okay(REG_CQ_SIZE, 32'(1) << round, "CQ_SIZE");
      expect_read(REG_CQ_SIZE, 32'(1) << round, "CQ_SIZE");
      expect_write_okay(REG_CQ_HEAD, data, "CQ_HEAD");
      expect_read(REG_CQ_HEAD, data & 32'h0000_FFFF, "CQ_HEAD");
      check(ring_cfg.cq_head == data[15:0], "cq head to the processor");
      expect_write_okay(REG_CTRL, data, "CTRL");
      expect_read(REG_CTRL, data & 32'h1, "CTRL");
      check(ring_cfg.enable == data[0], "enable to the processor");
      expect_write_okay(REG_IRQ_ENABLE, data, "IRQ_ENABLE");
      expect_read(REG_IRQ_ENABLE, data & IrqAll, "IRQ_ENABLE");
      expect_write_okay(REG_ECC_CTRL, data, "ECC_CTRL");
      expect_read(REG_ECC_CTRL, data & 32'h1, "ECC_CTRL");
      check(ecc_enable == data[0], "ECC enable to the buffer");
      expect_write_okay(REG_ECC_INJECT, data, "ECC_INJECT");
      expect_read(REG_ECC_INJECT, data & 32'h007F_FF71, "ECC_INJECT");
      check(inject_valid == data[0], "injection arm to the buffer");
      check(
          (inject.bank == data[6:4]) && (inject.bit0 == data[14:8]) &&
                (inject.second == data[15]) && (inject.bit1 == data[22:16]),
          "injection fields to the buffer");
    end
    expect_write_okay(REG_ECC_INJECT, 32'h0, "ECC_INJECT");
    expect_write_okay(REG_ECC_CTRL, 32'h1, "ECC_CTRL");

    // Byte strobes: only the named bytes change
    expect_write_okay(REG_CQ_HEAD, 32'h0000_1234, "CQ_HEAD");
    axil_write(REG_CQ_HEAD, 32'h0000_ABCD, 4'b0010, write_response);
    check(write_response == AXI_RESP_OKAY, "strobed write response");
    expect_read(REG_CQ_HEAD, 32'h0000_AB34, "CQ_HEAD upper byte only");
    axil_write(REG_CQ_HEAD, 32'h0000_00EF, 4'b0000, write_response);
    expect_read(REG_CQ_HEAD, 32'h0000_AB34, "CQ_HEAD with no strobe");

    // Write-only registers read as mapped
    foreach (WriteOnly[index]) begin
      axil_read(WriteOnly[index], read_data, read_response);
      check(read_response == AXI_RESP_OKAY, $sformatf(
            "write-only 0x%03x read response %0d", WriteOnly[index], read_response));
    end

    // Unmapped addresses
    $display("tb_hn_regs: unmapped addresses");
    foreach (Unmapped[index]) begin
      axil_read(Unmapped[index], read_data, read_response);
      check(read_response == AXI_RESP_SLVERR, $sformatf(
            "unmapped 0x%03x read response %0d", Unmapped[index], read_response));
      check(read_data == 0, $sformatf("unmapped 0x%03x read data", Unmapped[index]));
      axil_write(Unmapped[index], 32'hFFFF_FFFF, 4'hf, write_response);
      check(write_response == AXI_RESP_SLVERR, $sformatf(
            "unmapped 0x%03x write response %0d", Unmapped[index], write_response));
    end
    check(doorbells == 0 && aborts == 0 && overflow_clears == 0 && record_clears == 0,
          "unmapped writes send no pulse");
    expect_read(REG_CTRL, 32'(ring_cfg.enable), "CTRL after unmapped writes");

    // Doorbell, abort and error clear pulses
    $display("tb_hn_regs: command pulses");
    for (int round = 0; round < 6; round++) begin
      logic [31:0] tail;
      tail  = $urandom;
      count = doorbells;
      expect_write_okay(REG_DOORBELL, tail, "DOORBELL");
      wait_cycles(3);
      check(doorbells == count + 1, "one doorbell pulse per write");
      check(last_tail == tail[15:0], "doorbell tail");
    end
    count = aborts;
    expect_write_okay(REG_ABORT, 32'h0, "ABORT of 0");
    wait_cycles(3);
    check(aborts == count, "abort of 0 sends no pulse");
    expect_write_okay(REG_ABORT, 32'h1, "ABORT of 1");
    wait_cycles(3);
    check(aborts == count + 1, "abort of 1 sends one pulse");
    for (int bits = 0; bits < 4; bits++) begin
      int overflow_before;
      int record_before;
      overflow_before = overflow_clears;
      record_before   = record_clears;
      expect_write_okay(REG_ERROR_CLEAR, 32'(bits), "ERROR_CLEAR");
      wait_cycles(3);
      check(overflow_clears == overflow_before + (bits & 1), "overflow clear pulse");
      check(record_clears == record_before + ((bits >> 1) & 1), "record error clear pulse");
    end

    // Interrupt status and the irq output
    $display("tb_hn_regs: interrupts");
    expect_write_okay(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_write_okay(REG_IRQ_STATUS, IrqAll, "IRQ_STATUS clear all");
    expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    for (int round = 0; round < 32; round++) begin
      logic [5:0] events;
      logic [5:0] enables;
      logic [5:0] clears;
      int corrected;
      bit uncorrectable;

      // The command processor raises bits 3:0, and the buffer's corrected and uncorrectable
      // errors raise bits 4 and 5
      events = 6'($urandom) & 6'(CmdIrqMask);
      corrected = ($urandom_range(1) == 1) ? $urandom_range(1, 8) : 0;
      uncorrectable = 1'($urandom);
      events[4] = (corrected != 0);
      events[5] = uncorrectable;
      enables = 6'($urandom);
      clears = 6'($urandom);
      expect_write_okay(REG_IRQ_ENABLE, 32'(enables), "IRQ_ENABLE");
      @(posedge clk);
      irq_event <= IRQ_CAUSES'(events & 6'(CmdIrqMask));
      ecc_event_base <= ecc_error(corrected, uncorrectable, uncorrectable, 1, 2, 3);
      @(posedge clk);
      irq_event <= '0;
      ecc_event_base <= '0;
      wait_cycles(IrqSettle);
      expect_read(REG_IRQ_STATUS, 32'(events), "IRQ_STATUS after events");
      wait_cycles(IrqSettle);
      check(irq == |(events & enables), $sformatf(
            "irq %0b with status %b and enable %b", irq, events, enables));
      expect_write_okay(REG_IRQ_STATUS, 32'(clears), "IRQ_STATUS write one to clear");
      expect_read(REG_IRQ_STATUS, 32'(6'(events & ~clears)), "IRQ_STATUS after clear");
      wait_cycles(IrqSettle);
      check(irq == |(events & ~clears & enables), "irq after clear");
      expect_write_okay(REG_IRQ_STATUS, IrqAll, "IRQ_STATUS clear all");
      wait_cycles(IrqSettle);
      check(!irq, "irq low with no status");
    end

    // Counters: exact totals of known input bursts
    $display("tb_hn_regs: counters");
    expect_write_okay(REG_COUNTER_CTRL, 32'h1, "COUNTER_CTRL clear");
    wait_cycles(CounterSettle);
    begin
      int lanes;
      int burst;
      int accesses;
      lanes = $urandom_range(1, 64);
      burst = $urandom_range(50, 200);
      accesses = $urandom_range(1, 8);
      expect_write_okay(REG_COUNTER_CTRL, 32'h1, "COUNTER_CTRL clear");
      wait_cycles(CounterSettle);
      read_counter(REG_MAC_ACTIVE_LO, value, accepted);
      check(value == 0, $sformatf("MAC_ACTIVE after clear %0d", value));
      read_counter(REG_STALL_LO, value, accepted);
      check(value == 0, $sformatf("STALL after clear %0d", value));
      read_counter(REG_GB_ACCESS_LO, value, accepted);
      check(value == 0, $sformatf("GB_ACCESS after clear %0d", value));

      // A burst of lane activity and buffer accesses, then a burst of stall
      @(posedge clk);
      layer_active <= 1'b1;
      wait_cycles(LaneLag);
      for (int index = 0; index < Clusters; index++) begin
        mac_lanes[index] <= MAC_COUNT_W'(lanes);
      end
      access_count <= (GB_BANK_W + 1)'(accesses);
      wait_cycles(burst);
      mac_lanes <= '0;
      access_count <= '0;
      wait_cycles(burst / 2 - LaneLag);
      layer_active <= 1'b0;
      wait_cycles(CounterSettle);
      read_counter(REG_MAC_ACTIVE_LO, value, accepted);
      check(value == longint'(burst) * lanes * Clusters, $sformatf(
            "MAC_ACTIVE %0d, expected %0d", value, longint'(burst) * lanes * Clusters));
      read_counter(REG_GB_ACCESS_LO, value, accepted);
      check(value == longint'(burst) * accesses, $sformatf(
            "GB_ACCESS %0d, expected %0d", value, longint'(burst) * accesses));
      read_counter(REG_STALL_LO, value, accepted);
      check(value == longint'(burst) / 2, $sformatf("STALL %0d, expected %0d", value, burst / 2));

      // Freeze holds every counter
      expect_write_okay(REG_COUNTER_CTRL, 32'h2, "COUNTER_CTRL freeze");
      expect_read(REG_COUNTER_CTRL, 32'h2, "COUNTER_CTRL freeze bit");
      read_counter(REG_CYCLES_LO, previous, accepted);
      wait_cycles(50);
      read_counter(REG_CYCLES_LO, value, accepted);
      check(value == previous, "CYCLES frozen");

      // Clear while frozen, then count again
      expect_write_okay(REG_COUNTER_CTRL, 32'h3, "COUNTER_CTRL clear while frozen");
      expect_read(REG_COUNTER_CTRL, 32'h2, "COUNTER_CTRL clear bit reads 0");
      read_counter(REG_CYCLES_LO, value, accepted);
      check(value == 0, $sformatf("CYCLES cleared while frozen %0d", value));
      expect_write_okay(REG_COUNTER_CTRL, 32'h0, "COUNTER_CTRL run");
      start_cycle = cycle;
      wait_cycles(100);
      read_counter(REG_CYCLES_LO, value, accepted);
      check((value > 0) && (value <= accepted - start_cycle + 1), $sformatf(
            "CYCLES %0d within %0d cycles", value, accepted - start_cycle + 1));
    end

    // Abort in mid-layer: lanes count until the flush, stall cycles stop at the flush
    $display("tb_hn_regs: counters across a flush");
    begin
      int lanes;
      int busy;
      int idle;
      int quiet;
      lanes = $urandom_range(1, 64);
      busy  = $urandom_range(20, 80);
      idle  = $urandom_range(5, 40);
      quiet = $urandom_range(10, 60);
      expect_write_okay(REG_COUNTER_CTRL, 32'h1, "COUNTER_CTRL clear");
      wait_cycles(CounterSettle);
      @(posedge clk);
      layer_active <= 1'b1;
      wait_cycles(LaneLag);
      for (int index = 0; index < Clusters; index++) begin
        mac_lanes[index] <= MAC_COUNT_W'(lanes);
      end
      wait_cycles(busy);
      mac_lanes <= '0;
      wait_cycles(idle - 1);

      // Lanes still reported in the first flush cycle were issued before it, in the last idle cycle
      flush <= 1'b1;
      for (int index = 0; index < Clusters; index++) begin
        mac_lanes[index] <= MAC_COUNT_W'(lanes);
      end
      @(posedge clk);
      mac_lanes <= '0;
      wait_cycles(FLUSH_CYCLES - 1);
      flush <= 1'b0;
      wait_cycles(quiet);
      layer_active <= 1'b0;
      wait_cycles(CounterSettle);
      read_counter(REG_MAC_ACTIVE_LO, value, accepted);
      check(value == (longint'(busy) + 1) * lanes * Clusters, $sformatf(
            "flush: MAC_ACTIVE %0d, expected %0d", value, (longint'(busy) + 1) * lanes * Clusters));
      read_counter(REG_STALL_LO, value, accepted);
      check(value == longint'(idle), $sformatf("flush: STALL %0d, expected %0d", value, idle));

      // The next layer counts stall cycles again
      expect_write_okay(REG_COUNTER_CTRL, 32'h1, "COUNTER_CTRL clear");
      wait_cycles(CounterSettle);
      @(posedge clk);
      layer_active <= 1'b1;
      wait_cycles(idle);
      layer_active <= 1'b0;
      wait_cycles(CounterSettle);
      read_counter(REG_STALL_LO, value, accepted);
      check(value == longint'(idle), $sformatf("after flush: STALL %0d, expected %0d", value, idle
            ));
    end

    // Clear wins over an increment: with lanes busy every cycle, a clear leaves a count of
    // whole cycles of lanes since the clear, never the old total plus an increment
    $display("tb_hn_regs: clear against increments");
    for (int index = 0; index < Clusters; index++) begin
      mac_lanes[index] <= MAC_COUNT_W'(64);
    end
    wait_cycles(300);
    for (int round = 0; round < 4; round++) begin
      expect_write_okay(REG_COUNTER_CTRL, 32'h1, "COUNTER_CTRL clear under traffic");
      start_cycle = write_accept_cycle;
      read_counter(REG_MAC_ACTIVE_LO, value, accepted);
      check((value % (64 * Clusters)) == 0, "MAC_ACTIVE whole cycles after clear");
      check(value <= (accepted - start_cycle + 2) * 64 * Clusters, $sformatf(
            "MAC_ACTIVE %0d after a clear %0d cycles earlier", value, accepted - start_cycle));
    end

    // Carry into the high half with atomic LO/HI reads: every lane busy runs the low half
    // over in about four million cycles
    $display("tb_hn_regs: carry into the high half");
    stall_percent = 20;
    for (int index = 0; index < Clusters; index++) begin
      mac_lanes[index] <= MAC_COUNT_W'(LANES_PER_PE * PES_PER_CLUSTER);
    end
    expect_write_okay(REG_COUNTER_CTRL, 32'h1, "COUNTER_CTRL clear");
    start_cycle = cycle;
    previous = 0;
    begin
      longint per_cycle;
      longint reads;
      per_cycle = longint'(LANES_PER_PE * PES_PER_CLUSTER) * Clusters;
      reads = 0;
      wait_cycles(int'((longint'(1) << 32) / per_cycle) - 2000);
      while (previous < (longint'(1) << 32) + 4 * per_cycle * 100) begin
        read_counter(REG_MAC_ACTIVE_LO, value, accepted);
        reads++;
        check(value >= previous, $sformatf(
              "MAC_ACTIVE went back from 0x%0x to 0x%0x", previous, value));
        check((value % per_cycle) == 0, $sformatf("MAC_ACTIVE 0x%0x not whole cycles", value));
        check(value <= (accepted - start_cycle + 2) * per_cycle, $sformatf(
              "MAC_ACTIVE 0x%0x ahead of %0d cycles", value, accepted - start_cycle));
        check(
            value + (longint'(CounterSettle) + 2) * per_cycle >= (accepted - start_cycle) * per_cycle,
            $sformatf("MAC_ACTIVE 0x%0x behind %0d cycles", value, accepted - start_cycle));
        previous = value;
        if (failed > 20) begin
          break;
        end
      end
      check(previous >= (longint'(1) << 32), "MAC_ACTIVE passed 2^32");
      $display("tb_hn_regs: %0d LO/HI reads across the carry", reads);
    end
    mac_lanes <= '0;

    // A write and a read offered together: the write is performed first
    $display("tb_hn_regs: simultaneous write and read");
    stall_percent = 0;
    for (int round = 0; round < 8; round++) begin
      logic [15:0] head;
      head = 16'($urandom);
      @(posedge clk);
      awvalid <= 1'b1;
      awaddr  <= REG_CQ_HEAD;
      wvalid  <= 1'b1;
      wdata   <= 32'(head);
      wstrb   <= 4'hf;
      arvalid <= 1'b1;
      araddr  <= REG_CQ_HEAD;
      bready  <= 1'b1;
      rready  <= ($urandom_range(1) == 1);
      begin
        bit write_done;
        bit read_done;
        bit address_done;
        bit data_done;
        bit read_address_done;
        write_done = 0;
        read_done = 0;
        address_done = 0;
        data_done = 0;
        read_address_done = 0;
        while (!(write_done && read_done)) begin
          @(posedge clk);
          if (awvalid && awready) begin
            address_done = 1;
            awvalid <= 1'b0;
          end
          if (wvalid && wready) begin
            data_done = 1;
            wvalid <= 1'b0;
          end
          if (arvalid && arready) begin
            read_address_done = 1;
            check(address_done, "write accepted no later than the read");
            arvalid <= 1'b0;
          end
          if (bvalid && bready) begin
            write_done = 1;
            check(bresp == AXI_RESP_OKAY, "simultaneous write response");
          end
          if (rvalid && rready) begin
            read_done = 1;
            check(rdata == 32'(head), $sformatf(
                  "simultaneous read 0x%0x, expected 0x%0x", rdata, head));
          end
          rready <= ($urandom_range(1) == 1);
        end
        bready <= 1'b0;
        rready <= 1'b0;
      end
    end

    // Requests raised in the cycle after each handshake, with every response taken at once, so
    // that each request meets the response of the one before it. Every access must be taken
    // exactly once.
    $display("tb_hn_regs: requests right after a handshake");
    begin
      localparam int Requests = 9;
      bit request_write[Requests];
      logic [AXIL_ADDR_W-1:0] request_address[Requests];
      logic [31:0] request_data[Requests];
      logic [15:0] head;
      int next;
      int responses;
      head = 16'($urandom);
      request_write = '{1, 1, 1, 0, 0, 1, 0, 1, 0};
      request_address = '{
          REG_DOORBELL,
          REG_DOORBELL,
          REG_CQ_HEAD,
          REG_CQ_HEAD,
          REG_ID,
          REG_DOORBELL,
          REG_CQ_HEAD,
          REG_CQ_HEAD,
          REG_CQ_HEAD
      };
      request_data = '{
          32'h11,
          32'h22,
          32'(head),
          32'(head),
          HN_ID_VALUE,
          32'h33,
          32'(head),
          32'h0,
          32'h0
      };
      count = doorbells;
      next = 0;
      responses = 0;
      @(posedge clk);
      bready <= 1'b1;
      rready <= 1'b1;
      raise_request(request_write[0], request_address[0], request_data[0]);
      while (responses < Requests) begin
        @(posedge clk);
        if ((awvalid && awready) || (arvalid && arready)) begin
          check(next == responses, $sformatf(
                "request %0d taken before the response of the last", next));
          next++;
          if (next < Requests) begin
            raise_request(request_write[next], request_address[next], request_data[next]);
          end else begin
            awvalid <= 1'b0;
            wvalid  <= 1'b0;
            arvalid <= 1'b0;
          end
        end
        if (bvalid) begin
          check(request_write[responses] && (bresp == AXI_RESP_OKAY), $sformatf(
                "back-to-back write response %0d", responses));
          responses++;
        end else if (rvalid) begin
          check(!request_write[responses] && (rresp == AXI_RESP_OKAY), $sformatf(
                "back-to-back read response %0d", responses));
          check(rdata == request_data[responses], $sformatf(
                "back-to-back read %0d returned 0x%08x", responses, rdata));
          responses++;
        end
      end
      bready <= 1'b0;
      rready <= 1'b0;
      wait_cycles(3);
      check(next == Requests, "every back-to-back request taken once");
      check(doorbells == count + 3, $sformatf(
            "back-to-back doorbells %0d, expected 3", doorbells - count));
      check(last_tail == 16'h33, "tail of the last back-to-back doorbell");
    end

    // Random traffic to the RW registers against a shadow copy, with backpressure
    $display("tb_hn_regs: random register traffic");
    stall_percent = 50;
    begin
      logic [31:0] shadow_head;
      logic [31:0] shadow_enable;
      shadow_head   = '0;
      shadow_enable = '0;
      expect_write_okay(REG_CQ_HEAD, 32'h0, "CQ_HEAD");
      expect_write_okay(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
      for (int round = 0; round < 200; round++) begin
        logic [31:0] data;
        logic [ 3:0] strobes;
        logic [31:0] mask;
        data = $urandom;
        strobes = 4'($urandom);
        for (int lane = 0; lane < 4; lane++) begin
          mask[lane*8+:8] = {8{strobes[lane]}};
        end
        case ($urandom_range(
            3
        ))
          0: begin
            axil_write(REG_CQ_HEAD, data, strobes, write_response);
            check(write_response == AXI_RESP_OKAY, "random CQ_HEAD write");
            shadow_head = ((shadow_head & ~mask) | (data & mask)) & 32'hFFFF;
          end
          1: begin
            axil_write(REG_IRQ_ENABLE, data, strobes, write_response);
            check(write_response == AXI_RESP_OKAY, "random IRQ_ENABLE write");
            shadow_enable = ((shadow_enable & ~mask) | (data & mask)) & IrqAll;
          end
          2: expect_read(REG_CQ_HEAD, shadow_head, "random CQ_HEAD read");
          default: expect_read(REG_IRQ_ENABLE, shadow_enable, "random IRQ_ENABLE read");
        endcase
      end
    end

    // Buffer ECC capture: the first error since a clear is held
    $display("tb_hn_regs: ECC capture");
    stall_percent = 40;
    expect_write_okay(REG_ECC_CLEAR, 32'h3, "ECC_CLEAR capture and count");
    expect_read(REG_ECC_CAPTURE, 32'h0, "ECC_CAPTURE after its clear");
    expect_read(REG_ECC_COUNT, 32'h0, "ECC_COUNT after its clear");
    for (int round = 0; round < 8; round++) begin
      int bank;
      int row;
      int syndrome;
      bit uncorrectable;
      logic [31:0] first;
      bank = $urandom_range(7);
      row = $urandom_range(GB_ROWS - 1);
      syndrome = $urandom_range(255);
      uncorrectable = 1'($urandom);
      first = capture_value(uncorrectable, bank, row, syndrome);
      pulse_ecc(ecc_error(uncorrectable ? 0 : 1, uncorrectable, uncorrectable, bank, row, syndrome
                ));
      expect_read(REG_ECC_CAPTURE, first, "ECC_CAPTURE of the first error");
      pulse_ecc(ecc_error(2, 1, !uncorrectable, bank ^ 1, row ^ 5, syndrome ^ 'h81));
      expect_read(REG_ECC_CAPTURE, first, "ECC_CAPTURE holds the first error");
      axil_write(REG_ECC_CLEAR, 32'h1, 4'h0, write_response);
      expect_read(REG_ECC_CAPTURE, first, "ECC_CAPTURE after a clear with no strobe");
      expect_write_okay(REG_ECC_CLEAR, 32'h2, "ECC_CLEAR count");
      expect_read(REG_ECC_CAPTURE, first, "ECC_CAPTURE after a count clear");
      expect_write_okay(REG_ECC_CLEAR, 32'h1, "ECC_CLEAR capture");
      expect_read(REG_ECC_CAPTURE, 32'h0, "ECC_CAPTURE after its clear");
    end

    // Buffer ECC count: every corrected word of a cycle, saturating at 0xFFFF
    $display("tb_hn_regs: ECC count");
    begin
      int total;
      int corrected;
      total = 0;
      expect_write_okay(REG_ECC_CLEAR, 32'h2, "ECC_CLEAR count");
      @(posedge clk);
      for (int step = 0; step < 300; step++) begin
        corrected = $urandom_range(GB_BANKS);
        total += corrected;
        ecc_event_base <= ecc_error(corrected, 1'($urandom), 0, 0, 0, 0);
        @(posedge clk);
      end
      ecc_event_base <= '0;
      expect_read(REG_ECC_COUNT, 32'(total), "ECC_COUNT of random corrected errors");
      expect_write_okay(REG_ECC_CLEAR, 32'h1, "ECC_CLEAR capture");
      expect_read(REG_ECC_COUNT, 32'(total), "ECC_COUNT after a capture clear");

      // Run past 0xFFFF with eight corrected words a cycle
      @(posedge clk);
      ecc_event_base <= ecc_error(GB_BANKS, 0, 0, 0, 0, 0);
      wait_cycles((32'hFFFF - total) / GB_BANKS);
      ecc_event_base <= '0;
      expect_read(REG_ECC_COUNT, 32'(total + ((32'hFFFF - total) / GB_BANKS) * GB_BANKS),
                  "ECC_COUNT just below its limit");
      pulse_ecc(ecc_error(GB_BANKS, 0, 0, 0, 0, 0));
      expect_read(REG_ECC_COUNT, 32'hFFFF, "ECC_COUNT saturated");
      @(posedge clk);
      ecc_event_base <= ecc_error(GB_BANKS, 0, 0, 0, 0, 0);
      wait_cycles(40);
      ecc_event_base <= '0;
      expect_read(REG_ECC_COUNT, 32'hFFFF, "ECC_COUNT held at its limit");
      expect_write_okay(REG_ECC_CLEAR, 32'h2, "ECC_CLEAR count");
      expect_read(REG_ECC_COUNT, 32'h0, "ECC_COUNT after its clear");
    end

    // Buffer ECC enable and injection
    $display("tb_hn_regs: ECC enable and injection");
    expect_write_okay(REG_ECC_CTRL, 32'h0, "ECC_CTRL disable");
    check(!ecc_enable, "ECC disabled at the buffer");
    expect_write_okay(REG_ECC_CTRL, 32'h1, "ECC_CTRL enable");
    check(ecc_enable, "ECC enabled at the buffer");
    for (int round = 0; round < 8; round++) begin
      int bank;
      int bit0;
      int bit1;
      bit second;
      logic [31:0] armed;
      bank   = $urandom_range(7);
      bit0   = $urandom_range(127);
      bit1   = $urandom_range(127);
      second = 1'($urandom);
      armed  = inject_value(1, bank, bit0, second, bit1);
      expect_write_okay(REG_ECC_INJECT, armed, "ECC_INJECT arm");
      expect_read(REG_ECC_INJECT, armed, "ECC_INJECT armed");
      check(
          inject_valid && (inject.bank == 3'(bank)) && (inject.bit0 == 7'(bit0)) &&
                (inject.second == second) && (inject.bit1 == 7'(bit1)),
          "armed injection at the buffer");
      pulse_taken();
      @(posedge clk);
      check(!inject_valid, "injection disarmed once taken");
      expect_read(REG_ECC_INJECT, armed & ~32'h1, "ECC_INJECT after the take keeps its fields");
      pulse_taken();
      expect_read(REG_ECC_INJECT, armed & ~32'h1, "ECC_INJECT after a take while disarmed");
      expect_write_okay(REG_ECC_INJECT, armed, "ECC_INJECT arm again");
      expect_write_okay(REG_ECC_INJECT, armed & ~32'h1, "ECC_INJECT disarm");
      check(!inject_valid, "injection disarmed by a write of 0");
    end
    expect_write_okay(REG_ECC_INJECT, 32'h0, "ECC_INJECT clear");
    axil_write(REG_ECC_INJECT, 32'h007F_FF71, 4'b0001, write_response);
    expect_read(REG_ECC_INJECT, 32'h71, "ECC_INJECT written in its low byte only");
    expect_write_okay(REG_ECC_INJECT, 32'h0, "ECC_INJECT clear");

    // Requests that meet in the cycle in which a write is accepted, and in the cycles around it
    $display("tb_hn_regs: ECC requests that meet");
    stall_percent = 0;
    for (int offset = -1; offset <= 1; offset++) begin
      hn_gb_ecc_event_t first;
      hn_gb_ecc_event_t second;
      logic [31:0] expected_capture;
      logic [31:0] expected_count;
      logic [31:0] expected_inject;
      first  = ecc_error(1, 0, 0, 2, 100, 'h41);
      second = ecc_error(5, 1, 1, 5, 1234, 'h3C);

      // Capture clear and a new error: the error wins
      expect_write_okay(REG_ECC_CLEAR, 32'h3, "ECC_CLEAR capture and count");
      pulse_ecc(first);
      meet_address = REG_ECC_CLEAR;
      meet_event   = second;
      meet_taken   = 1'b0;
      if (offset < 0) begin
        pulse_ecc(second);
      end
      meet_mode <= (offset == 0) ? MEET_SAME : (offset > 0) ? MEET_AFTER : MEET_NONE;
      expect_write_okay(REG_ECC_CLEAR, 32'h1, "ECC_CLEAR capture meeting an error");
      meet_mode <= MEET_NONE;
      expected_capture = (offset < 0) ? 32'h0 : capture_value(1, 5, 1234, 'h3C);
      expect_read(REG_ECC_CAPTURE, expected_capture, $sformatf(
                  "ECC_CAPTURE with an error %0d cycles from its clear", offset));

      // Count clear and corrected errors: the clear wins
      expect_write_okay(REG_ECC_CLEAR, 32'h2, "ECC_CLEAR count");
      pulse_ecc(ecc_error(7, 0, 0, 0, 0, 0));
      if (offset < 0) begin
        pulse_ecc(second);
      end
      meet_mode <= (offset == 0) ? MEET_SAME : (offset > 0) ? MEET_AFTER : MEET_NONE;
      expect_write_okay(REG_ECC_CLEAR, 32'h2, "ECC_CLEAR count meeting corrected errors");
      meet_mode <= MEET_NONE;
      expected_count = (offset > 0) ? 32'd5 : 32'd0;
      expect_read(REG_ECC_COUNT, expected_count, $sformatf(
                  "ECC_COUNT with five corrected errors %0d cycles from its clear", offset));

      // A new arming and the take of the previous one: the write wins
      expect_write_okay(REG_ECC_INJECT, inject_value(1, 1, 10, 0, 0), "ECC_INJECT arm");
      meet_address = REG_ECC_INJECT;
      meet_event   = '0;
      meet_taken   = 1'b1;
      if (offset < 0) begin
        pulse_taken();
      end
      meet_mode <= (offset == 0) ? MEET_SAME : (offset > 0) ? MEET_AFTER : MEET_NONE;
      expect_write_okay(REG_ECC_INJECT, inject_value(1, 6, 70, 1, 65), "ECC_INJECT rearm");
      meet_mode <= MEET_NONE;
      expected_inject = inject_value((offset <= 0), 6, 70, 1, 65);
      expect_read(REG_ECC_INJECT, expected_inject, $sformatf(
                  "ECC_INJECT with a take %0d cycles from a new arming", offset));
      check(inject_valid == (offset <= 0), "arm at the buffer after the meeting take");

      // A disarming write and a take: both leave arm at 0
      meet_mode <= (offset == 0) ? MEET_SAME : (offset > 0) ? MEET_AFTER : MEET_NONE;
      expect_write_okay(REG_ECC_INJECT, inject_value(0, 6, 70, 1, 65), "ECC_INJECT disarm");
      meet_mode <= MEET_NONE;
      expect_read(REG_ECC_INJECT, inject_value(0, 6, 70, 1, 65), "ECC_INJECT disarmed");
    end

    $display("tb_hn_regs: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
