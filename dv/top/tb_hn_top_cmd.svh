// Command processor tests: descriptor fetch order, wake, drain and fault timing

localparam int CMD_QUARTER_BYTES = DESC_BYTES / 4;

// Directed 1x1 layer on the top-left rows x cols clusters, 16 output channels per cluster
function automatic hn_tb_conv_case cmd_case(string name, int rows, int cols);
  hn_tb_conv_case layer_case;
  layer_case = new(name);
  layer_case.set_directed(MESH_DIM);
  layer_case.mesh_rows = rows < MESH_DIM ? rows : MESH_DIM;
  layer_case.mesh_cols = cols < MESH_DIM ? cols : MESH_DIM;
  layer_case.block_rows = 2;
  layer_case.height = 2 * layer_case.mesh_rows;
  layer_case.width = 4;
  layer_case.passes = 1;
  layer_case.out_channels = 16 * layer_case.mesh_cols;
  env.check(layer_case.illegal() == "", $sformatf(
            "%s: mapping legal: '%s'", name, layer_case.illegal()));
  layer_case.fill(env.rng);
  return layer_case;
endfunction

// Weight-heavy layer: one pixel per mesh row, every cluster, several output passes
function automatic hn_tb_conv_case cmd_weight_case(string name, int passes);
  hn_tb_conv_case layer_case;
  layer_case = new(name);
  layer_case.set_directed(MESH_DIM);
  layer_case.block_rows = 1;
  layer_case.height = MESH_DIM;
  layer_case.width = 1;
  layer_case.passes = passes;
  layer_case.out_channels = passes * MESH_DIM * 16;
  env.check(layer_case.illegal() == "", $sformatf(
            "%s: mapping legal: '%s'", name, layer_case.illegal()));
  layer_case.fill(env.rng);
  return layer_case;
endfunction

function automatic longint unsigned cmd_desc_address(int index);
  return env.ring_base + longint'(index % env.ring_size) * DESC_BYTES;
endfunction

// Give each quarter of every ring slot its own first-beat latency, so the four fetch bursts of
// a descriptor return in the order of rising latency
function automatic void cmd_slow_quarters(int latency[4]);
  env.knobs.clear_slow();
  for (int i = 0; i < env.ring_size; i++) begin
    for (int q = 0; q < 4; q++) begin
      longint unsigned low;
      low = cmd_desc_address(i) + q * CMD_QUARTER_BYTES;
      env.knobs.add_slow(1'b0, low, low + CMD_QUARTER_BYTES, latency[q]);
    end
  end
endfunction

// Hold each quarter of every ring slot until the quarter before it in the order has returned
function automatic void cmd_order_quarters(int order[4]);
  env.knobs.clear_order();
  for (int i = 0; i < env.ring_size; i++) begin
    for (int k = 1; k < 4; k++) begin
      env.knobs.add_order(cmd_desc_address(i) + order[k] * CMD_QUARTER_BYTES,
                          cmd_desc_address(i) + order[k-1] * CMD_QUARTER_BYTES);
    end
  end
endfunction

// Check that each quarter of a fetched descriptor landed before the next quarter of the order
// sent its first beat
function automatic void cmd_check_order(int index, int order[4], string what);
  longint unsigned base;
  base = cmd_desc_address(index);
  for (int k = 0; k < 3; k++) begin
    longint done_edge;
    longint next_edge;
    longint unsigned low;
    low = base + order[k] * CMD_QUARTER_BYTES;
    done_edge = env.knobs.first_edge(3, low, low + CMD_QUARTER_BYTES);
    low = base + order[k+1] * CMD_QUARTER_BYTES;
    next_edge = env.knobs.first_edge(4, low, low + CMD_QUARTER_BYTES);
    env.check(done_edge >= 0 && next_edge > done_edge, $sformatf(
              "%s: descriptor %0d bytes %h landed at %0d, before bytes %h started at %0d",
              what,
              index,
              order[k] * CMD_QUARTER_BYTES,
              done_edge,
              order[k+1] * CMD_QUARTER_BYTES,
              next_edge
              ));
  end
endfunction

// Confirm with the testbench's rule model that a descriptor breaks exactly one field
function automatic void cmd_expect_broken(ref bit [7:0] d[], input int field, input string what);
  hn_tb_legality legality;
  bit [31:0] fields;
  legality = new();
  legality.mesh_dim = MESH_DIM;
  fields = legality.broken(d);
  env.check(fields == (32'h1 << field), $sformatf(
            "%s: the rule model finds fields %b, expected only %0d", what, fields, field));
endfunction

// Drop feeder program 1, so that router (1, 0) selects a west input that has no program
function automatic void cmd_break_route(hn_tb_conv_case layer_case, ref bit [7:0] d[]);
  hn_tb_put(d, DESC_OFF_FEEDERS + DESC_FEEDER_BYTES, 1024'(0), DESC_FEEDER_BYTES);
endfunction

// Move feeder program 0 so its last read lands one word past the input region
function automatic void cmd_break_feeder(hn_tb_conv_case layer_case, ref bit [7:0] d[]);
  hn_feeder_prog_t feeder;
  hn_tb_legality legality;
  longint words;
  legality = new();
  legality.parse(d);
  words = legality.region_words(layer_case.input_region);
  feeder = hn_feeder_prog_t'(sys_get(d, DESC_OFF_FEEDERS, DESC_FEEDER_BYTES));
  feeder.base = 16'(words - layer_case.height * layer_case.width * layer_case.in_groups + 1);
  hn_tb_put(d, DESC_OFF_FEEDERS, 1024'(feeder), DESC_FEEDER_BYTES);
endfunction

// Place a case and append its descriptor with one rule broken
task automatic cmd_put_illegal(hn_tb_conv_case layer_case, int field, string what);
  bit [7:0] d[];
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  layer_case.build_descriptor(d);
  if (field == FIELD_ROUTE) cmd_break_route(layer_case, d);
  else cmd_break_feeder(layer_case, d);
  cmd_expect_broken(d, field, what);
  env.put_descriptor(d);
endtask

// Legal layers whose feeder, cluster and region sets change from one descriptor to the next
task automatic cmd_order_legal(int order[4], string what);
  hn_tb_conv_case cases[$];
  hn_tb_record_expect_t expected[$];
  int shapes[4][2] = '{'{4, 2}, '{1, 4}, '{3, 1}, '{2, 3}};
  int first_index;
  first_index = env.ring_tail;
  foreach (shapes[i]) begin
    hn_tb_conv_case layer_case;
    layer_case = cmd_case($sformatf("cmd_order%0d_legal%0d", env.next_job, i), shapes[i][0],
                          shapes[i][1]);
    layer_case.record = i < 3;
    cases.push_back(layer_case);
    env.prepare(layer_case, 0, 1'b0);
    layer_case.predict_flits(env.flits);
    $display("%s: %s", what, layer_case.describe());
    if (i < 3) expected.push_back(env.completion(env.next_job, first_index + i, i + 1));
  end
  expected.push_back(env.completion(env.next_job, first_index + 3, 4));
  env.next_job++;
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  sys_finish(expected, 60000, $sformatf("%s legal", what));
  foreach (cases[i]) begin
    env.check_output(cases[i]);
    cmd_check_order(first_index + i, order, what);
  end
  env.check_flits($sformatf("%s legal", what));
  env.check_bus($sformatf("%s legal", what));
  env.check_counters($sformatf("%s legal", what));
endtask

// A legal layer followed by a refused one that the legal layer's fields would let pass
task automatic cmd_order_refused(int order[4], int field, string what);
  hn_tb_conv_case legal;
  hn_tb_conv_case refused;
  hn_tb_record_expect_t expected[$];
  int index;
  index = env.ring_tail;
  if (field == FIELD_ROUTE) begin
    legal   = cmd_case($sformatf("cmd_order%0d_before", env.next_job), 2, 2);
    refused = cmd_case($sformatf("cmd_order%0d_route", env.next_job), 2, 2);
  end else begin
    legal   = cmd_case($sformatf("cmd_order%0d_before", env.next_job), 4, 4);
    refused = cmd_case($sformatf("cmd_order%0d_feeder", env.next_job), 1, 1);
  end
  legal.record = 1'b1;
  env.prepare(legal, 0, 1'b0);
  legal.predict_flits(env.flits);
  cmd_put_illegal(refused, field, what);
  $display("%s: %s", what, legal.describe());
  $display("%s: %s, field %0d broken", what, refused.describe(), field);
  expected.push_back(env.completion(env.next_job, index, 1));
  expected.push_back(env.fault_exact(env.next_job, index + 1, FAULT_ILLEGAL_DESC, 64'(field), 1));
  env.next_job++;
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  sys_finish(expected, 60000, what);
  env.check_output(legal);
  cmd_check_order(index, order, what);
  cmd_check_order(index + 1, order, what);
  env.check_flits(what);
  env.check_bus(what);
  env.check_counters(what);
  env.sample_fault(int'(FAULT_ILLEGAL_DESC));
endtask

// Test: descriptor fetch bursts that return route tables before feeder programs, and reversed
task automatic test_cmd_desc_order();
  int route_first[4] = '{0, 1, 3, 2};
  int reversed[4] = '{3, 2, 1, 0};
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;

  // Route tables land ahead of the feeder programs
  cmd_order_quarters(route_first);
  cmd_order_legal(route_first, "routes first");
  cmd_order_refused(route_first, FIELD_ROUTE, "routes first, west input without a feeder");
  cmd_order_refused(route_first, FIELD_FEEDER, "routes first, feeder past its region");
  sys_clean_job("cmd_clean_routes_first");

  // Every quarter in reverse
  cmd_order_quarters(reversed);
  cmd_order_legal(reversed, "reversed");
  cmd_order_refused(reversed, FIELD_ROUTE, "reversed, west input without a feeder");
  cmd_order_refused(reversed, FIELD_FEEDER, "reversed, feeder past its region");
  sys_clean_job("cmd_clean_reversed");
  env.check(env.knobs.order_timeouts == 0, $sformatf(
            "desc order: every held quarter was released by its predecessor (%0d released by the wait limit)",
            env.knobs.order_timeouts));
  env.knobs.clear_order();
  check_axil("cmd desc order");
endtask

// Refuse a descriptor that names clusters and banks, then check the idle rule after its record
task automatic cmd_refused_idle(int route_latency, string what);
  hn_tb_conv_case refused;
  hn_tb_record_expect_t expected[$];
  bit [31:0] power;
  bit reached;
  longint doorbell_edge;
  longint record_edge;
  longint bound;
  int latency[4];
  int index;
  env.wait_power_down(4000, $sformatf("%s: before the doorbell", what), reached);
  latency = '{40, 40, 40, route_latency};
  cmd_slow_quarters(latency);
  index = env.ring_tail;
  refused = cmd_case($sformatf("cmd_%0d_refused", route_latency), 2, 2);
  cmd_put_illegal(refused, FIELD_ROUTE, what);
  $display("%s: %s, route table after %0d cycles", what, refused.describe(), route_latency);
  env.flits.enabled = 1'b0;
  env.knobs.clear_logs();
  hn_tb_globals::clear_power_log(hn_tb_edge());
  env.mark_counters();
  env.doorbell();
  doorbell_edge = env.axil.write_accept_edge;
  env.wait_records(1, 40000, reached);
  env.check(reached, $sformatf("%s: fault record written", what));
  record_edge = env.knobs.last_edge(2, env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);
  repeat (600) @(posedge clk);

  // The flush ends before the record is written, so no condition holds 16 cycles after its
  // response, and every enable must be low from the 17th cycle on
  bound = record_edge + 17;
  for (int i = 0; i < MESH_DIM * MESH_DIM; i++) begin
    int cluster;
    longint last_fall;
    cluster = (i / MESH_DIM) * 4 + i % MESH_DIM;
    last_fall = hn_tb_globals::clock_fall[cluster].size() > 0 ?
        hn_tb_globals::clock_fall[cluster][$] - doorbell_edge : -1;
    env.check(record_edge > 0 && !hn_tb_globals::clock_on_within(cluster, bound, hn_tb_edge()),
              $sformatf(
              "%s: cluster %0d clock enable low from 17 cycles after the record response (%0d rises, last fall %0d cycles after the doorbell, record at %0d)",
              what,
              cluster,
              hn_tb_globals::clock_rise[cluster].size(),
              last_fall,
              record_edge - doorbell_edge
              ));
  end
  env.check(hn_tb_globals::last_bank_awake_edge < bound && hn_tb_globals::bank_awake == 0,
            $sformatf(
            "%s: every bank asleep from 17 cycles after the record response (last awake %0d cycles after it)",
            what,
            hn_tb_globals::last_bank_awake_edge - record_edge
            ));
  env.axil.read_ok(REG_POWER_STATUS, power);
  env.check(power[23:0] == 0, $sformatf("%s: POWER_STATUS %h after the refusal", what, power));
  expected.push_back(env.fault_exact(
                     env.next_job, index, FAULT_ILLEGAL_DESC, 64'(FIELD_ROUTE), 0));
  env.next_job++;
  sys_finish(expected, 40000, what);
  sys_close_unpredicted(what);
  env.knobs.clear_slow();
  env.sample_fault(int'(FAULT_ILLEGAL_DESC));
endtask

// Test: a refused descriptor after an idle doorbell leaves its clusters and banks to the idle rule
task automatic test_cmd_refused_wake();
  hn_tb_conv_case cases[$];
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;

  // Route table late, after the doorbell wake has lapsed, then early
  cmd_refused_idle(240, "refused late");
  cases.push_back(cmd_case("cmd_after_late", 2, 2));
  env.run_job(cases, 60000, "after late refusal");
  cases.delete();
  cmd_refused_idle(40, "refused early");
  cases.push_back(cmd_case("cmd_after_early", 2, 2));
  env.run_job(cases, 60000, "after early refusal");
  check_axil("cmd refused wake");
endtask

// Test: a queued layer that includes clusters the running layers leave out does not wake them
// before its own validation
task automatic test_cmd_unused_wake();
  hn_tb_conv_case cases[$];
  hn_tb_record_expect_t expected[$];
  bit [MAX_CLUSTERS-1:0] running;
  bit [MAX_CLUSTERS-1:0] queued;
  bit reached;
  bit seen;
  longint doorbell_edge;
  longint feed_edge;
  longint record_edge;
  longint fetch_edge;
  longint start_feeds;
  int first_index;
  int waited;
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  running = '0;
  queued  = '0;
  for (int r = 0; r < 2; r++) for (int c = 0; c < 2; c++) running[r*4+c] = 1'b1;
  for (int c = 0; c < MESH_DIM; c++) queued[c] = 1'b1;

  // Three layers on four clusters fill both cluster slots, so the fourth layer, on mesh row 0,
  // is validated only after the first layer has drained at cluster 0
  for (int i = 0; i < 3; i++) cases.push_back(sys_corner_case($sformatf("cmd_running%0d", i), 2, 2));
  cases.push_back(cmd_case("cmd_queued", 1, MESH_DIM));
  env.wait_power_down(4000, "unused wake: before the doorbell", reached);
  first_index = env.ring_tail;
  foreach (cases[i]) begin
    env.prepare(cases[i], 0, 1'b0);
    cases[i].predict_flits(env.flits);
    $display("unused wake: %s", cases[i].describe());
  end
  env.knobs.clear_logs();
  env.mark_counters();
  start_feeds = hn_tb_globals::probe_transfers("feeder_done");
  env.doorbell();
  doorbell_edge = env.axil.write_accept_edge;
  hn_tb_globals::start_gate_watch(~running, doorbell_edge);

  // Watch the clusters outside the running layers until the feeders finish the first layer
  waited = 0;
  while (hn_tb_globals::probe_transfers("feeder_done") == start_feeds && waited < 60000) begin
    @(posedge clk);
    waited++;
  end
  feed_edge = hn_tb_edge();
  hn_tb_globals::gate_watch = 1'b0;
  fetch_edge = env.knobs.last_edge(
      3, cmd_desc_address(first_index + 3), cmd_desc_address(first_index + 3) + DESC_BYTES);
  $display("unused wake: queued descriptor landed %0d cycles after the doorbell, first layer fed at %0d",
           fetch_edge - doorbell_edge, feed_edge - doorbell_edge);
  env.check(waited < 60000 && fetch_edge > 0 && fetch_edge < feed_edge, $sformatf(
            "unused wake: the queued descriptor landed before the first layer was fed (%0d, %0d)",
            fetch_edge - doorbell_edge,
            feed_edge - doorbell_edge
            ));
  for (int r = 0; r < MESH_DIM; r++) begin
    for (int c = 0; c < MESH_DIM; c++) begin
      int i;
      longint arm;
      i = r * 4 + c;
      if (running[i]) continue;
      arm = hn_tb_globals::gate_armed[i] ? hn_tb_globals::gate_arm_edge[i] - doorbell_edge : -1;
      env.check(
          arm >= 0 && arm <= 20 && hn_tb_globals::gate_violations[i] == 0, $sformatf(
          "unused wake: cluster %0d%s gated %0d cycles after the doorbell and held until the first layer was fed (%0d cycles high, first %0d)",
          i,
          queued[i] ? " (queued layer)" : "",
          arm,
          hn_tb_globals::gate_violations[i],
          hn_tb_globals::gate_first_violation[i] < 0 ? -1 :
              hn_tb_globals::gate_first_violation[i] - doorbell_edge
          ));
    end
  end

  // Clusters of no layer stay gated to the interrupt
  hn_tb_globals::start_gate_watch(~(running | queued), feed_edge);
  env.wait_irq(100000, seen);
  hn_tb_globals::gate_watch = 1'b0;
  env.check(seen, "unused wake: interrupt");
  record_edge = env.knobs.last_edge(2, env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);
  for (int i = 0; i < MAX_CLUSTERS; i++) begin
    if (i / 4 >= MESH_DIM || i % 4 >= MESH_DIM) continue;
    if (running[i] || queued[i]) begin
      env.check(hn_tb_globals::clock_on_within(i, doorbell_edge, record_edge), $sformatf(
                "unused wake: used cluster %0d clocked during the job", i));
    end else begin
      env.check(hn_tb_globals::gate_violations[i] == 0, $sformatf(
                "unused wake: cluster %0d of no layer gated to the interrupt (%0d cycles high)",
                i,
                hn_tb_globals::gate_violations[i]
                ));
    end
  end
  expected.push_back(env.completion(env.next_job, first_index + 3, 4));
  env.next_job++;
  env.check_records(expected, "unused wake");
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, "unused wake");
  foreach (cases[i]) env.check_output(cases[i]);
  env.check_flits("unused wake");
  env.check_bus("unused wake");
  env.check_idle("unused wake");
  env.check_counters("unused wake");
  check_axil("cmd unused wake");
endtask

// Ring the next job's doorbell while the last layer of a job drains, at its feeders' end or at
// its store's first write
task automatic cmd_drain_doorbell(bit at_store, string tag, string what);
  hn_tb_conv_case first[$];
  hn_tb_conv_case second[$];
  hn_tb_record_expect_t expected[$];
  hn_tb_conv_case last;
  longint start_feeds;
  longint doorbell_edge;
  longint store_end;
  longint load_start;
  int first_index;
  int second_index;
  int waited;
  bit fired;
  first.push_back(sys_corner_case($sformatf("cmd_%s_a", tag), 2, 2));
  first.push_back(cmd_case($sformatf("cmd_%s_b", tag), MESH_DIM, MESH_DIM));
  second.push_back(cmd_case($sformatf("cmd_%s_c", tag), 2, 2));
  second.push_back(sys_small_case($sformatf("cmd_%s_d", tag), 150));
  last = first[1];
  first_index = env.ring_tail;
  foreach (first[i]) begin
    env.prepare(first[i], 0, 1'b0);
    first[i].predict_flits(env.flits);
    $display("%s: first job %s", what, first[i].describe());
  end
  env.knobs.add_slow(1'b1, last.output_address, sys_output_end(last), 300);
  env.knobs.clear_logs();
  env.mark_counters();
  start_feeds = hn_tb_globals::probe_transfers("feeder_done");
  env.doorbell();

  // The second job's descriptors go in while the first job runs
  second_index = env.ring_tail;
  foreach (second[i]) begin
    env.prepare(second[i], 0, 1'b0);
    second[i].predict_flits(env.flits);
    $display("%s: second job %s", what, second[i].describe());
  end
  fired  = 1'b0;
  waited = 0;
  while (!fired && waited < 60000) begin
    @(posedge clk);
    waited++;
    if (at_store) fired = env.knobs.event_count(1, last.output_address, sys_output_end(last)) > 0;
    else fired = hn_tb_globals::probe_transfers("feeder_done") - start_feeds >= 2;
  end
  env.check(fired, $sformatf("%s: trigger seen", what));
  env.doorbell();
  doorbell_edge = env.axil.write_accept_edge;
  expected.push_back(env.completion(env.next_job, second_index - 1, 2));
  expected.push_back(env.completion(env.next_job + 1, env.ring_tail - 1, 2));
  env.next_job += 2;
  sys_finish(expected, 100000, what);

  // The doorbell met the draining layer, and the second job loaded only after the first retired
  store_end  = env.knobs.last_edge(2, last.output_address, sys_output_end(last));
  load_start = env.knobs.first_edge(0, second[0].input_address, sys_input_end(second[0]));
  $display("%s: doorbell at %0d, last store response at %0d, second job's first load at %0d",
           what, doorbell_edge, store_end, load_start);
  env.check(store_end > doorbell_edge, $sformatf(
            "%s: the doorbell arrived %0d cycles before the last store response", what,
            store_end - doorbell_edge));
  env.check(load_start > store_end, $sformatf(
            "%s: the second job's first load left %0d cycles after the first job's last store response",
            what,
            load_start - store_end
            ));
  foreach (first[i]) env.check_output(first[i]);
  foreach (second[i]) env.check_output(second[i]);
  env.check_flits(what);
  env.check_bus(what);
  env.check_counters(what);
  env.knobs.clear_slow();
endtask

// Test: a doorbell for a new job while the previous job's last layer drains
task automatic test_cmd_drain_doorbell();
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  cmd_drain_doorbell(1'b0, "drain", "doorbell at the feeders' end");
  cmd_drain_doorbell(1'b1, "store", "doorbell at the store");
  env.knobs.set_stress(60);
  cmd_drain_doorbell(1'b1, "stress", "doorbell at the store under backpressure");
  check_axil("cmd drain doorbell");
endtask

// An older storing layer and a younger small layer in one job, placed apart in the buffer
task automatic cmd_pair(string tag, string what, output hn_tb_conv_case older,
                        output hn_tb_conv_case younger, output int index);
  older = new($sformatf("cmd_%s_older", tag));
  older.set_directed(MESH_DIM);
  older.record = 1'b1;
  older.fill(env.rng);
  younger = sys_small_case($sformatf("cmd_%s_younger", tag), 150);
  index = env.ring_tail;
  env.flits.enabled = 1'b0;
  env.prepare(older, 0, 1'b1);
  env.prepare_place(younger, 1024, 1'b1);
  env.prepare_finish(younger);
  env.knobs.add_slow(1'b1, older.output_address, sys_output_end(older), 300);
  $display("%s: older %s", what, older.describe());
  $display("%s: younger %s", what, younger.describe());
endtask

// SLVERR on the younger layer's weights or input, returned once the older store has begun
task automatic cmd_younger_error(bit on_weights, string tag, string what);
  hn_tb_conv_case older;
  hn_tb_conv_case younger;
  hn_tb_record_expect_t expected[$];
  hn_tb_error_rule rule;
  longint store_end;
  longint unsigned low;
  longint unsigned high;
  int index;
  cmd_pair(tag, what, older, younger, index);
  low  = on_weights ? younger.weight_address : younger.input_address & ~64'(15);
  high = on_weights ? younger.weight_address + younger.weight_stream.size() :
      sys_input_end(younger);
  rule = env.knobs.add_rule(1'b0, low, high, 0, AXI_RESP_SLVERR);
  env.knobs.error_release_armed = 1'b1;
  env.knobs.error_release_low = older.output_address;
  env.knobs.error_release_high = sys_output_end(older);
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  env.wait_records(2, 150000, sys_reached);
  store_end = env.knobs.last_edge(2, older.output_address, sys_output_end(older));
  $display("%s: error returned at %0d, older store's last write response at %0d", what,
           env.knobs.error_return_cycle.size() > 0 ? env.knobs.error_return_cycle[0] : -1,
           store_end);
  env.check(env.knobs.error_return_cycle.size() == 1 && env.knobs.error_return_cycle[0] < store_end,
            $sformatf("%s: the error returned while the older store was outstanding", what));
  expected.push_back(env.completion(env.next_job, index, 1));
  expected.push_back(env.fault_exact(
                     env.next_job,
                     index + 1,
                     FAULT_READ_SLVERR,
                     rule.hit_address.size() > 0 ? rule.hit_address[0] : 0,
                     1
                     ));
  env.next_job++;
  sys_finish(expected, 150000, what);
  env.check_output(older);
  sys_close_unpredicted(what);
  env.knobs.clear_slow();
  sys_clean_job($sformatf("cmd_clean_%s", tag));
endtask

// Test: read errors on a younger descriptor while an older one's store is outstanding
task automatic test_cmd_younger_fault();
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  cmd_younger_error(1'b1, "weights", "younger weights");
  cmd_younger_error(1'b0, "input", "younger input");
  check_axil("cmd younger fault");
endtask

// Test: an abort while an older descriptor's store is outstanding, and once it has retired
task automatic test_cmd_younger_abort();
  hn_tb_conv_case older;
  hn_tb_conv_case younger;
  hn_tb_record_expect_t expected[$];
  longint abort_edge;
  longint store_end;
  int index;
  int waited;
  bit fired;
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;

  // Abort at the older store's first write, which makes the older descriptor the oldest
  // unretired one of the oldest job
  cmd_pair("abort_store", "abort at store", older, younger, index);
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  fired  = 1'b0;
  waited = 0;
  while (!fired && waited < 60000) begin
    @(posedge clk);
    waited++;
    fired = env.knobs.event_count(1, older.output_address, sys_output_end(older)) > 0;
  end
  env.check(fired, "abort at store: older store started");
  env.axil.write_ok(REG_ABORT, 32'h1);
  abort_edge = env.axil.write_accept_edge;
  expected.push_back(env.fault_exact(env.next_job, index, FAULT_ABORT, 0, 0));
  env.next_job++;
  sys_finish(expected, 100000, "abort at store");
  expected.delete();
  store_end = env.knobs.last_edge(2, older.output_address, sys_output_end(older));
  env.check(store_end > abort_edge, $sformatf(
            "abort at store: the abort came %0d cycles before the store's last write response",
            store_end - abort_edge));
  sys_close_unpredicted("abort at store");
  env.knobs.clear_slow();
  env.sample_fault(int'(FAULT_ABORT));
  sys_clean_job("cmd_clean_abort_store");

  // Abort after the older record, while the younger input load is held in memory
  cmd_pair("abort_retire", "abort after retire", older, younger, index);
  env.knobs.add_slow(1'b0, younger.input_address & ~64'(15), sys_input_end(younger), 3000);
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  env.wait_records(1, 60000, fired);
  env.check(fired, "abort after retire: older record written");
  env.axil.write_ok(REG_ABORT, 32'h1);
  abort_edge = env.axil.write_accept_edge;
  env.check(env.knobs.event_count(3, younger.input_address & ~64'(15), sys_input_end(younger)) == 0,
            "abort after retire: the younger input load had not landed at the abort");
  expected.push_back(env.completion(env.next_job, index, 1));
  expected.push_back(env.fault_exact(env.next_job, index + 1, FAULT_ABORT, 0, 1));
  env.next_job++;
  sys_finish(expected, 100000, "abort after retire");
  env.check_output(older);
  sys_close_unpredicted("abort after retire");
  env.knobs.clear_slow();
  env.sample_fault(int'(FAULT_ABORT));
  sys_clean_job("cmd_clean_abort_retire");
  check_axil("cmd younger abort");
endtask

// Sum of the stalled cycles of the probes whose path holds a name
function automatic longint cmd_probe_stalls(string part);
  longint total;
  total = 0;
  foreach (hn_tb_globals::probes[i]) begin
    string path;
    path = hn_tb_globals::probes[i].name;
    for (int k = 0; k + part.len() <= path.len(); k++) begin
      if (path.substr(k, k + part.len() - 1) == part) begin
        foreach (hn_tb_globals::probes[i].stalls[j]) total += hn_tb_globals::probes[i].stalls[j];
        break;
      end
    end
  end
  return total;
endfunction

// Test: weight-heavy layers, two more than the descriptors in flight, under slow memory
task automatic test_cmd_weight_backlog();
  hn_tb_conv_case cases[$];
  hn_tb_record_expect_t expected[$];
  longint reserve_stalls;
  longint weight_first;
  longint weight_last;
  int first_index;
  int passed_reads;
  int count;
  count = DESC_IN_FLIGHT + 2;
  env.configure(16, 16);
  env.knobs.log_enable = 1'b1;
  env.knobs.set_stress(200);
  env.knobs.read_latency_min = 100;
  first_index = env.ring_tail;
  for (int i = 0; i < count; i++) begin
    hn_tb_conv_case layer_case;
    layer_case = cmd_weight_case($sformatf("cmd_weights%0d", i), i % 2 == 0 ? 4 : 3);
    layer_case.record = i < count - 1;
    cases.push_back(layer_case);
    env.prepare(layer_case, 0, 1'b0);
    layer_case.predict_flits(env.flits);
    $display("weight backlog: %s, %0d weight bytes", layer_case.describe(),
             layer_case.weight_stream.size());
    if (i < count - 1) expected.push_back(env.completion(env.next_job, first_index + i, i + 1));
  end
  expected.push_back(env.completion(env.next_job, first_index + count - 1, count));
  env.next_job++;
  env.knobs.clear_logs();
  reserve_stalls = cmd_probe_stalls("u_tb_probe_reserve");
  env.mark_counters();
  env.doorbell();
  sys_finish(expected, 300000, "weight backlog");
  reserve_stalls = cmd_probe_stalls("u_tb_probe_reserve") - reserve_stalls;

  // Reads of younger descriptors passed the first layer's waiting weight read
  weight_first = env.knobs.first_edge(0, cases[0].weight_address,
                                      cases[0].weight_address + cases[0].weight_stream.size());
  weight_last = env.knobs.last_edge(0, cases[0].weight_address,
                                    cases[0].weight_address + cases[0].weight_stream.size());
  passed_reads = 0;
  for (int i = 1; i < cases.size(); i++) begin
    longint edges[$];
    env.knobs.event_edges(0, cases[i].input_address, sys_input_end(cases[i]), edges);
    foreach (edges[e]) if (edges[e] > weight_first && edges[e] < weight_last) passed_reads++;
    env.knobs.event_edges(0, cmd_desc_address(first_index + i),
                          cmd_desc_address(first_index + i) + DESC_BYTES, edges);
    foreach (edges[e]) if (edges[e] > weight_first && edges[e] < weight_last) passed_reads++;
  end
  $display(
      "weight backlog: first weight stream read from %0d to %0d, %0d younger reads issued between, %0d weight reservation stall cycles, %0d reads outstanding at most",
      weight_first, weight_last, passed_reads, reserve_stalls, env.knobs.max_reads_outstanding);
  env.check(passed_reads > 0 && reserve_stalls > 0, $sformatf(
            "weight backlog: weight reads waited for ring space while younger reads passed (%0d reads, %0d stall cycles)",
            passed_reads,
            reserve_stalls
            ));
  foreach (cases[i]) env.check_output(cases[i]);
  env.check_flits("weight backlog");
  env.check_bus("weight backlog");
  env.check_counters("weight backlog");
  check_axil("cmd weight backlog");
endtask

// Transfer-only descriptor: a contiguous load into a region, and a store of the region's first
// words as runs of run_bytes at a stride
typedef struct {
  longint unsigned source;
  longint unsigned area;
  int words;
  hn_region_t region;
  bit load;
  bit store;
  bit record;
  bit sem_signal;
  longint unsigned sem_address;
  bit [31:0] sem_value;
  int runs;
  int run_bytes;
  int stride;
} cmd_xfer_t;

localparam int CMD_XFER_FIRST_ROW = 1024;
localparam bit [7:0] CMD_AREA_FILL = 8'hEE;
localparam bit [7:0] CMD_SEM_FILL = 8'h5A;

int cmd_xfer_row = CMD_XFER_FIRST_ROW;
longint unsigned cmd_sem_page;
int cmd_sem_count;

// Take memory for a buffer of bytes on a page of its own
function automatic longint unsigned cmd_alloc(int bytes);
  longint unsigned address;
  address = (env.arena + 4095) & ~64'(4095);
  env.arena = address + bytes + 4096;
  return address;
endfunction

// Region over all eight banks in the rows above the layers' regions
function automatic hn_region_t cmd_xfer_region(int words);
  hn_region_t region;
  int rows;
  rows = (words + 7) / 8;
  if (cmd_xfer_row + rows > GB_ROWS) cmd_xfer_row = CMD_XFER_FIRST_ROW;
  region = '0;
  region.bank_log2 = 2'd3;
  region.base_row = GB_ROW_W'(cmd_xfer_row);
  region.row_count = 12'(rows);
  cmd_xfer_row += rows;
  return region;
endfunction

// Store area of a transfer, filled so that stray and missing bytes show
function automatic void cmd_place_area(inout cmd_xfer_t x, input int offset);
  int span;
  span = (x.runs - 1) * x.stride + x.run_bytes;
  x.area = cmd_alloc(span + 64) + offset;
  env.memory.poison(x.area - 32, span + 64, CMD_AREA_FILL);
  env.knobs.add_window(x.area, x.area + span);
endfunction

// Load of random words, stored back contiguously or as runs at a stride
function automatic cmd_xfer_t cmd_new_xfer(int words, bit store, int runs, int run_bytes,
                                          int stride, int offset);
  cmd_xfer_t x;
  x.words = words;
  x.load = 1'b1;
  x.store = store;
  x.record = 1'b0;
  x.sem_signal = 1'b0;
  x.sem_address = 0;
  x.sem_value = 0;
  x.runs = store ? runs : 0;
  x.run_bytes = run_bytes;
  x.stride = stride;
  x.region = cmd_xfer_region(words);
  x.source = cmd_alloc(words * 8) + 8 * env.rng.range(0, 63);
  for (int i = 0; i < words * 8; i++) env.memory.write8(x.source + i, 8'(env.rng.next32()));
  x.area = 0;
  if (store) cmd_place_area(x, offset);
  return x;
endfunction

// Give a descriptor a semaphore signal to a word of its own
function automatic void cmd_add_signal(output bit sem_signal, output longint unsigned address,
                                       output bit [31:0] value);
  if (cmd_sem_page == 0 || cmd_sem_count == 64) begin
    cmd_sem_page  = cmd_alloc(4096);
    cmd_sem_count = 0;
    env.memory.poison(cmd_sem_page, 4096, CMD_SEM_FILL);
  end
  sem_signal = 1'b1;
  address = cmd_sem_page + 64 * cmd_sem_count + 4 * env.rng.range(0, 15);
  value = env.rng.next32();
  cmd_sem_count++;
  env.knobs.add_window(address, address + 4);
endfunction

function automatic void cmd_xfer_descriptor(cmd_xfer_t x, ref bit [7:0] d[]);
  hn_desc_flags_t flags;
  hn_xfer_t xfer;
  d = new[DESC_BYTES];
  foreach (d[i]) d[i] = 8'h00;
  flags = '0;
  flags.magic = DESC_MAGIC;
  flags.load_input = x.load;
  flags.store = x.store;
  flags.record = x.record;
  flags.sem_signal = x.sem_signal;
  hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
  if (x.load) begin
    xfer = '0;
    xfer.address = x.source;
    xfer.region = x.region;
    xfer.run_bytes = 16'(x.words * 8);
    xfer.count1 = 1;
    xfer.count2 = 1;
    xfer.count3 = 1;
    hn_tb_put(d, DESC_OFF_XFER_INPUT, 1024'(xfer), DESC_XFER_BYTES);
  end
  if (x.store) begin
    xfer = '0;
    xfer.address = x.area;
    xfer.region = x.region;
    xfer.run_bytes = 16'(x.run_bytes);
    xfer.count1 = 16'(x.runs);
    xfer.stride1 = 32'(x.stride);
    xfer.count2 = 1;
    xfer.count3 = 1;
    hn_tb_put(d, DESC_OFF_XFER_STORE, 1024'(xfer), DESC_XFER_BYTES);
  end
  if (x.sem_signal) begin
    hn_tb_put(d, DESC_OFF_SEM_SIGNAL_VALUE, 1024'(x.sem_value), 4);
    hn_tb_put(d, DESC_OFF_SEM_SIGNAL_ADDR, 1024'(x.sem_address), 8);
  end
endfunction

// Append a transfer's descriptor and name its writes to the order monitor
function automatic void cmd_put_xfer(cmd_xfer_t x, bit last);
  bit [7:0] d[];
  int owner;
  cmd_xfer_descriptor(x, d);
  env.put_descriptor(d);
  owner = env.order.add_descriptor(x.record || last);
  if (x.store)
    env.order.add_write(owner, "store", x.area, x.area + (x.runs - 1) * x.stride + x.run_bytes);
  if (x.sem_signal) env.order.add_write(owner, "semaphore", x.sem_address, x.sem_address + 4);
endfunction

// Append a layer, with a semaphore signal when asked, and name its writes to the order monitor
function automatic void cmd_put_layer(hn_tb_conv_case layer_case, bit signal,
                                      longint unsigned sem_address, bit [31:0] sem_value,
                                      bit last);
  bit [7:0] d[];
  hn_desc_flags_t flags;
  int owner;
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  layer_case.build_descriptor(d);
  if (signal) begin
    flags = hn_desc_flags_t'(sys_get(d, DESC_OFF_FLAGS, 4));
    flags.sem_signal = 1'b1;
    hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
    hn_tb_put(d, DESC_OFF_SEM_SIGNAL_VALUE, 1024'(sem_value), 4);
    hn_tb_put(d, DESC_OFF_SEM_SIGNAL_ADDR, 1024'(sem_address), 8);
  end
  env.check_mapping(layer_case, d);
  env.put_descriptor(d);
  env.knobs.add_window(layer_case.output_address, sys_output_end(layer_case));
  layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
  env.dumps++;
  layer_case.predict_flits(env.flits);
  owner = env.order.add_descriptor(layer_case.record || last);
  env.order.add_write(owner, "store", layer_case.output_address, sys_output_end(layer_case));
  if (signal) env.order.add_write(owner, "semaphore", sem_address, sem_address + 4);
endfunction

// Compare every stored run with the words loaded into the region, and the gaps with the fill
function automatic void cmd_check_xfer(cmd_xfer_t x, string what);
  int errors;
  int first;
  int span;
  int pitch;
  errors = 0;
  first  = -1;
  span   = (x.runs - 1) * x.stride + x.run_bytes;
  pitch  = x.stride > 0 ? x.stride : x.run_bytes;
  for (int k = 0; k < span + 64; k++) begin
    bit [7:0] seen;
    bit [7:0] expected;
    int offset;
    int run;
    int position;
    offset = k - 32;
    run = offset >= 0 ? offset / pitch : -1;
    position = offset - run * pitch;
    expected = CMD_AREA_FILL;
    if (offset >= 0 && run < x.runs && position < x.run_bytes)
      expected = env.memory.read8(x.source + run * x.run_bytes + position);
    seen = env.memory.read8(x.area - 32 + k);
    if (seen != expected) begin
      if (first < 0) first = offset;
      errors++;
    end
  end
  env.check(errors == 0, $sformatf(
            "%s: %0d stored bytes at %h exact, fill around them kept (%0d wrong, first at offset %0d)",
            what, x.runs * x.run_bytes, x.area, errors, first));
endfunction

// Check that a store area still holds its fill
function automatic void cmd_check_untouched(cmd_xfer_t x, string what);
  int errors;
  int span;
  errors = 0;
  span = (x.runs - 1) * x.stride + x.run_bytes;
  for (int k = 0; k < span + 64; k++)
    if (env.memory.read8(x.area - 32 + k) != CMD_AREA_FILL) errors++;
  env.check(errors == 0, $sformatf("%s: store area at %h keeps its fill (%0d bytes changed)", what,
                                   x.area, errors));
endfunction

function automatic void cmd_check_signal(longint unsigned address, bit [31:0] value, string what);
  bit [31:0] seen;
  seen = env.memory.read32(address);
  env.check(seen == value && env.memory.read32(address - 4) == {4{CMD_SEM_FILL}} &&
                env.memory.read32(address + 4) == {4{CMD_SEM_FILL}}, $sformatf(
            "%s: semaphore word at %h reads %h, expected %h, neighbours kept", what, address,
            seen, value));
endfunction

// Write bursts that a contiguous store of bytes at an address is cut into
function automatic int cmd_write_bursts(longint unsigned address, int bytes);
  longint unsigned first;
  longint unsigned last;
  first = address & ~64'(15);
  last  = (address + bytes - 1) & ~64'(15);
  return int'((last >> 9) - (first >> 9)) + 1;
endfunction

// Memory latency from address to first beat and from last beat to response
function automatic void cmd_latency(int read_low, int read_high, int write_low, int write_high);
  env.knobs.read_latency_min  = read_low;
  env.knobs.read_latency_max  = read_high;
  env.knobs.write_latency_min = write_low;
  env.knobs.write_latency_max = write_high;
endfunction

// Check the order monitor and stop it
function automatic void cmd_check_order_monitor(string what);
  env.check(env.order.violations == 0 && env.order.writes_checked > 0, $sformatf(
            "%s: no younger store, semaphore or record write before an older record's response (%0d of %0d writes early%s%s)",
            what, env.order.violations, env.order.writes_checked,
            env.order.violations > 0 ? ", first: " : "", env.order.first_violation));
  env.check(env.order.records_unanswered() == 0, $sformatf(
            "%s: every record named by the descriptors answered (%0d not)", what,
            env.order.records_unanswered()));
  env.order.stop();
endfunction

// Test: a record that waits for a full completion queue holds every younger write
task automatic test_cmd_record_hold();
  cmd_xfer_t fill;
  cmd_xfer_t first;
  cmd_xfer_t second;
  hn_tb_record_expect_t expected[$];
  hn_record_t record;
  bit [31:0] tail;
  bit reached;
  longint unsigned queue_end;
  longint second_end;
  int first_bytes;
  int first_bursts;
  int waited;
  env.knobs.set_quiet();
  cmd_latency(8, 30, 8, 30);
  env.configure(8, 1);
  env.knobs.log_enable = 1'b1;
  queue_end = env.cq_base + env.cq_size * RECORD_BYTES;
  env.order.start(env.cq_base, queue_end);

  // Fill the one-entry completion queue with the record of a load, and leave CQ_HEAD
  fill = cmd_new_xfer(96, 1'b0, 0, 0, 0, 0);
  fill.record = 1'b1;
  cmd_put_xfer(fill, 1'b1);
  env.doorbell();
  env.wait_records(1, 20000, reached);
  env.check(reached, "record hold: the first job's record fills the queue");
  record = env.record_at(0);
  env.check(record.kind == RECORD_COMPLETION && record.job == 0 && record.ring_index == 0,
            $sformatf("record hold: first record kind %0d job %0d ring %0d", record.kind,
                      record.job, record.ring_index));

  // D0 loads and stores to area A with a record, D1 stores the filled region to area B,
  // signals, and ends the job
  first = cmd_new_xfer(128, 1'b1, 1, 128 * 8, 0, 16 * env.rng.range(0, 15));
  first.record = 1'b1;
  second = fill;
  second.load = 1'b0;
  second.store = 1'b1;
  second.record = 1'b0;
  second.runs = 1;
  second.run_bytes = fill.words * 8;
  cmd_place_area(second, 256);
  cmd_add_signal(second.sem_signal, second.sem_address, second.sem_value);
  cmd_put_xfer(first, 1'b0);
  cmd_put_xfer(second, 1'b1);
  second_end = second.area + second.run_bytes;
  first_bytes = first.run_bytes;
  first_bursts = cmd_write_bursts(first.area, first_bytes);
  $display("record hold: D0 stores %0d bytes to %h in %0d bursts, D1 stores %0d bytes to %h and signals %h",
           first_bytes, first.area, first_bursts, second.run_bytes, second.area,
           second.sem_address);
  env.knobs.clear_logs();
  env.doorbell();

  // Wait for D0's store to be answered, then hold the queue full for 3,000 cycles
  waited = 0;
  while (env.knobs.event_count(2, first.area, first.area + first_bytes) < first_bursts &&
         waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  env.check(waited < 20000, $sformatf("record hold: D0's %0d store bursts answered", first_bursts));
  repeat (3000) @(posedge clk);
  env.axil.read_ok(REG_CQ_TAIL, tail);
  env.check(tail[15:0] == 16'd1, $sformatf("record hold: CQ_TAIL %0d while the queue is full",
                                           tail[15:0]));
  env.check(env.knobs.event_count(1, second.area, second_end) == 0 &&
            env.knobs.event_count(1, second.sem_address, second.sem_address + 4) == 0 &&
            env.knobs.event_count(1, env.cq_base, queue_end) == 0, $sformatf(
            "record hold: D1 wrote nothing while D0's record waited (%0d store bursts, %0d semaphore writes, %0d records)",
            env.knobs.event_count(1, second.area, second_end),
            env.knobs.event_count(1, second.sem_address, second.sem_address + 4),
            env.knobs.event_count(1, env.cq_base, queue_end)));

  // Free the entry twice, one record at a time
  expected.push_back(env.completion(0, 0, 1));
  env.check_records(expected, "record hold: first job");
  expected.delete();
  env.wait_records(1, 20000, reached);
  env.check(reached, "record hold: D0's record after CQ_HEAD moved");
  expected.push_back(env.completion(1, 1, 1));
  env.check_records(expected, "record hold: D0");
  expected.delete();
  env.next_job = 2;
  expected.push_back(env.completion(1, 2, 2));
  sys_finish(expected, 20000, "record hold: D1");
  cmd_check_xfer(first, "record hold: D0");
  cmd_check_xfer(second, "record hold: D1");
  cmd_check_signal(second.sem_address, second.sem_value, "record hold: D1");
  cmd_check_order_monitor("record hold");
  env.check_bus("record hold");
  env.check_flits("record hold");
  sys_clean_job("cmd_record_hold_clean");
  check_axil("cmd record hold");
endtask

// Test: records of a long job against the writes of younger descriptors under slow responses
task automatic test_cmd_record_order();
  // Kind (0 layer, 1 transfer), record and semaphore signal of each descriptor
  int plan[14][3] = '{
      '{0, 0, 0},
      '{1, 1, 0},
      '{0, 1, 1},
      '{1, 0, 1},
      '{0, 1, 0},
      '{1, 1, 1},
      '{1, 0, 0},
      '{0, 0, 1},
      '{1, 1, 0},
      '{0, 1, 0},
      '{1, 0, 1},
      '{0, 1, 1},
      '{1, 1, 0},
      '{0, 0, 0}
  };
  hn_tb_conv_case layers[$];
  cmd_xfer_t transfers[$];
  hn_tb_record_expect_t expected[$];
  longint unsigned signal_address[$];
  bit [31:0] signal_value[$];
  int first_index;
  int count;
  env.knobs.set_quiet();
  cmd_latency(8, 30, 150, 400);
  env.configure(16, 16);
  env.knobs.log_enable = 1'b1;
  env.order.start(env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);
  first_index = env.ring_tail;
  count = 0;
  foreach (plan[i]) begin
    bit last;
    bit signal;
    longint unsigned address;
    bit [31:0] value;
    last = i == 13;
    signal = 1'b0;
    address = 0;
    value = 0;
    if (plan[i][2] != 0) cmd_add_signal(signal, address, value);
    if (signal) begin
      signal_address.push_back(address);
      signal_value.push_back(value);
    end
    if (plan[i][0] == 0) begin
      hn_tb_conv_case layer_case;
      layer_case = cmd_case($sformatf("cmd_record_order_%0d", i), 2, 2);
      layer_case.record = plan[i][1] != 0;
      cmd_put_layer(layer_case, signal, address, value, last);
      layers.push_back(layer_case);
      $display("record order: descriptor %0d layer %s, record %0d, signal %0d", i,
               layer_case.describe(), plan[i][1], plan[i][2]);
    end else begin
      cmd_xfer_t x;
      int words;
      words = env.rng.range(24, 160);
      x = cmd_new_xfer(words, 1'b1, 1, words * 8, 0, 16 * env.rng.range(0, 31));
      x.record = plan[i][1] != 0;
      x.sem_signal = signal;
      x.sem_address = address;
      x.sem_value = value;
      cmd_put_xfer(x, last);
      transfers.push_back(x);
      $display("record order: descriptor %0d transfer of %0d words to %h, record %0d, signal %0d",
               i, words, x.area, plan[i][1], plan[i][2]);
    end
    if (plan[i][1] != 0 || last) begin
      count++;
      expected.push_back(env.completion(env.next_job, first_index + i, i + 1));
    end
  end
  env.next_job++;
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  sys_finish(expected, 200000, "record order");
  foreach (layers[i]) env.check_output(layers[i]);
  foreach (transfers[i]) cmd_check_xfer(transfers[i], $sformatf("record order: transfer %0d", i));
  foreach (signal_address[i])
    cmd_check_signal(signal_address[i], signal_value[i], "record order");
  $display("record order: %0d records, %0d writes outstanding at most", count,
           env.knobs.max_writes_outstanding);
  cmd_check_order_monitor("record order");
  env.check_flits("record order");
  env.check_bus("record order");
  env.check_counters("record order");
  check_axil("cmd record order");
endtask

// Fault one descriptor fetch with an error and random data on every beat of one burst, then
// run a transfer job without a reset
task automatic cmd_fetch_fault(int burst, bit [1:0] response, string order_name);
  cmd_xfer_t x;
  cmd_xfer_t after;
  hn_tb_record_expect_t expected[$];
  hn_tb_error_rule rule;
  hn_fault_code_e code;
  longint unsigned low;
  longint random_before;
  string what;
  int index;
  int words;
  code = response == AXI_RESP_SLVERR ? FAULT_READ_SLVERR : FAULT_READ_DECERR;
  what = $sformatf("fetch error: %s on burst %0d, %s", code == FAULT_READ_SLVERR ? "SLVERR" :
                   "DECERR", burst, order_name);
  index = env.ring_tail;
  x = cmd_new_xfer(64, 1'b1, 1, 64 * 8, 0, 0);
  x.record = 1'b1;
  cmd_put_xfer(x, 1'b1);
  low = cmd_desc_address(index) + burst * CMD_QUARTER_BYTES;
  rule = env.knobs.add_rule(1'b0, low, low + CMD_QUARTER_BYTES, 0, response);
  rule.random_data = 1'b1;
  random_before = env.knobs.random_read_beats;
  $display("%s: ring index %0d, burst at %h", what, index, low);
  env.knobs.clear_logs();
  env.doorbell();
  expected.push_back(env.fault_exact(env.next_job, index, code, low, 0));
  env.next_job++;
  sys_finish(expected, 20000, what);
  env.check(rule.hit_address.size() == 1 && env.knobs.random_read_beats - random_before ==
                DESC_BEATS / 4, $sformatf(
            "%s: one burst answered with the error and %0d random beats", what,
            env.knobs.random_read_beats - random_before));
  env.check(env.knobs.event_count(1, x.area, x.area + x.run_bytes) == 0 &&
                env.knobs.event_count(0, x.source, x.source + x.words * 8) == 0, $sformatf(
            "%s: no load or store of the faulted descriptor (%0d reads, %0d writes)", what,
            env.knobs.event_count(0, x.source, x.source + x.words * 8),
            env.knobs.event_count(1, x.area, x.area + x.run_bytes)));
  cmd_check_untouched(x, what);
  env.check_bus(what);
  env.knobs.clear_errors();

  // The next job runs without a reset
  index = env.ring_tail;
  words = env.rng.range(16, 96);
  after = cmd_new_xfer(words, 1'b1, 1, words * 8, 0, 16 * env.rng.range(0, 15));
  after.record = 1'b1;
  cmd_put_xfer(after, 1'b1);
  env.doorbell();
  expected.delete();
  expected.push_back(env.completion(env.next_job, index, 1));
  env.next_job++;
  sys_finish(expected, 20000, $sformatf("%s, next job", what));
  cmd_check_xfer(after, $sformatf("%s, next job", what));
endtask

// Test: a read error on one burst of a descriptor fetch, on each burst and in three return orders
task automatic test_cmd_fetch_error();
  int in_order[4] = '{0, 1, 2, 3};
  int reversed[4] = '{3, 2, 1, 0};
  env.knobs.set_quiet();
  cmd_latency(8, 30, 8, 30);
  env.configure(16, 16);
  env.knobs.log_enable = 1'b1;

  // Put the ring above 4 GiB, so that the record's detail_hi carries address bits 39:32
  env.ring_base = 64'h00_9C_0000_0000 + (longint'(env.rng.range(0, 1023)) << 10);
  env.axil.write_ok(REG_CTRL, 32'd0);
  env.axil.write_ok(REG_RING_BASE_LO, env.ring_base[31:0]);
  env.axil.write_ok(REG_RING_BASE_HI, env.ring_base[63:32]);
  env.axil.write_ok(REG_CTRL, 32'd1);

  // Return whole bursts in address order, so the reserved beats after the route tables land last
  env.knobs.interleave = 1'b0;
  cmd_order_quarters(in_order);
  for (int burst = 0; burst < 4; burst++) cmd_fetch_fault(burst, AXI_RESP_SLVERR, "in order");
  cmd_fetch_fault(0, AXI_RESP_DECERR, "in order");

  // Return them in reverse, so the front of the descriptor lands last
  cmd_order_quarters(reversed);
  for (int burst = 0; burst < 4; burst++) cmd_fetch_fault(burst, AXI_RESP_SLVERR, "reversed");
  env.check(env.knobs.order_timeouts == 0, $sformatf(
            "fetch error: every held burst was released by its predecessor (%0d by the wait limit)",
            env.knobs.order_timeouts));

  // Interleave the beats of all four bursts
  env.knobs.clear_order();
  env.knobs.interleave = 1'b1;
  for (int burst = 0; burst < 4; burst++) cmd_fetch_fault(burst, AXI_RESP_SLVERR, "interleaved");
  sys_clean_job("cmd_fetch_error_clean");
  check_axil("cmd fetch error");
endtask
