// Top-level testbench

module tb_hn_top;
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_tb_case_pkg::*;
  import hn_tb_layer_pkg::*;
  import hn_tb_env_pkg::*;
  import hn_ref_model_pkg::*;

  parameter int MESH_DIM = 4;

  logic                      clk;
  logic                      rst_n;
  longint                    cycle;
  longint                    cycle_limit;
  string                     test_name;
  hn_tb_env                  env;

  // AXI4 wires
  logic                      m_axi_awvalid;
  logic                      m_axi_awready;
  logic     [  AXI_ID_W-1:0] m_axi_awid;
  logic     [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic     [           7:0] m_axi_awlen;
  logic     [           2:0] m_axi_awsize;
  logic     [           1:0] m_axi_awburst;
  logic                      m_axi_awlock;
  logic     [           3:0] m_axi_awcache;
  logic     [           2:0] m_axi_awprot;
  logic     [           3:0] m_axi_awqos;
  logic                      m_axi_wvalid;
  logic                      m_axi_wready;
  logic     [AXI_DATA_W-1:0] m_axi_wdata;
  logic     [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_bvalid;
  logic                      m_axi_bready;
  logic     [  AXI_ID_W-1:0] m_axi_bid;
  logic     [           1:0] m_axi_bresp;
  logic                      m_axi_arvalid;
  logic                      m_axi_arready;
  logic     [  AXI_ID_W-1:0] m_axi_arid;
  logic     [AXI_ADDR_W-1:0] m_axi_araddr;
  logic     [           7:0] m_axi_arlen;
  logic     [           2:0] m_axi_arsize;
  logic     [           1:0] m_axi_arburst;
  logic                      m_axi_arlock;
  logic     [           3:0] m_axi_arcache;
  logic     [           2:0] m_axi_arprot;
  logic     [           3:0] m_axi_arqos;
  logic                      m_axi_rvalid;
  logic                      m_axi_rready;
  logic     [  AXI_ID_W-1:0] m_axi_rid;
  logic     [AXI_DATA_W-1:0] m_axi_rdata;
  logic     [           1:0] m_axi_rresp;
  logic                      m_axi_rlast;

  hn_tb_axil_if axil (.clk(clk));
  assign axil.rst_n = rst_n;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Hold assertions off over the first clock edge. The simulator gives $past a random value at
  // that edge, so the reset checks meant to start at the second edge of a reset fired there on
  // some seeds, on flops that the first edge clears.
  initial begin
    $assertoff;
    @(posedge clk);
    #0.25 $asserton;
  end

  hn_top #(
      .MESH_DIM(MESH_DIM)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (axil.irq)
  );

  hn_tb_axi_mem u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arqos  (m_axi_arqos),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  hn_tb_write_order_monitor u_write_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid)
  );

  // Stop a test that runs past its cycle budget
  always @(posedge clk) begin
    cycle <= cycle + 1;
    hn_tb_globals::cycle = cycle;
    if (cycle_limit > 0 && cycle > cycle_limit) begin
      $display("WATCHDOG: %s passed %0d cycles", test_name, cycle_limit);
      hn_tb_globals::report_probes();
      if (env != null) begin
        env.flits.report_pending();
        $display("%s: %0d passed, %0d failed", test_name, env.passed, env.failed + 1);
      end else begin
        $display("%s: 0 passed, 1 failed", test_name);
      end
      $finish;
    end
  end

  // Sample every reset of the block
  always @(negedge rst_n) begin
    if (env != null) env.sample_reset();
  end

  // Apply reset for a number of cycles, then wait for the buffer clear unless told not to; the
  // test continues at a rising edge
  task automatic apply_reset(int cycles, bit wait_clear = 1'b1);
    int waited;
    @(posedge clk);
    rst_n <= 1'b0;
    env.axil.idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    if (wait_clear) env.wait_gb_clear(4 * GB_CLEAR_CYCLES, "reset", waited);
  endtask

  // Identify the block
  task automatic check_identity();
    env.axil.expect_read(REG_ID, 32'hFFFF_FFFF, HN_ID_VALUE, "ID");
    env.axil.expect_read(REG_VERSION, 32'hFFFF_FFFF, HN_VERSION_VALUE, "VERSION");
    env.check(env.axil.errors == 0, "identity registers");
  endtask

  task automatic check_axil(string what);
    env.check(env.axil.errors == 0, $sformatf("%s: AXI4-Lite responses and values", what));
    env.axil.errors = 0;
  endtask

  // Test: directed 1x1 layer through every cluster
  task automatic test_1x1();
    hn_tb_conv_case cases[$];
    hn_tb_conv_case layer_case;
    bit [31:0] lo;
    bit [31:0] hi;
    longint mac_register;
    env.knobs.set_quiet();
    env.configure(8, 16);
    layer_case = new("top_1x1");
    layer_case.set_directed(MESH_DIM);
    env.check(layer_case.illegal() == "", $sformatf(
              "directed mapping legal: '%s'", layer_case.illegal()));
    layer_case.fill(env.rng);
    env.sample_case(layer_case, 0);
    cases.push_back(layer_case);
    env.run_job(cases, 60000, "1x1");

    // MAC_ACTIVE against the PE monitors
    env.axil.read_ok(REG_MAC_ACTIVE_LO, lo);
    env.axil.read_ok(REG_MAC_ACTIVE_HI, hi);
    mac_register = longint'({hi, lo});
    env.check(mac_register == env.flits.mac_lanes_total, $sformatf(
              "MAC_ACTIVE %0d equals the lanes counted at the PEs %0d",
              mac_register,
              env.flits.mac_lanes_total
              ));
    $display(
        "1x1: products in the layer %0d, lanes counted %0d",
        layer_case.height * layer_case.width * layer_case.in_channels * layer_case.out_channels,
        env.flits.mac_lanes_total);
    check_axil("1x1");
  endtask

  // Test: one pixel through one PE
  task automatic test_tiny();
    hn_tb_conv_case cases[$];
    hn_tb_conv_case layer_case;
    env.knobs.set_quiet();
    env.configure(8, 16);
    layer_case = new("tiny");
    layer_case.set_tiny();
    layer_case.fill(env.rng);
    cases.push_back(layer_case);
    env.run_job(cases, 20000, "tiny");
    check_axil("tiny");
  endtask

  // Test: one pixel through one PE in each of two clusters; each weight packet reaches both
  task automatic test_tiny_pair();
    hn_tb_conv_case cases[$];
    hn_tb_conv_case layer_case;
    env.knobs.set_quiet();
    env.configure(8, 16);
    layer_case = new("tiny_pair");
    layer_case.set_tiny();
    layer_case.mesh_cols = 2;
    layer_case.out_channels = 16;
    layer_case.fill(env.rng);
    cases.push_back(layer_case);
    env.run_job(cases, 20000, "tiny pair");
    check_axil("tiny pair");
  endtask

  // Test: random 1x1 layers under backpressure and latency
  task automatic test_random(int jobs);
    env.configure(4, 16);
    for (int j = 0; j < jobs; j++) begin
      hn_tb_conv_case cases[$];
      int count;
      int stress;
      stress = j % 3;
      if (stress == 0) env.knobs.set_quiet();
      else if (stress == 1) env.knobs.set_stress(40);
      else env.knobs.set_stress(300);
      env.knobs.interleave = env.rng.chance(70) && !$test$plusargs("axi_no_interleave");
      count = env.rng.range(1, 2);
      for (int i = 0; i < count; i++) begin
        hn_tb_conv_case layer_case;
        layer_case = new($sformatf("random_j%0d_d%0d", j, i));
        layer_case.choose(env.rng, MESH_DIM, 600);
        layer_case.fill(env.rng);
        env.sample_case(layer_case, stress);
        cases.push_back(layer_case);
      end
      env.run_job(cases, 100000, $sformatf("random job %0d", j));
    end
    $display("random: max reads outstanding %0d, max writes outstanding %0d, interleaved beats %0d",
             env.knobs.max_reads_outstanding, env.knobs.max_writes_outstanding,
             env.knobs.interleave_events);
    check_axil("random");
  endtask

  function automatic hn_tb_conv_case small_case(string name);
    hn_tb_conv_case layer_case;
    layer_case = new(name);
    layer_case.choose(env.rng, MESH_DIM, 200);
    layer_case.fill(env.rng);
    env.sample_case(layer_case, 1);
    return layer_case;
  endfunction

  // Test: four jobs queued, a refused fifth, clear and ring again
  task automatic test_jobs();
    hn_tb_conv_case jobs[5][$];
    int sizes[5] = '{1, 2, 1, 1, 1};
    int last_index[5];
    int tail_before;
    bit reached;
    bit [31:0] value;
    hn_tb_record_expect_t expected[$];
    env.knobs.set_stress(60);
    env.configure(8, 8);
    env.axil.write_ok(REG_CTRL, 32'd0);
    env.mark_counters();

    // Queue four jobs while fetching is off
    for (int j = 0; j < 5; j++) begin
      for (int i = 0; i < sizes[j]; i++) begin
        hn_tb_conv_case layer_case;
        layer_case = small_case($sformatf("jobs_j%0d_d%0d", j, i));
        jobs[j].push_back(layer_case);
        env.prepare(layer_case, 0, 1'b0);
        layer_case.predict_flits(env.flits);
        $display("jobs: %s", layer_case.describe());
      end
      last_index[j] = env.ring_tail - 1;
      if (j < 4) env.doorbell();
    end
    env.axil.expect_read(REG_STATUS, 32'h0000_0700, 32'h0000_0400, "four jobs queued");
    env.axil.read_ok(REG_RING_TAIL, value);
    tail_before = int'(value[15:0]);
    env.check(tail_before == last_index[3] + 1, $sformatf(
              "RING_TAIL %0d after four doorbells", tail_before));

    // The fifth doorbell is refused
    env.doorbell();
    env.axil.expect_read(REG_STATUS, 32'h0000_0702, 32'h0000_0402,
                         "overflow after a fifth doorbell");
    env.axil.expect_read(REG_IRQ_STATUS, 32'h4, 32'h4, "overflow interrupt");
    env.axil.expect_read(REG_RING_TAIL, 32'hFFFF, 32'(tail_before),
                         "tail unchanged by a refused doorbell");
    env.check(axil.irq == 1'b1, "irq raised by the overflow");
    check_axil("refused doorbell");
    env.axil.write_ok(REG_ERROR_CLEAR, 32'h1);
    env.axil.write_ok(REG_IRQ_STATUS, 32'h4);
    env.axil.expect_read(REG_STATUS, 32'h2, 32'h0, "overflow cleared");

    // Run, then ring the fifth job once there is room
    env.axil.write_ok(REG_CTRL, 32'd1);
    env.wait_records(1, 100000, reached);
    env.check(reached, "first job completed");
    env.doorbell();
    env.axil.expect_read(REG_RING_TAIL, 32'hFFFF, 32'(env.ring_tail),
                         "fifth doorbell accepted after the clear");
    env.wait_records(5, 300000, reached);
    env.check(reached, "five completion records");
    for (int j = 0; j < 5; j++) expected.push_back(env.completion(j, last_index[j], sizes[j]));
    env.next_job = 5;
    env.check_records(expected, "jobs");
    for (int j = 0; j < 5; j++) foreach (jobs[j][i]) env.check_output(jobs[j][i]);
    env.check_flits("jobs");
    env.check_bus("jobs");
    env.check_idle("jobs");
    env.check_counters("jobs");
    check_axil("jobs");
  endtask

  // Read the ID register with the request raised in the first cycle after reset
  task automatic reset_then_read(int cycles);
    bit [31:0] data;
    bit [1:0] resp;
    bit seen;
    @(posedge clk);
    rst_n <= 1'b0;
    env.axil.idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    axil.arvalid <= 1'b1;
    axil.araddr <= REG_ID;
    do begin
      @(negedge clk);
      seen = axil.arvalid && axil.arready;
      @(posedge clk);
    end while (!seen);
    axil.arvalid <= 1'b0;
    axil.rready  <= 1'b1;
    do begin
      @(negedge clk);
      data = axil.rdata;
      resp = axil.rresp;
    end while (!axil.rvalid);
    @(posedge clk);
    axil.rready <= 1'b0;
    env.check(data == HN_ID_VALUE && resp == 2'b00, $sformatf(
              "read raised in the first cycle after reset: data %h resp %0d", data, resp));
  endtask

  // Write IRQ_ENABLE with the request raised in the first cycle after reset
  task automatic reset_then_write(int cycles);
    bit aw_done;
    bit w_done;
    bit aw_seen;
    bit w_seen;
    bit [1:0] resp;
    @(posedge clk);
    rst_n <= 1'b0;
    env.axil.idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    axil.awvalid <= 1'b1;
    axil.awaddr <= REG_IRQ_ENABLE;
    axil.wvalid <= 1'b1;
    axil.wdata <= 32'h5;
    axil.wstrb <= 4'hF;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      aw_seen = axil.awvalid && axil.awready;
      w_seen  = axil.wvalid && axil.wready;
      @(posedge clk);
      if (aw_seen) begin
        aw_done = 1'b1;
        axil.awvalid <= 1'b0;
      end
      if (w_seen) begin
        w_done = 1'b1;
        axil.wvalid <= 1'b0;
      end
    end
    axil.bready <= 1'b1;
    do begin
      @(negedge clk);
      resp = axil.bresp;
    end while (!axil.bvalid);
    @(posedge clk);
    axil.bready <= 1'b0;
    env.check(resp == 2'b00, $sformatf("write raised in the first cycle after reset: resp %0d", resp
              ));
    env.axil.expect_read(REG_IRQ_ENABLE, 32'hF, 32'h5,
                         "IRQ_ENABLE written in the first cycle after reset");
    check_axil("write after reset");
  endtask

  // Test: reset in mid-traffic, access right after reset, then a clean job
  task automatic test_reset();
    hn_tb_conv_case layer_case;
    hn_tb_conv_case cases[$];
    int waited;
    env.knobs.set_stress(100);
    env.configure(8, 16);
    layer_case = new("reset_busy");
    layer_case.set_directed(MESH_DIM);
    layer_case.fill(env.rng);
    env.flits.enabled = 1'b0;
    env.prepare(layer_case, 0, 1'b0);
    env.doorbell();
    waited = 0;
    while (env.flits.mac_lanes_total == 0 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    env.check(env.flits.mac_lanes_total != 0, "busy layer reached the PEs before the reset");
    $display("reset: reset at cycle %0d with %0d read bursts issued", cycle, env.knobs.read_bursts);
    reset_then_read(7);
    env.check(axil.irq == 1'b0, "irq low after reset");
    reset_then_write(3);
    env.axil.expect_read(REG_STATUS, 32'h0000_070F, 32'h0000_0009,
                         "STATUS idle with the buffer clear running after reset");
    env.axil.expect_read(REG_CQ_TAIL, 32'hFFFF, 32'h0, "CQ_TAIL after reset");
    check_axil("registers after reset");

    // A clean job once the buffer clear has finished
    env.wait_gb_clear(4 * GB_CLEAR_CYCLES, "reset", waited);
    env.flits.clear();
    env.flits.enabled = 1'b1;
    env.knobs.protocol_errors = 0;
    env.knobs.set_stress(60);
    env.configure(8, 16);
    layer_case = new("reset_clean");
    layer_case.set_directed(MESH_DIM);
    layer_case.fill(env.rng);
    cases.push_back(layer_case);
    env.run_job(cases, 100000, "after reset");
  endtask

  // Run a job that must end in one fault record
  task automatic run_fault_job(hn_tb_conv_case layer_case, hn_fault_code_e code,
                               longint unsigned detail, string what);
    hn_tb_record_expect_t expected[$];
    hn_mapping_model_pkg::hn_mapping_model network;
    bit [7:0] descriptor[];
    int index;
    bit seen;
    env.flits.enabled = 1'b0;
    index = env.ring_tail;

    // Place the case as the environment does, but expect the mapping model to refuse a case
    // that breaks a route rule, with the field that the record must name
    env.prepare_place(layer_case, 0, 1'b0);
    layer_case.write_memory(env.memory);
    layer_case.build_descriptor(descriptor);
    if (code == FAULT_ILLEGAL_DESC && detail == 64'(FIELD_ROUTE)) begin
      network = new();
      network.run(descriptor, layer_case.input_words, layer_case.weight_stream, MESH_DIM);
      env.check(network.refused == 32'h1 << FIELD_ROUTE, $sformatf(
                "%s: the mapping model refuses fields %b", what, network.refused));
    end else begin
      env.check_mapping(layer_case, descriptor);
    end
    env.put_descriptor(descriptor);
    env.knobs.add_window(layer_case.output_address,
                         layer_case.output_address + layer_case.height * layer_case.output_pitch);
    if (env.dump_enable) begin
      layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
      env.dumps++;
    end
    $display("%s: %s", what, layer_case.describe());
    env.mark_counters();
    env.doorbell();
    env.wait_irq(100000, seen);
    env.check(seen, $sformatf("%s: interrupt", what));
    if (!seen) return;
    repeat (200) @(posedge clk);
    expected.push_back(env.fault_exact(env.next_job, index, code, detail, 0));
    env.next_job++;
    env.check_records(expected, what);
    env.clear_irq(32'h1 << IRQ_FAULT_BIT, what);
    env.check_idle(what);
    env.check_counters(what);
    env.sample_fault(int'(code));
    env.flits.clear();
    env.flits.errors  = 0;
    env.flits.enabled = 1'b1;
    env.knobs.rules.delete();
  endtask

  task automatic clean_job(string name);
    hn_tb_conv_case cases[$];
    hn_tb_conv_case layer_case;
    layer_case = new(name);
    layer_case.choose(env.rng, MESH_DIM, 400);
    layer_case.fill(env.rng);
    cases.push_back(layer_case);
    env.run_job(cases, 100000, name);
  endtask

  // Test: read error and illegal descriptors, each followed by a clean job
  task automatic test_faults();
    hn_tb_conv_case layer_case;
    env.configure(8, 16);

    // Read SLVERR among many outstanding reads
    env.knobs.set_stress(300);
    env.knobs.ar_ready_percent = 100;
    layer_case = new("fault_slverr");
    layer_case.set_directed(MESH_DIM);
    layer_case.input_xfer_variant = 0;
    layer_case.fill(env.rng);
    run_slverr(layer_case);
    clean_job("fault_clean_1");

    // Illegal descriptor: bad magic
    env.knobs.set_stress(40);
    layer_case = small_case("fault_magic");
    layer_case.bad_magic = 1'b1;
    run_fault_job(layer_case, FAULT_ILLEGAL_DESC, 64'(FIELD_MAGIC), "illegal magic");
    clean_job("fault_clean_2");

    // Illegal descriptor: a spilling cluster in a layer of one channel pass
    layer_case = small_case("fault_dest");
    layer_case.spill_one_pass = 1'b1;
    run_fault_job(layer_case, FAULT_ILLEGAL_DESC, 64'(FIELD_ROUTE), "spill in one channel pass");
    clean_job("fault_clean_3");
    check_axil("faults");
  endtask

  // SLVERR on the eleventh input read burst; the rule is bound after memory placement
  task automatic run_slverr(hn_tb_conv_case layer_case);
    hn_tb_record_expect_t expected[$];
    bit [7:0] descriptor[];
    bit seen;
    int index;
    env.flits.enabled = 1'b0;
    index = env.ring_tail;
    layer_case.build_weights(env.rng);
    layer_case.place_regions(env.rng, 0, 1'b0);
    layer_case.place_memory(env.rng, env.arena);
    layer_case.write_memory(env.memory);
    layer_case.build_descriptor(descriptor);
    env.put_descriptor(descriptor);
    env.knobs.rules.delete();
    void'(env.knobs.add_rule(
        1'b0,
        layer_case.input_address,
        layer_case.input_address + layer_case.height * layer_case.input_pitch,
        10,
        2'b10
    ));
    $display("read error: %s", layer_case.describe());
    env.mark_counters();
    env.doorbell();
    env.wait_irq(100000, seen);
    env.check(seen, "read error: interrupt");
    if (!seen) return;
    repeat (200) @(posedge clk);
    $display("read error: max reads outstanding %0d", env.knobs.max_reads_outstanding);
    env.check(env.knobs.rules[0].hit_address.size() == 1, "read error: SLVERR injected once");
    expected.push_back(env.fault_exact(
                       env.next_job,
                       index,
                       FAULT_READ_SLVERR,
                       env.knobs.rules[0].hit_address.size() > 0 ? env.knobs.rules[0].hit_address[0] : 0,
                       0
                       ));
    env.next_job++;
    env.check_records(expected, "read error");
    env.clear_irq(32'h1 << IRQ_FAULT_BIT, "read error");
    env.check_idle("read error");
    env.check_counters("read error");
    env.sample_fault(int'(FAULT_READ_SLVERR));
    env.flits.clear();
    env.flits.errors  = 0;
    env.flits.enabled = 1'b1;
    env.knobs.rules.delete();
    env.knobs.protocol_errors = 0;
    env.knobs.stray_writes = 0;
  endtask

  // Test: 28x28, 64 to 128 pointwise with the input resident and output row tiles ping-ponged
  task automatic test_pointwise_perf();
    hn_tb_conv_case full;
    hn_tb_conv_case tiles[$];
    hn_tb_record_expect_t expected[$];
    bit [7:0] descriptor[];
    hn_desc_flags_t flags;
    hn_xfer_t xfer;
    hn_region_t input_all;
    hn_region_t param_region;
    hn_region_t out_regions[2];
    int tile_rows[3] = '{10, 10, 8};
    int first_row;
    bit seen;
    longint cycles;
    longint macs;
    longint start_macs;
    longint first_index;
    longint stalls;
    longint accesses;
    longint first_read;
    longint last_write;
    longint window;
    longint products;
    real ratio;
    hn_tb_directed_pkg::hn_tb_buffer_counts buffer;
    env.knobs.set_quiet();
    env.configure(8, 16);
    buffer = hn_tb_directed_pkg::hn_tb_directed_globals::buffer;
    products = longint'(28) * 28 * 64 * 128;

    // Whole layer in one model run
    full = new("perf_full");
    full.set_pointwise_tile(28);
    full.fill(env.rng);
    full.build_weights(env.rng);
    full.place_memory(env.rng, env.arena);
    full.write_memory(env.memory);

    // Buffer plan: resident input, parameters, two output tiles
    input_all = '0;
    input_all.bank_log2 = 2'd3;
    input_all.base_row = '0;
    input_all.row_count = 12'd784;
    param_region = '0;
    param_region.bank_log2 = 2'd3;
    param_region.base_row = GB_ROW_W'(784);
    param_region.row_count = 12'd32;
    for (int i = 0; i < 2; i++) begin
      out_regions[i] = '0;
      out_regions[i].bank_log2 = 2'd3;
      out_regions[i].base_row = GB_ROW_W'(816 + 560 * i);
      out_regions[i].row_count = 12'd560;
    end

    // Job 0: load input and parameters
    descriptor = new[DESC_BYTES];
    foreach (descriptor[i]) descriptor[i] = 8'h00;
    flags = '0;
    flags.magic = DESC_MAGIC;
    flags.load_input = 1'b1;
    flags.load_param = 1'b1;
    hn_tb_put(descriptor, DESC_OFF_FLAGS, 1024'(flags), 4);
    xfer = full.make_xfer(full.input_address, full.input_pitch, 8, input_all, 1);
    hn_tb_put(descriptor, DESC_OFF_XFER_INPUT, 1024'(xfer), DESC_XFER_BYTES);
    xfer = '0;
    xfer.address = full.param_address;
    xfer.region = param_region;
    xfer.run_bytes = 16'(16 * 128);
    xfer.count1 = 1;
    xfer.count2 = 1;
    xfer.count3 = 1;
    hn_tb_put(descriptor, DESC_OFF_XFER_PARAM, 1024'(xfer), DESC_XFER_BYTES);
    env.put_descriptor(descriptor);
    env.doorbell();
    env.wait_irq(100000, seen);
    env.check(seen, "perf: load job interrupt");
    expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
    env.next_job++;
    env.check_records(expected, "perf load");
    env.clear_irq(32'h1, "perf load");
    expected.delete();

    // Job 1: three row tiles, output regions alternate
    first_row   = 0;
    first_index = env.ring_tail;
    foreach (tile_rows[t]) begin
      hn_tb_conv_case tile;
      tile = new($sformatf("perf_tile%0d", t));
      tile.set_pointwise_tile(tile_rows[t]);
      tile.load_input = 1'b0;
      tile.load_param = 1'b0;
      tile.fill(env.rng);
      for (int p = 0; p < tile.height * tile.width; p++) begin
        for (int c = 0; c < 64; c++)
        tile.model.activation[p*64+c] = full.model.activation[(first_row*28+p)*64+c];
      end
      tile.model.weight = full.model.weight;
      tile.model.bias   = full.model.bias;
      tile.model.scale  = full.model.scale;
      tile.model.shift  = full.model.shift;
      tile.model.run();
      for (int p = 0; p < tile.height * tile.width; p++) begin
        for (int c = 0; c < 64; c++) tile.input_words[p*64+c] = tile.model.activation[p*64+c];
      end
      tile.weight_stream = full.weight_stream;
      tile.weight_address = full.weight_address;
      tile.input_region = input_all;
      tile.input_region.base_row = GB_ROW_W'(first_row * 28);
      tile.input_region.row_count = 12'(tile_rows[t] * 28);
      tile.output_region = out_regions[t%2];
      tile.param_region = param_region;
      tile.output_pitch = tile.width * 16 * 8;
      tile.output_address = full.output_address + first_row * 28 * 128;
      tile.build_descriptor(descriptor);
      env.put_descriptor(descriptor);
      tile.predict_flits(env.flits);
      tiles.push_back(tile);
      if (env.dump_enable) begin
        tile.dump($sformatf("%s/%s.txt", env.dump_dir, tile.name));
        env.dumps++;
      end
      first_row += tile_rows[t];
    end
    env.knobs.add_window(full.output_address, full.output_address + 784 * 128);
    env.memory.poison(full.output_address, 784 * 128, 8'hEE);

    // Count from the doorbell to the interrupt
    env.axil.write_ok(REG_COUNTER_CTRL, 32'h1);
    start_macs = env.flits.mac_lanes_total;
    buffer.clear();
    buffer.enabled = 1'b1;
    env.doorbell();
    env.wait_irq(200000, seen);
    buffer.enabled = 1'b0;
    env.axil.write_ok(REG_COUNTER_CTRL, 32'h2);
    env.check(seen, "perf: compute job interrupt");
    if (!seen) return;
    read_counter(REG_CYCLES_LO, cycles);
    read_counter(REG_MAC_ACTIVE_LO, macs);
    read_counter(REG_STALL_LO, stalls);
    read_counter(REG_GB_ACCESS_LO, accesses);

    // First flit to last output word, taken at the buffer ports
    first_read =
        buffer.first_of(gb_port_feeder(MESH_DIM, 0), gb_port_feeder(MESH_DIM, 2 * MESH_DIM - 1));
    last_write =
        buffer.last_of(gb_port_post_write(MESH_DIM, 0), gb_port_post_write(MESH_DIM, MESH_DIM - 1));
    window = last_write - first_read + 1;
    ratio = window > 0 ? real'(products) / (512.0 * real'(window)) : 0.0;
    $display(
        "perf: first feeder read at %0d, last output write at %0d, %0d cycles, MAC-active %0.1f%% against the 75%% target (ideal 12544, at most 16725 cycles)",
        first_read, last_write, window, 100.0 * ratio);
    $display(
        "perf: doorbell to interrupt CYCLES %0d MAC_ACTIVE %0d (PE monitors %0d) STALL %0d GB_ACCESS %0d",
        cycles, macs, env.flits.mac_lanes_total - start_macs, stalls, accesses);
    env.check(macs == products && env.flits.mac_lanes_total - start_macs == products, $sformatf(
              "perf: MAC_ACTIVE %0d and the PE lanes %0d equal the %0d products",
              macs,
              env.flits.mac_lanes_total - start_macs,
              products
              ));
    env.check(window > 0 && window <= 16725, $sformatf(
              "perf: %0d cycles from the first flit to the last output word, at most 16725", window
              ));
    expected.push_back(env.completion(env.next_job, int'(first_index) + 2, 3));
    env.next_job++;
    env.check_records(expected, "perf");
    env.clear_irq(32'h1, "perf");
    foreach (tiles[t]) env.check_output(tiles[t]);
    env.check_flits("perf");
    env.check_bus("perf");
    env.check_idle("perf");
    check_axil("perf");
  endtask

  // Test: reference model against hand-worked values, plus layers for the recomputation script
  task automatic test_model();
    hn_ref_layer layer;
    int got;
    for (int i = 0; i < 10; i++) begin
      layer = new();
      layer.kind = env.rng.chance(30) ? KIND_DEPTHWISE : KIND_CONV;
      layer.in_height = env.rng.range(1, 9);
      layer.in_width = env.rng.range(1, 9);
      layer.in_channels = env.rng.range(1, 20);
      layer.out_channels = layer.kind == KIND_DEPTHWISE ? layer.in_channels : env.rng.range(1, 20);
      layer.filter_rows = env.rng.range(1, 3);
      layer.filter_cols = env.rng.range(1, 3);
      layer.stride = env.rng.range(1, 2);
      layer.pad_top = env.rng.range(0, layer.filter_rows - 1);
      layer.pad_left = env.rng.range(0, layer.filter_cols - 1);
      layer.out_height = (layer.in_height + 2 * layer.pad_top - layer.filter_rows) / layer.stride + 1;
      layer.out_width = (layer.in_width + 2 * layer.pad_left - layer.filter_cols) / layer.stride + 1;
      if (layer.out_height < 1) layer.out_height = 1;
      if (layer.out_width < 1) layer.out_width = 1;
      layer.activation = new[layer.in_height * layer.in_width * layer.in_channels];
      foreach (layer.activation[j]) layer.activation[j] = byte'(env.rng.range(-128, 127));
      layer.weight = new[layer.kind == KIND_DEPTHWISE ? layer.out_channels * layer.filter_rows * layer.filter_cols
                                                      : layer.out_channels * layer.filter_rows * layer.filter_cols * layer.in_channels];
      foreach (layer.weight[j]) layer.weight[j] = byte'(env.rng.range(-128, 127));
      layer.accumulate();
      layer.dump($sformatf("%s/model_%0d.txt", env.dump_dir, i));
      env.dumps++;
    end

    // Post-processing steps worked by hand
    layer = new();
    layer.out_channels = 1;
    layer.out_width = 1;
    layer.bias = new[1];
    layer.scale = new[1];
    layer.shift = new[1];
    layer.residual = new[1];
    layer.bias[0] = 28;
    layer.scale[0] = 3;
    layer.shift[0] = 2;
    got = layer.post_value(100, 0, 0, 0);
    env.check(got == 96, $sformatf("model: (100 + 28) * 3 rounded >> 2 = 96, got %0d", got));
    layer.bias[0] = 0;
    layer.scale[0] = 1;
    layer.shift[0] = 1;
    got = layer.post_value(-5, 0, 0, 0);
    env.check(got == -2, $sformatf("model: -5 rounded >> 1 = -2, got %0d", got));
    got = layer.post_value(-6, 0, 0, 0);
    env.check(got == -3, $sformatf("model: -6 rounded >> 1 = -3, got %0d", got));
    layer.shift[0] = 0;
    got = layer.post_value(300, 0, 0, 0);
    env.check(got == 127, $sformatf("model: 300 saturates to 127, got %0d", got));
    got = layer.post_value(-300, 0, 0, 0);
    env.check(got == -128, $sformatf("model: -300 saturates to -128, got %0d", got));
    layer.act_mode = ACT_MODE_RELU6;
    layer.act_max = 6;
    got = layer.post_value(9, 0, 0, 0);
    env.check(got == 6, $sformatf("model: ReLU6 clamps 9 to 6, got %0d", got));
    got = layer.post_value(-9, 0, 0, 0);
    env.check(got == 0, $sformatf("model: ReLU6 clamps -9 to 0, got %0d", got));
    layer.act_mode = ACT_MODE_NONE;
    layer.residual_enable = 1'b1;
    layer.residual[0] = -100;
    got = layer.post_value(120, 0, 0, 0);
    env.check(got == 20, $sformatf("model: residual -100 added before saturation, got %0d", got));
    got = layer.post_value(2000000000, 0, 0, 0);
    env.check(got == 127, $sformatf("model: residual added to the 64-bit value, got %0d", got));
    layer.residual_enable = 1'b0;
    layer.bias[0] = 32'h7FFF_FFFF;
    layer.scale[0] = 1;
    got = layer.post_value(1, 0, 0, 0);
    env.check(got == -128, $sformatf("model: bias add wraps at 32 bits, got %0d", got));
    layer.bias[0] = 0;
    layer.scale[0] = 32'h8000_0000;
    layer.shift[0] = 63;
    got = layer.post_value(32'h8000_0000, 0, 0, 0);
    env.check(got == -1, $sformatf(
              "model: 2^62 rounded at shift 63 wraps to -2^63 >>> 63 = -1, got %0d", got));

    // Pooling on a 2x2 tile
    layer = new();
    layer.kind = KIND_DEPTHWISE;
    layer.in_height = 2;
    layer.in_width = 2;
    layer.in_channels = 1;
    layer.out_channels = 1;
    layer.out_height = 2;
    layer.out_width = 2;
    layer.filter_rows = 1;
    layer.filter_cols = 1;
    layer.stride = 1;
    layer.activation = '{1, 2, 3, 5};
    layer.weight = '{1};
    layer.bias = '{0};
    layer.scale = '{1};
    layer.shift = '{0};
    layer.pool_mode = POOL_MODE_AVG;
    layer.run();
    env.check(layer.result.size() == 1 && layer.result[0] == 3,
              "model: average pool (11 + 2) >>> 2 = 3");
    layer.activation = '{-1, -2, -3, -5};
    layer.run();
    env.check(layer.result[0] == -3, $sformatf(
              "model: average pool (-11 + 2) >>> 2 = -3, got %0d", layer.result[0]));
    layer.pool_mode = POOL_MODE_MAX;
    layer.run();
    env.check(layer.result[0] == -1, "model: max pool");
  endtask

  // Test: generated mappings through the mapping interpreter only
  task automatic test_mapping(int count);
    for (int i = 0; i < count; i++) begin
      hn_tb_conv_case layer_case;
      bit [7:0] descriptor[];
      layer_case = new($sformatf("mapping_%0d", i));
      if (i == 0) layer_case.set_directed(MESH_DIM);
      else if (i == 1) layer_case.set_pointwise_tile(10);
      else layer_case.choose(env.rng, MESH_DIM, 600);
      layer_case.fill(env.rng);
      layer_case.build_weights(env.rng);
      layer_case.place_regions(env.rng, 0, 1'b0);
      layer_case.place_memory(env.rng, env.arena);
      layer_case.build_descriptor(descriptor);
      $display("mapping: %s", layer_case.describe());
      env.check_mapping(layer_case, descriptor);
      if (i < 4) begin
        layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
        env.dumps++;
      end
    end
    check_rs_mappings(12, 1'b0);
  endtask

  // Test: folded row-stationary mappings through the mapping interpreter, without the design. The
  // mapping test runs first, so the folded layers come from the same random stream as before.
  task automatic test_fold_mapping(int count);
    test_mapping(40);
    check_rs_mappings(count, 1'b1);

    // Reload rules of spilling chains of two and of three clusters
    check_reload_rules(2);
    if (MESH_DIM > 2) check_reload_rules(3);
  endtask

  // Test: chained row-stationary jobs under backpressure, long latency and interleaved reads
  task automatic test_rs_random(int jobs, bit folds);
    hn_tb_rs_coverage coverage;
    int layers;
    coverage = new((MESH_DIM == 4 ? 0 : 2) + (folds ? 1 : 0));
    env.configure(8, 16);
    layers = 0;
    void'($value$plusargs("rs_jobs=%d", jobs));

    // Add up to three jobs for the required kinds that the steered jobs left out
    for (int j = 0; j < jobs + 3; j++) begin
      hn_tb_conv_case cases[$];
      hn_tb_rs_case source;
      bit added;
      int count;
      added = j >= jobs;
      if (added && !coverage.plan_added_job()) break;
      env.knobs.set_stress(300);
      count = env.rng.range(3, 6);
      if (added) begin
        if (count <= coverage.added_kinds.size()) count = coverage.added_kinds.size() + 1;
        $display("rs job %0d: added for %0d missing kinds", j, coverage.added_kinds.size());
      end
      source = null;
      for (int i = 0; i < count; i++) begin
        hn_tb_rs_case layer_case;
        int act_wanted;
        int weight_wanted;
        int kind_wanted;
        bit kind_required;
        int int4_wanted;
        int fold_wanted;

        // Ask for a kind, weight width, fold and mode changes that no layer has had yet, or take
        // the planned kind of an added job, and pool only the last layer of a job
        kind_required = 1'b0;
        if (added) kind_required = coverage.choose_added_kind(i, kind_wanted, int4_wanted);
        else coverage.choose_kind(i == 0, kind_wanted, int4_wanted);
        coverage.choose_modes(source, act_wanted, weight_wanted);
        fold_wanted = coverage.choose_fold(folds);
        layer_case = hn_tb_rs_new_layer(
            $sformatf(
                "rs_j%0d_d%0d", j, i
            ),
            env.rng,
            MESH_DIM,
            folds,
            folds && i == 0,
            source,
            act_wanted,
            weight_wanted,
            i == count - 1 ? 1 + j % 2 : -1,
            kind_wanted,
            int4_wanted,
            fold_wanted,
            kind_required
        );
        env.check(layer_case != null, $sformatf("rs job %0d: layer %0d generated", j, i));
        if (layer_case == null) break;
        layer_case.fill(env.rng);
        coverage.sample(layer_case, source);
        env.sample_case(layer_case, 2);
        cases.push_back(layer_case);
        source = layer_case;
        layers++;
        $display("rs job %0d: layer %0d of %0d generated, %s", j, i + 1, count,
                 layer_case.describe());
      end
      if (cases.size() == 0) continue;
      $display("rs job %0d: running %0d chained layers", j, cases.size());
      env.run_job(cases, 600000, $sformatf("rs job %0d", j));
      $display("rs job %0d: done at cycle %0d, %0d passed, %0d failed so far", j, cycle,
               env.passed, env.failed);
    end
    $display("rs: max reads outstanding %0d, max writes outstanding %0d, interleaved beats %0d",
             env.knobs.max_reads_outstanding, env.knobs.max_writes_outstanding,
             env.knobs.interleave_events);
    coverage.report("rs:");
    hn_tb_rs_report_solves("rs:");
    env.check(coverage.kinds_missing() == 0, $sformatf(
              "rs: every required layer kind generated (%0d missing)", coverage.kinds_missing()));
    env.check(coverage.modes_missing() == 0, $sformatf(
              "rs: every delivery mode on both networks (%0d missing)", coverage.modes_missing()));
    check_axil("rs");
  endtask

  // Row-stationary mappings through the mapping interpreter only
  task automatic check_rs_mappings(int count, bit folds);
    for (int i = 0; i < count; i++) begin
      hn_tb_rs_case layer_case;
      bit [7:0] descriptor[];
      layer_case = hn_tb_rs_new_layer(
          $sformatf(
              "mapping_rs%s_%0d", folds ? "_fold" : "", i
          ),
          env.rng,
          MESH_DIM,
          folds,
          folds,
          null
      );
      env.check(layer_case != null, $sformatf("row-stationary layer %0d generated", i));
      if (layer_case == null) continue;
      layer_case.fill(env.rng);
      layer_case.build_weights(env.rng);
      layer_case.place_regions(env.rng, 0, 1'b0);
      layer_case.place_memory(env.rng, env.arena);
      layer_case.build_descriptor(descriptor);
      $display("mapping: %s", layer_case.describe());
      env.check_mapping(layer_case, descriptor);
      if (i < 6) begin
        layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
        env.dumps++;
      end
    end
  endtask

  `include "dv/top/tb_hn_top_system.svh"
  `include "tb_hn_top_flow.svh"
  `include "tb_hn_top_layers.svh"
  `include "tb_hn_top_preload.svh"
  `include "tb_hn_top_gate.svh"
  `include "tb_hn_top_ecc.svh"
  `include "tb_hn_top_cmd.svh"
  `include "tb_hn_top_abort.svh"
  `include "tb_hn_top_dma.svh"

  initial begin
    longint unsigned seed;

    // Drop reset after time zero so that the asynchronous reset sees an edge
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
    cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "1x1";

    // Cycle budget of each test, well above its expected length
    case (test_name)
      "tiny": cycle_limit = 40000;
      "tiny_pair": cycle_limit = 40000;
      "1x1": cycle_limit = 100000;
      "random": cycle_limit = 1200000;
      "jobs": cycle_limit = 500000;
      "reset": cycle_limit = 400000;
      "faults": cycle_limit = 900000;
      "pointwise_perf": cycle_limit = 400000;
      "idle": cycle_limit = 200000;
      "wake": cycle_limit = 400000;
      "faults_more": cycle_limit = 1000000;
      "faults_fields": cycle_limit = 1500000;
      "faults_abort": cycle_limit = 600000;
      "idle_unused": cycle_limit = 200000;
      "host": cycle_limit = 800000;
      "mutate": cycle_limit = 1500000;
      "depthwise_perf": cycle_limit = 400000;
      "modes": cycle_limit = 40000;
      "conv_access": cycle_limit = 600000;
      "corners": cycle_limit = 400000;
      "fold_corners": cycle_limit = 600000;
      "rs_random": cycle_limit = 3000000;
      "folds_random": cycle_limit = 1500000;
      "preload_tiles": cycle_limit = 400000;
      "preload_stall": cycle_limit = 300000;
      "gate": cycle_limit = 100000;
      "flow_order": cycle_limit = 100000;
      "ecc_single": cycle_limit = 600000;
      "ecc_double": cycle_limit = 1000000;
      "ecc_review": cycle_limit = 1000000;
      "ecc_prefetch": cycle_limit = 200000;
      "cmd_desc_order": cycle_limit = 300000;
      "cmd_refused_wake": cycle_limit = 200000;
      "cmd_unused_wake": cycle_limit = 200000;
      "cmd_drain_doorbell": cycle_limit = 300000;
      "cmd_younger_fault": cycle_limit = 400000;
      "cmd_younger_abort": cycle_limit = 400000;
      "cmd_weight_backlog": cycle_limit = 600000;
      "cmd_record_hold": cycle_limit = 100000;
      "cmd_record_order": cycle_limit = 300000;
      "cmd_fetch_error": cycle_limit = 200000;
      "cmd_abort_retire": cycle_limit = 400000;
      "dma_wdata_first": cycle_limit = 100000;
      default: cycle_limit = 100000;
    endcase
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));

    env = new(axil, seed, MESH_DIM);
    void'($value$plusargs("dump_dir=%s", env.dump_dir));
    $display("%s: seed %0d, mesh %0dx%0d", test_name, seed, MESH_DIM, MESH_DIM);
    env.axil.idle();

    // Release reset for the two edges the synchronizer takes to rise, then assert it again. The
    // simulator applies an asynchronous reset only on an edge, and the cluster clocks are gated
    // during reset, so a synchronized reset that starts low would leave the clusters unreset. The
    // memory model runs once reset is released, so this follows the environment's construction.
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    #0.25 rst_n = 1'b0;

    if (test_name != "model" && test_name != "mapping") begin
      apply_reset(10);
      check_identity();
    end
    case (test_name)
      "model": test_model();
      "mapping": test_mapping(40);
      "tiny": test_tiny();
      "tiny_pair": test_tiny_pair();
      "1x1": test_1x1();
      "random": test_random(9);
      "jobs": test_jobs();
      "reset": test_reset();
      "faults": test_faults();
      "pointwise_perf": test_pointwise_perf();
      "idle": test_idle();
      "wake": test_wake();
      "faults_more": test_faults_more();
      "faults_fields": test_faults_fields();
      "faults_abort": test_faults_abort();
      "idle_unused": test_idle_unused();
      "host": test_host();
      "mutate": test_mutate(30);
      "depthwise_perf": test_depthwise_perf();
      "modes": test_modes();
      "conv_access": test_conv_access();
      "pool": test_pool();
      "pool_limits": test_pool_limits();
      "corners": test_corners();
      "fold_corners": test_fold_corners();
      "rs_random": test_rs_random(3, 1'b0);
      "fold_mapping": test_fold_mapping(6);
      "folds_random": test_rs_random(3, 1'b1);
      "preload_tiles": test_preload_tiles();
      "preload_stall": test_preload_stall();
      "gate": test_gate();
      "flow_order": test_flow_order();
      "cmd_desc_order": test_cmd_desc_order();
      "cmd_refused_wake": test_cmd_refused_wake();
      "cmd_unused_wake": test_cmd_unused_wake();
      "cmd_drain_doorbell": test_cmd_drain_doorbell();
      "cmd_younger_fault": test_cmd_younger_fault();
      "cmd_younger_abort": test_cmd_younger_abort();
      "cmd_weight_backlog": test_cmd_weight_backlog();
      "cmd_record_hold": test_cmd_record_hold();
      "cmd_record_order": test_cmd_record_order();
      "cmd_fetch_error": test_cmd_fetch_error();
      "cmd_abort_retire": test_cmd_abort_retire();
      "dma_wdata_first": test_dma_wdata_first();
`ifndef HN_GATE_SIM
      "ecc_single": test_ecc_single();
      "ecc_double": test_ecc_double();
      "ecc_review": test_ecc_review();
      "ecc_prefetch": test_ecc_prefetch();
`endif
      default: env.check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d layer dumps in %s", test_name, env.dumps, env.dump_dir);
    $display("%s: %0d passed, %0d failed", test_name, env.passed, env.failed);
    $finish;
  end

endmodule
