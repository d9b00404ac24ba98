// DMA tests at the AXI4 manager port

// Test: a memory that takes write data ahead of its address, with AWREADY in 10% of cycles
task automatic test_dma_wdata_first();
  cmd_xfer_t x;
  hn_tb_record_expect_t expected[$];
  longint edges[$];
  longint unsigned span_end;
  int in_order;
  int index;
  env.knobs.set_quiet();
  cmd_latency(8, 30, 8, 30);
  env.knobs.aw_ready_percent = 10;
  env.knobs.w_ready_percent = 100;
  env.knobs.w_before_aw = 1'b1;
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;

  // Load 240 words and store them as 80 runs of 24 bytes at a 64-byte stride
  index = env.ring_tail;
  x = cmd_new_xfer(240, 1'b1, 80, 24, 64, 0);
  x.record = 1'b1;
  cmd_put_xfer(x, 1'b1);
  span_end = x.area + 79 * 64 + 24;
  $display("wdata first: 240 words from %h stored as 80 runs of 24 bytes at %h", x.source,
           x.area);
  env.knobs.clear_logs();
  env.doorbell();
  expected.push_back(env.completion(env.next_job, index, 1));
  env.next_job++;
  sys_finish(expected, 60000, "wdata first");
  cmd_check_xfer(x, "wdata first");

  // One two-beat burst per run, in address order
  in_order = 0;
  foreach (env.knobs.write_log[i]) begin
    hn_tb_bus_event event_item;
    event_item = env.knobs.write_log[i];
    if (!event_item.overlaps(x.area, span_end)) continue;
    if (event_item.address == x.area + 64 * in_order && event_item.len == 1) in_order++;
    else in_order = -1000;
  end
  env.check(in_order == 80, $sformatf(
            "wdata first: 80 two-beat write bursts in address order (%0d counted in order)",
            in_order));
  $display("wdata first: %0d write beats taken ahead of their address", env.knobs.early_write_beats);
  env.check(env.knobs.early_write_beats > 0, "wdata first: write data taken before its address");
  env.check_bus("wdata first");
  env.check_flits("wdata first");

  // A layer under the same memory
  sys_clean_job("dma_wdata_first_clean");
  env.knobs.set_quiet();
  check_axil("dma wdata first");
endtask
