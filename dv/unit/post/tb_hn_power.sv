// Power manager unit testbench

module tb_hn_power;

  import hn_pkg::*;

  localparam int MESH_DIM = 4;
  localparam int NC = MESH_DIM * MESH_DIM;
  localparam int IDLE_CYCLES = 16;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic [NC-1:0] cmd_power_cluster_hold;
  logic [NC-1:0] cluster_power_busy;
  logic [NC-1:0] port_power_waiting;
  logic [NC-1:0] cmd_power_cluster_offer;
  logic [NC-1:0] cmd_power_cluster_used;
  logic cmd_power_wake;
  logic cmd_flush;
  logic [NC-1:0] power_cluster_clk;
  logic [NC-1:0] power_cluster_clk_on;
  logic [GB_BANKS-1:0] cmd_power_bank_hold;
  logic [GB_BANKS-1:0] gbuf_power_bank_demand;
  logic [GB_BANKS-1:0] power_gbuf_sleep_req;
  logic [GB_BANKS-1:0] gbuf_power_awake;
  logic [MAX_CLUSTERS-1:0] power_regs_cluster_on;
  logic [GB_BANKS-1:0] power_regs_bank_awake;

  hn_power #(
      .MESH_DIM(MESH_DIM)
  ) u_power (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_power_cluster_hold (cmd_power_cluster_hold),
      .cluster_power_busy     (cluster_power_busy),
      .port_power_waiting     (port_power_waiting),
      .cmd_power_cluster_offer(cmd_power_cluster_offer),
      .cmd_power_cluster_used (cmd_power_cluster_used),
      .cmd_power_wake         (cmd_power_wake),
      .cmd_flush              (cmd_flush),
      .power_cluster_clk      (power_cluster_clk),
      .power_cluster_clk_on   (power_cluster_clk_on),
      .cmd_power_bank_hold    (cmd_power_bank_hold),
      .gbuf_power_bank_demand (gbuf_power_bank_demand),
      .power_gbuf_sleep_req   (power_gbuf_sleep_req),
      .gbuf_power_awake       (gbuf_power_awake),
      .power_regs_cluster_on  (power_regs_cluster_on),
      .power_regs_bank_awake  (power_regs_bank_awake)
  );

  int passed;
  int failed;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Bank model: awake follows the sleep request after a short delay
  logic [GB_BANKS-1:0] sleep_delay_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      sleep_delay_q <= '0;
      gbuf_power_awake <= '1;
    end else begin
      sleep_delay_q <= power_gbuf_sleep_req;
      gbuf_power_awake <= ~sleep_delay_q;
    end
  end

  // Count gated clock edges per cluster while its enable flop is low
  int gated_edges[NC];
  int running_edges[NC];
  logic [NC-1:0] enable_seen;

  for (genvar cluster = 0; cluster < NC; cluster++) begin : gen_edges
    always @(posedge power_cluster_clk[cluster]) begin
      if (rst_n) begin
        if (enable_seen[cluster]) running_edges[cluster]++;
        else gated_edges[cluster]++;
      end
    end
  end

  // The enable seen by the edge at the end of a cycle is the flop value during that cycle
  always @(negedge clk) enable_seen <= power_cluster_clk_on;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, message);
    end
  endfunction

  task automatic idle_inputs();
    cmd_power_cluster_hold <= '0;
    cluster_power_busy <= '0;
    port_power_waiting <= '0;
    cmd_power_cluster_offer <= '0;
    cmd_power_cluster_used <= '0;
    cmd_power_wake <= 1'b0;
    cmd_flush <= 1'b0;
    cmd_power_bank_hold <= '0;
    gbuf_power_bank_demand <= '0;
  endtask

  // Wait until every cluster is gated, and report how long that took
  task automatic wait_all_gated(int limit, string name);
    int waited;
    waited = 0;
    while (power_cluster_clk_on != '0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(power_cluster_clk_on == '0, $sformatf(
          "%s: clusters %h still on after %0d cycles", name, power_cluster_clk_on, limit));
  endtask

  // Pulse a cluster's waiting flag and follow its enable
  task automatic waiting_pulse(int cluster);
    int on_cycles;
    port_power_waiting[cluster] <= 1'b1;
    @(posedge clk);
    port_power_waiting[cluster] <= 1'b0;
    @(posedge clk);
    check(power_cluster_clk_on[cluster] == 1'b1, $sformatf("wait: cluster %0d not woken", cluster));
    on_cycles = 0;
    while (power_cluster_clk_on[cluster] && on_cycles < 100) begin
      @(posedge clk);
      on_cycles++;
    end
    check(on_cycles == IDLE_CYCLES, $sformatf(
          "wait: cluster %0d on for %0d idle cycles, expected %0d", cluster, on_cycles, IDLE_CYCLES
          ));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    enable_seen = '0;
    for (int cluster = 0; cluster < NC; cluster++) begin
      gated_edges[cluster]   = 0;
      running_edges[cluster] = 0;
    end
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Idle after reset: clusters gated, banks asleep after the idle count
    $display("[%0d] power: idle after reset", cycle);
    repeat (2) @(posedge clk);
    check(power_cluster_clk_on == '0, "reset: clusters running");
    repeat (IDLE_CYCLES + 2) @(posedge clk);
    check(power_gbuf_sleep_req == '1, $sformatf("reset: sleep requests %b", power_gbuf_sleep_req));

    // Waiting flit wakes one cluster for the hysteresis
    $display("[%0d] power: wake on a waiting flit", cycle);
    for (int trial = 0; trial < 6; trial++) begin
      waiting_pulse($urandom_range(0, NC - 1));
    end

    // Doorbell wakes everything, idle gates it again within the bound
    $display("[%0d] power: doorbell", cycle);
    cmd_power_wake <= 1'b1;
    @(posedge clk);
    cmd_power_wake <= 1'b0;
    @(posedge clk);
    check(power_cluster_clk_on == '1, "doorbell: not every cluster woken");
    check(power_gbuf_sleep_req == '0, "doorbell: a bank still asked to sleep");
    check(power_regs_cluster_on == '1, "doorbell: status disagrees");
    wait_all_gated(IDLE_CYCLES + 2, "doorbell idle");
    repeat (IDLE_CYCLES + 2) @(posedge clk);
    check(power_gbuf_sleep_req == '1, "doorbell: banks awake after idle");

    // Hold and busy keep a cluster running for as long as they last
    $display("[%0d] power: hold and busy", cycle);
    for (int trial = 0; trial < 4; trial++) begin
      int cluster;
      int length;
      bit stayed;
      cluster = $urandom_range(0, NC - 1);
      length  = $urandom_range(20, 120);
      stayed  = 1'b1;
      if (trial % 2 == 0) cmd_power_cluster_hold[cluster] <= 1'b1;
      else cluster_power_busy[cluster] <= 1'b1;
      @(posedge clk);
      repeat (length) begin
        @(posedge clk);
        stayed &= power_cluster_clk_on[cluster];
      end
      cmd_power_cluster_hold[cluster] <= 1'b0;
      cluster_power_busy[cluster] <= 1'b0;
      check(stayed, $sformatf("hold: cluster %0d gated while held", cluster));
      wait_all_gated(IDLE_CYCLES + 3, "hold release");
    end

    // Flush runs every clock
    $display("[%0d] power: flush", cycle);
    cmd_flush <= 1'b1;
    @(posedge clk);
    repeat (FLUSH_CYCLES - 1) begin
      @(posedge clk);
      check(power_cluster_clk_on == '1, "flush: cluster gated during flush");
    end
    cmd_flush <= 1'b0;
    wait_all_gated(IDLE_CYCLES + 3, "flush end");

    // Bank demand and hold wake a bank and keep it awake
    $display("[%0d] power: bank demand and hold", cycle);
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      bit stayed;
      if (bank % 2 == 0) gbuf_power_bank_demand[bank] <= 1'b1;
      else cmd_power_bank_hold[bank] <= 1'b1;
      @(posedge clk);
      stayed = 1'b1;
      repeat (30) begin
        @(posedge clk);
        stayed &= !power_gbuf_sleep_req[bank];
      end
      check(stayed, $sformatf("bank %0d asked to sleep while in use", bank));
      check(power_regs_bank_awake[bank], $sformatf("bank %0d not reported awake", bank));
      gbuf_power_bank_demand[bank] <= 1'b0;
      cmd_power_bank_hold[bank] <= 1'b0;
      repeat (IDLE_CYCLES + 2) @(posedge clk);
      check(power_gbuf_sleep_req[bank], $sformatf("bank %0d awake after idle", bank));
    end

    // Doorbell into a sleeping block, a layer on some clusters with a long memory stall, then the record
    $display("[%0d] power: layer with a memory stall after a doorbell into sleep", cycle);
    for (int trial = 0; trial < 3; trial++) begin
      logic [NC-1:0] used;
      int stray_on;
      int stall_gated;
      int settle;
      int record_wait;
      used = NC'($urandom_range(1, (1 << NC) - 2));
      wait_all_gated(IDLE_CYCLES + 3, "layer start");
      repeat (IDLE_CYCLES + 4) @(posedge clk);
      check(gbuf_power_awake == '0 && power_gbuf_sleep_req == '1, $sformatf(
            "layer %0d: banks %b not asleep before the doorbell", trial, gbuf_power_awake));

      // Ring the doorbell: every cluster and bank wakes
      cmd_power_wake <= 1'b1;
      @(posedge clk);
      cmd_power_wake <= 1'b0;
      @(posedge clk);
      check(power_cluster_clk_on == '1, $sformatf(
            "layer %0d: doorbell woke only %h", trial, power_cluster_clk_on));
      check(power_gbuf_sleep_req == '0, $sformatf("layer %0d: doorbell left a bank asleep", trial));
      repeat (3) @(posedge clk);
      check(gbuf_power_awake == '1, $sformatf(
            "layer %0d: banks %b awake after the doorbell", trial, gbuf_power_awake));

      // Wait out the descriptor round trip, then hold the layer's clusters
      repeat (64) @(posedge clk);
      cmd_power_cluster_hold <= used;
      cmd_power_bank_hold <= GB_BANKS'($urandom_range(1, (1 << GB_BANKS) - 1));
      repeat (2) @(posedge clk);
      check((power_cluster_clk_on & used) == used, $sformatf(
            "layer %0d: held clusters %h not all woken", trial, used));
      stray_on = 0;
      stall_gated = 0;

      // Compute, then a 300-cycle memory stall with no busy cluster and no flit, then compute again
      for (int step = 0; step < 700; step++) begin
        bit stalled;
        stalled = (step >= 200) && (step < 500);
        for (int cluster = 0; cluster < NC; cluster++) begin
          port_power_waiting[cluster] <= used[cluster] && !stalled && ($urandom_range(0, 3) == 0);
          cluster_power_busy[cluster] <= used[cluster] && !stalled && power_cluster_clk_on[cluster];
        end
        @(posedge clk);
        if ((power_cluster_clk_on & ~used) != '0) stray_on++;
        if ((~power_cluster_clk_on & used) != '0) stall_gated++;
      end
      check(stray_on == 0, $sformatf(
            "layer %0d: a cluster outside %h ran in %0d layer cycles", trial, used, stray_on));
      check(stall_gated == 0, $sformatf(
            "layer %0d: a held cluster was gated in %0d cycles of the layer", trial, stall_gated));

      // Drain and retire, then the record's write response arrives
      port_power_waiting <= '0;
      cluster_power_busy <= '0;
      settle = $urandom_range(1, 40);
      repeat (settle) @(posedge clk);
      cmd_power_cluster_hold <= '0;
      cmd_power_bank_hold <= '0;
      repeat ($urandom_range(4, 40)) @(posedge clk);
      record_wait = 0;
      while (power_cluster_clk_on != '0 && record_wait < 200) begin
        @(posedge clk);
        record_wait++;
      end
      check(record_wait <= 64, $sformatf(
            "layer %0d: clusters on %0d cycles after the record response", trial, record_wait));
    end

    // Configuration offers: the layer's clusters wake and take it, left-out clusters stay gated
    $display("[%0d] power: configuration offers with left-out clusters", cycle);
    for (int trial = 0; trial < 6; trial++) begin
      logic [NC-1:0] used;
      logic [NC-1:0] pending;
      int stray_on;
      int waited;
      used = NC'($urandom_range(1, (1 << NC) - 2));
      wait_all_gated(IDLE_CYCLES + 3, "offer start");

      // Hold the offer until each used cluster has seen its clock on for a cycle
      cmd_power_cluster_used  <= used;
      cmd_power_cluster_offer <= '1;
      pending  = used;
      stray_on = 0;
      waited   = 0;
      while (pending != '0 && waited < 10) begin
        @(posedge clk);
        waited++;
        pending &= ~power_cluster_clk_on;
        cmd_power_cluster_offer <= pending | ~used;
        if ((power_cluster_clk_on & ~used) != '0) stray_on++;
      end
      check(pending == '0, $sformatf("offer %0d: clusters %h never woken", trial, pending));

      // The left-out clusters take the offer at once; the layer runs under its hold
      cmd_power_cluster_offer <= '0;
      cmd_power_cluster_hold  <= used;
      repeat ($urandom_range(
          30, 120
      )) begin
        @(posedge clk);
        if ((power_cluster_clk_on & ~used) != '0) stray_on++;
      end
      cmd_power_cluster_hold <= '0;
      repeat (IDLE_CYCLES + 3) begin
        @(posedge clk);
        if ((power_cluster_clk_on & ~used) != '0) stray_on++;
      end
      check(stray_on == 0, $sformatf(
            "offer %0d: a cluster outside %h ran in %0d cycles", trial, used, stray_on));
    end

    // Offer a layer that uses every cluster, so no cluster counts as left out in random traffic
    cmd_power_cluster_used  <= '1;
    cmd_power_cluster_offer <= '1;
    @(posedge clk);
    cmd_power_cluster_offer <= '0;

    // Random traffic: the bound checker watches wake latency and hysteresis
    $display("[%0d] power: random", cycle);
    repeat (3000) begin
      @(posedge clk);
      for (int cluster = 0; cluster < NC; cluster++) begin
        port_power_waiting[cluster] <= ($urandom_range(0, 40) == 0);
        cluster_power_busy[cluster] <= power_cluster_clk_on[cluster] && ($urandom_range(0, 3) == 0);
        cmd_power_cluster_hold[cluster] <= ($urandom_range(0, 200) == 0);
      end
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        gbuf_power_bank_demand[bank] <= ($urandom_range(0, 30) == 0);
        cmd_power_bank_hold[bank] <= ($urandom_range(0, 100) == 0);
      end
      cmd_power_wake <= ($urandom_range(0, 500) == 0);
    end
    idle_inputs();
    wait_all_gated(IDLE_CYCLES + 3, "random end");

    // No gated clock edge while an enable was low
    for (int cluster = 0; cluster < NC; cluster++) begin
      check(gated_edges[cluster] == 0, $sformatf(
            "cluster %0d: %0d edges while gated", cluster, gated_edges[cluster]));
      check(running_edges[cluster] > 0, $sformatf("cluster %0d: never clocked", cluster));
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
