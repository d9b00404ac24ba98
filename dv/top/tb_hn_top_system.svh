// System tests: power, faults, host interaction and mutated descriptors

localparam longint unsigned SYS_ADDRESS_LIMIT = 64'h1 << 40;

bit sys_reached;

// Fetch a little-endian field from descriptor bytes
function automatic logic [1023:0] sys_get(ref bit [7:0] d[], input int offset, input int count);
  return hn_tb_legality::get(d, offset, count);
endfunction

function automatic longint unsigned sys_output_end(hn_tb_conv_case layer_case);
  return layer_case.output_address + layer_case.height * layer_case.output_pitch;
endfunction

function automatic longint unsigned sys_input_end(hn_tb_conv_case layer_case);
  return layer_case.input_address + layer_case.height * layer_case.input_pitch;
endfunction

// Small random 1x1 layer for the jobs that follow a fault
function automatic hn_tb_conv_case sys_small_case(string name, int budget);
  hn_tb_conv_case layer_case;
  layer_case = new(name);
  layer_case.choose(env.rng, MESH_DIM, budget);
  layer_case.fill(env.rng);
  return layer_case;
endfunction

// Transfer-only descriptor that loads the input and, when asked, the parameters of a case
function automatic void sys_load_descriptor(hn_tb_conv_case layer_case, bit with_param,
                                            ref bit [7:0] d[]);
  hn_desc_flags_t flags;
  hn_xfer_t xfer;
  d = new[DESC_BYTES];
  foreach (d[i]) d[i] = 8'h00;
  flags = '0;
  flags.magic = DESC_MAGIC;
  flags.load_input = 1'b1;
  flags.load_param = with_param;
  hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
  xfer = layer_case.make_xfer(
      layer_case.input_address,
      layer_case.input_pitch,
      layer_case.in_groups,
      layer_case.input_region,
      0
  );
  hn_tb_put(d, DESC_OFF_XFER_INPUT, 1024'(xfer), DESC_XFER_BYTES);
  if (with_param) begin
    xfer = '0;
    xfer.address = layer_case.param_address;
    xfer.region = layer_case.param_region;
    xfer.run_bytes = 16'(layer_case.out_groups * 128);
    xfer.count1 = 1;
    xfer.count2 = 1;
    xfer.count3 = 1;
    hn_tb_put(d, DESC_OFF_XFER_PARAM, 1024'(xfer), DESC_XFER_BYTES);
  end
endfunction

// Rebuild the buffer image of the input after the model's activations changed
function automatic void sys_refresh_input(hn_tb_conv_case layer_case);
  foreach (layer_case.input_words[i]) layer_case.input_words[i] = 8'h00;
  for (int p = 0; p < layer_case.height * layer_case.width; p++) begin
    for (int c = 0; c < layer_case.in_channels; c++) begin
      layer_case.input_words[p*layer_case.in_groups*8+c] =
            layer_case.model.activation[p*layer_case.in_channels+c];
    end
  end
endfunction

// Wait for a number of records, then check them field by field with the interrupt causes
task automatic sys_finish(hn_tb_record_expect_t expected[$], int limit, string what);
  bit reached;
  bit [31:0] causes;
  env.wait_records(expected.size(), limit, reached);
  env.check(reached, $sformatf("%s: %0d records within %0d cycles", what, expected.size(), limit));
  if (!reached) env.report_state(what);
  repeat (100) @(posedge clk);
  env.check_records(expected, what);
  causes = '0;
  foreach (expected[i]) begin
    if (expected[i].kind == RECORD_COMPLETION) causes[IRQ_COMPLETION_BIT] = 1'b1;
    else causes[IRQ_FAULT_BIT] = 1'b1;
  end
  env.clear_irq(causes, what);
  env.check_idle(what);
endtask

// Close a job whose flits were not predicted
task automatic sys_close_unpredicted(string what);
  env.flits.clear();
  env.flits.errors   = 0;
  env.flits.reported = 0;
  env.flits.enabled  = 1'b1;
  env.check_bus(what);
  env.check_counters(what);
  env.knobs.clear_errors();
endtask

// A small job that must complete bit-exact after a fault
task automatic sys_clean_job(string name);
  hn_tb_conv_case cases[$];
  cases.push_back(sys_small_case(name, 150));
  env.run_job(cases, 100000, name);
endtask

// Test: clock enables after the last record, buffer kept over sleep
task automatic test_idle();
  hn_tb_conv_case layer_case;
  hn_tb_record_expect_t expected[$];
  bit [7:0] d[];
  bit seen;
  bit reached;
  longint doorbell_edge;
  longint record_edge;
  longint off_edge;
  int used[$];
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  env.wait_power_down(2000, "idle: after configuration", reached);

  // Four clusters of the mesh, two passes
  layer_case = new("idle_partial");
  layer_case.set_directed(MESH_DIM);
  layer_case.mesh_rows = 2;
  layer_case.mesh_cols = 2;
  layer_case.block_rows = 4;
  layer_case.passes = 2;
  env.check(layer_case.illegal() == "", $sformatf(
            "idle: partial mapping legal: '%s'", layer_case.illegal()));
  layer_case.fill(env.rng);
  env.prepare(layer_case, 0, 1'b0);
  layer_case.predict_flits(env.flits);
  for (int r = 0; r < 2; r++) for (int c = 0; c < 2; c++) used.push_back(r * 4 + c);
  $display("idle: %s on clusters %p", layer_case.describe(), used);
  env.knobs.clear_logs();
  hn_tb_globals::clear_power_log(hn_tb_edge());
  hn_tb_globals::first_lane_edge = -1;
  env.mark_counters();
  env.doorbell();
  doorbell_edge = env.axil.write_accept_edge;
  env.wait_irq(60000, seen);
  env.check(seen, "idle: interrupt");
  repeat (300) @(posedge clk);

  // All cluster clock enables low within 64 cycles of the last record's write response
  record_edge = env.knobs.last_edge(2, env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);
  off_edge = hn_tb_globals::last_clock_on_edge + 1;
  $display("idle: record response at %0d, all cluster clocks off at %0d (%0d cycles, target 64)",
           record_edge, off_edge, off_edge - record_edge);
  env.check(
      record_edge > 0 && hn_tb_globals::clock_on == 0 && off_edge - record_edge <= 64, $sformatf(
      "idle: cluster clocks off %0d cycles after the record response", off_edge - record_edge));

  // Each cluster clock enable low from 64 cycles after the record response, used ones clocked
  for (int i = 0; i < MAX_CLUSTERS; i++) begin
    longint last_fall;
    last_fall = hn_tb_globals::clock_fall[i].size() > 0 ? hn_tb_globals::clock_fall[i][$] : -1;
    env.check(!hn_tb_globals::clock_on_within(i, record_edge + 64, hn_tb_edge()), $sformatf(
              "idle: cluster %0d clock enable low from %0d cycles after the record (last fall %0d)",
              i,
              64,
              last_fall < 0 ? -1 : last_fall - record_edge
              ));
  end
  foreach (used[i]) begin
    env.check(hn_tb_globals::clock_on_within(used[i], doorbell_edge, record_edge), $sformatf(
              "idle: used cluster %0d clocked during the layer", used[i]));
  end
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
  env.next_job++;
  env.check_records(expected, "idle");
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, "idle");
  env.check_output(layer_case);
  env.check_flits("idle");
  env.check_bus("idle");
  env.check_idle("idle");
  env.check_counters("idle");
  expected.delete();

  // Load a tensor, let every bank sleep, then compute from it
  layer_case = new("idle_resident");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  sys_load_descriptor(layer_case, 1'b0, d);
  env.put_descriptor(d);
  env.mark_counters();
  env.doorbell();
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
  env.next_job++;
  sys_finish(expected, 40000, "idle load");
  env.check_counters("idle load");
  expected.delete();
  env.wait_power_down(4000, "idle: after the load", reached);
  repeat (200) @(posedge clk);
  env.check(hn_tb_globals::bank_awake == 0, "idle: banks still asleep 200 cycles later");
  env.memory.poison(layer_case.input_address, int'(layer_case.height * layer_case.input_pitch),
                    8'h3C);
  env.knobs.clear_logs();
  layer_case.load_input = 1'b0;
  layer_case.build_descriptor(d);
  env.check_mapping(layer_case, d);
  env.put_descriptor(d);
  env.knobs.add_window(layer_case.output_address, sys_output_end(layer_case));
  layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
  env.dumps++;
  layer_case.predict_flits(env.flits);
  env.mark_counters();
  env.doorbell();
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
  env.next_job++;
  sys_finish(expected, 60000, "idle resident");
  env.check_output(layer_case);
  env.check(env.knobs.event_count(0, layer_case.input_address, sys_input_end(layer_case)) == 0,
            "idle: the resident layer read no input from memory");
  env.check_flits("idle resident");
  env.check_bus("idle resident");
  env.check_counters("idle resident");
  check_axil("idle");
endtask

// Run one job on part of the mesh while the clusters outside it are watched
task automatic sys_partial_job(hn_tb_conv_case cases[$], bit [MAX_CLUSTERS-1:0] used, string what);
  hn_tb_record_expect_t expected[$];
  bit seen;
  int first_index;
  longint doorbell_edge;
  longint record_edge;
  first_index = env.ring_tail;
  foreach (cases[i]) begin
    env.prepare(cases[i], 0, 1'b0);
    cases[i].predict_flits(env.flits);
    $display("%s: %s", what, cases[i].describe());
  end
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  doorbell_edge = env.axil.write_accept_edge;
  hn_tb_globals::start_gate_watch(~used, doorbell_edge);
  env.wait_irq(100000, seen);
  hn_tb_globals::gate_watch = 1'b0;
  env.check(seen, $sformatf("%s: interrupt", what));
  if (!seen) return;
  record_edge = env.knobs.last_edge(2, env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);

  // Clusters outside the mapping gated after the doorbell wake and kept gated to the interrupt
  for (int r = 0; r < MESH_DIM; r++) begin
    for (int c = 0; c < MESH_DIM; c++) begin
      int i;
      longint arm;
      i = r * 4 + c;
      if (used[i]) begin
        env.check(hn_tb_globals::clock_on_within(i, doorbell_edge, record_edge), $sformatf(
                  "%s: used cluster %0d clocked during the job", what, i));
        continue;
      end
      arm = hn_tb_globals::gate_armed[i] ? hn_tb_globals::gate_arm_edge[i] - doorbell_edge : -1;
      env.check(arm >= 0 && arm <= 20, $sformatf(
                "%s: unused cluster %0d gated %0d cycles after the doorbell", what, i, arm));
      env.check(hn_tb_globals::gate_violations[i] == 0, $sformatf(
                "%s: unused cluster %0d stays gated to the interrupt (%0d cycles high, first %0d cycles after the doorbell)",
                what,
                i,
                hn_tb_globals::gate_violations[i],
                hn_tb_globals::gate_first_violation[i] < 0 ? -1 :
                    hn_tb_globals::gate_first_violation[i] - doorbell_edge
                ));
    end
  end
  expected.push_back(env.completion(
                     env.next_job, (first_index + cases.size() - 1) % 65536, cases.size()));
  env.next_job++;
  env.check_records(expected, what);
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, what);
  foreach (cases[i]) env.check_output(cases[i]);
  env.check_flits(what);
  env.check_bus(what);
  env.check_idle(what);
  env.check_counters(what);
endtask

// Directed layer on the top-left rows and columns of the mesh
function automatic hn_tb_conv_case sys_corner_case(string name, int rows, int cols);
  hn_tb_conv_case layer_case;
  layer_case = new(name);
  layer_case.set_directed(MESH_DIM);
  layer_case.mesh_rows = rows;
  layer_case.mesh_cols = cols;
  layer_case.block_rows = 4;
  layer_case.passes = 2;
  env.check(layer_case.illegal() == "", $sformatf(
            "%s: partial mapping legal: '%s'", name, layer_case.illegal()));
  layer_case.fill(env.rng);
  return layer_case;
endfunction

// Test: clusters that the mapping leaves out keep their clock enable low through the job
task automatic test_idle_unused();
  hn_tb_conv_case cases[$];
  bit [MAX_CLUSTERS-1:0] used;
  bit reached;
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  used = '0;
  for (int r = 0; r < 2; r++) for (int c = 0; c < 2; c++) used[r*4+c] = 1'b1;

  // One layer on four clusters
  env.wait_power_down(2000, "idle unused: before the first job", reached);
  cases.push_back(sys_corner_case("unused_single", 2, 2));
  sys_partial_job(cases, used, "one layer");

  // Two layers on the same four clusters, so the second configuration arrives in mid-job
  cases.delete();
  env.wait_power_down(4000, "idle unused: before the second job", reached);
  cases.push_back(sys_corner_case("unused_first", 2, 2));
  cases.push_back(sys_corner_case("unused_second", 2, 2));
  sys_partial_job(cases, used, "two layers");
  check_axil("idle unused");
endtask

// Print the cycle of every wake step after the accepted doorbell; a step that never came fails
function automatic void sys_wake_steps(longint doorbell_edge);
  string steps[$];
  steps = '{
      "descriptor read issued",
      "first read address accepted",
      "first descriptor beat",
      "last descriptor beat",
      "weight read issued",
      "first weight beat",
      "validation done",
      "configuration committed",
      "cluster clock enables",
      "banks awake",
      "cluster configuration taken",
      "feeder configuration taken",
      "first feeder read",
      "first flit at a PE"
  };
  foreach (steps[i]) begin
    bit seen;
    seen = hn_tb_globals::step_edge.exists(steps[i]);
    env.check(seen, $sformatf("wake: step '%s' seen", steps[i]));
    if (seen) begin
      $display("wake step: %-28s at cycle %0d", steps[i],
               hn_tb_globals::step_edge[steps[i]] - doorbell_edge);
    end
  end
  $display("wake step: %-28s at cycle %0d", "first active lane",
           hn_tb_globals::first_lane_edge - doorbell_edge);
endfunction

// Restart the memory model's random stream at the edge that accepts the next doorbell write. The
// handshake is sampled at the falling edge and the memory applies the restart at its next rising
// edge, because a restart from a rising-edge thread would race the memory's own process.
task automatic sys_restart_at_doorbell();
  bit address_done;
  bit data_done;
  address_done = 1'b0;
  data_done = 1'b0;
  while (!(address_done && data_done)) begin
    @(negedge clk);
    if (axil.awvalid && axil.awready && axil.awaddr == REG_DOORBELL) address_done = 1'b1;
    if (axil.wvalid && axil.wready) data_done = 1'b1;
  end
  u_memory.restart(env.seed);
endtask

// Test: doorbell to first MAC after sleep, doorbell into a gated block, a long memory stall
task automatic test_wake();
  hn_tb_conv_case layer_case;
  hn_tb_conv_case cases[$];
  hn_tb_record_expect_t expected[$];
  bit [7:0] d[];
  bit reached;
  bit [31:0] power;
  longint doorbell_edge;
  longint latency;
  longint start_lanes;
  longint stall_start;
  int waited;
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;

  // Input and parameters resident, then sleep
  layer_case = new("wake_first_mac");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  sys_load_descriptor(layer_case, 1'b1, d);
  env.put_descriptor(d);
  env.mark_counters();
  env.doorbell();
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
  env.next_job++;
  sys_finish(expected, 40000, "wake load");
  env.check_counters("wake load");
  expected.delete();
  layer_case.load_input = 1'b0;
  layer_case.load_param = 1'b0;
  layer_case.build_descriptor(d);
  env.check_mapping(layer_case, d);
  env.put_descriptor(d);
  env.knobs.add_window(layer_case.output_address, sys_output_end(layer_case));
  layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
  env.dumps++;
  layer_case.predict_flits(env.flits);
  env.wait_power_down(4000, "wake: before the doorbell", reached);

  // Memory with a read latency of exactly 64 cycles
  env.knobs.fixed_read_latency = 64;
  env.mark_counters();
  hn_tb_globals::first_lane_edge = -1;
  hn_tb_globals::arm_steps();
  fork
    sys_restart_at_doorbell();
    env.doorbell();
  join
  doorbell_edge = env.axil.write_accept_edge;
  env.check(u_memory.restart_edge == doorbell_edge, $sformatf(
            "wake: memory stream restarted at the doorbell accept edge (%0d, accept %0d)",
            u_memory.restart_edge,
            doorbell_edge
            ));
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
  env.next_job++;
  sys_finish(expected, 60000, "wake first MAC");
  hn_tb_globals::steps_armed = 1'b0;
  expected.delete();
  latency = hn_tb_globals::first_lane_edge - doorbell_edge;
  sys_wake_steps(doorbell_edge);
  $display("wake: doorbell to first MAC %0d cycles against the 200-cycle target", latency);
  env.check(hn_tb_globals::first_lane_edge >= 0 && latency <= 200, $sformatf(
            "wake: doorbell to first MAC within 200 cycles (%0d)", latency));
  env.check_output(layer_case);
  env.check_flits("wake first MAC");
  env.check_bus("wake first MAC");
  env.check_counters("wake first MAC");
  env.knobs.fixed_read_latency = 0;

  // Doorbell while every cluster is gated and every bank asleep wakes them in the next cycle
  env.knobs.set_stress(40);
  env.wait_power_down(4000, "wake: gated block", reached);
  env.axil.read_ok(REG_POWER_STATUS, power);
  env.check(power[23:0] == 0, $sformatf("wake: POWER_STATUS %h before the doorbell", power));
  layer_case = sys_small_case("wake_gated", 300);
  env.prepare(layer_case, 0, 1'b0);
  layer_case.predict_flits(env.flits);
  $display("wake: %s", layer_case.describe());
  hn_tb_globals::clear_power_log(hn_tb_edge());
  env.mark_counters();
  env.doorbell();
  doorbell_edge = env.axil.write_accept_edge;
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
  env.next_job++;
  sys_finish(expected, 100000, "wake gated");
  expected.delete();
  for (int i = 0; i < MESH_DIM * MESH_DIM; i++) begin
    longint rise;
    rise = hn_tb_globals::clock_rise[i].size() > 0 ? hn_tb_globals::clock_rise[i][0] : -1;
    env.check(rise > doorbell_edge && rise <= doorbell_edge + 3, $sformatf(
              "wake: cluster %0d clock on %0d cycles after the doorbell", i, rise - doorbell_edge));
  end
  env.check_output(layer_case);
  env.check_flits("wake gated");
  env.check_bus("wake gated");
  env.check_counters("wake gated");

  // Memory stall longer than the idle count in the middle of a two-pass layer
  env.knobs.set_quiet();
  layer_case = new("wake_stall");
  layer_case.set_directed(MESH_DIM);
  layer_case.mesh_cols = 2;
  layer_case.passes = 2;
  layer_case.fill(env.rng);
  env.prepare(layer_case, 0, 1'b0);
  layer_case.predict_flits(env.flits);
  $display("wake: %s", layer_case.describe());
  env.mark_counters();
  start_lanes = env.flits.mac_lanes_total;
  env.doorbell();
  waited = 0;
  while (env.flits.mac_lanes_total - start_lanes < 500 && waited < 60000) begin
    @(posedge clk);
    waited++;
  end
  env.check(env.flits.mac_lanes_total - start_lanes >= 500, "wake: layer running before the stall");
  stall_start = hn_tb_edge();
  env.knobs.hold_until = stall_start + 400;
  $display("wake: memory holds every channel for 400 cycles from cycle %0d", stall_start);
  repeat (400) @(posedge clk);
  $display("wake: cluster clocks on at the end of the stall: %b", hn_tb_globals::clock_on);

  // Used clusters stay clocked through the stall
  for (int r = 0; r < MESH_DIM; r++) begin
    for (int c = 0; c < 2; c++) begin
      int cluster;
      cluster = r * 4 + c;
      env.check(hn_tb_globals::clock_on[cluster] && !hn_tb_globals::clock_fell_within(
                cluster, stall_start, stall_start + 400), $sformatf(
                "wake: cluster %0d clocked through the memory stall", cluster));
    end
  end
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 1));
  env.next_job++;
  sys_finish(expected, 60000, "wake stall");
  expected.delete();
  env.check_output(layer_case);
  env.check_flits("wake stall");
  env.check_bus("wake stall");
  env.check_counters("wake stall");
  check_axil("wake");
endtask

// Run a case with an error rule and expect one fault record with the burst address
task automatic sys_bus_error(hn_tb_conv_case layer_case, bit is_write, bit [1:0] resp, int skip,
                             longint unsigned low, longint unsigned high, hn_fault_code_e code,
                             string what);
  hn_tb_record_expect_t expected[$];
  hn_tb_error_rule rule;
  int index;
  env.flits.enabled = 1'b0;
  index = env.ring_tail;
  env.prepare_finish(layer_case);
  rule = env.knobs.add_rule(is_write, low, high, skip, resp);
  $display("%s: %s", what, layer_case.describe());
  env.mark_counters();
  env.doorbell();
  env.wait_records(1, 150000, sys_reached);
  env.check(rule.hit_address.size() == 1, $sformatf(
            "%s: error injected once (%0d)", what, rule.hit_address.size()));
  expected.push_back(
      env.fault_exact(
      env.next_job, index, code, rule.hit_address.size() > 0 ? rule.hit_address[0] : 0, 0));
  env.next_job++;
  sys_finish(expected, 150000, what);
  env.sample_fault(int'(code));
endtask

// Illegal descriptor breaking the rule of one field, from a legal case
task automatic sys_illegal(int field);
  hn_tb_conv_case layer_case;
  hn_tb_record_expect_t expected[$];
  hn_tb_legality legality;
  hn_mapping_model_pkg::hn_mapping_model network;
  bit [31:0] route_fields;
  bit [7:0] d[];
  bit [31:0] fields;
  hn_desc_flags_t flags;
  hn_layer_t layer;
  hn_mapping_t mapping;
  hn_xfer_t xfer;
  hn_placement_t placement;
  hn_feeder_prog_t feeder;
  hn_route_t route;
  string what;
  int index;
  what = $sformatf("illegal field %0d", field);
  layer_case = new($sformatf("illegal_%0d", field));
  layer_case.set_directed(MESH_DIM);
  if (field == FIELD_XFER_RESIDUAL) layer_case.residual_enable = 1'b1;
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  layer_case.build_descriptor(d);
  flags   = hn_desc_flags_t'(sys_get(d, DESC_OFF_FLAGS, 4));
  layer   = hn_layer_t'(sys_get(d, DESC_OFF_LAYER, 64));
  mapping = hn_mapping_t'(sys_get(d, DESC_OFF_MAPPING, 128));
  case (field)
    FIELD_MAGIC: flags.magic = 8'h5A;
    FIELD_WEIGHT_STREAM:
    hn_tb_put(d, DESC_OFF_WEIGHT_ADDR, 1024'(layer_case.weight_address + 8), 8);
    FIELD_SEMAPHORE: begin
      flags.sem_wait = 1'b1;
      hn_tb_put(d, DESC_OFF_SEM_WAIT_ADDR, 1024'(env.arena + 2), 8);
    end
    FIELD_XFER_INPUT: begin
      xfer = hn_xfer_t'(sys_get(d, DESC_OFF_XFER_INPUT, DESC_XFER_BYTES));
      xfer.run_bytes += 4;
      hn_tb_put(d, DESC_OFF_XFER_INPUT, 1024'(xfer), DESC_XFER_BYTES);
    end
    FIELD_XFER_RESIDUAL: begin
      xfer = hn_xfer_t'(sys_get(d, DESC_OFF_XFER_RESIDUAL, DESC_XFER_BYTES));
      xfer.count1 = '0;
      hn_tb_put(d, DESC_OFF_XFER_RESIDUAL, 1024'(xfer), DESC_XFER_BYTES);
    end
    FIELD_XFER_PARAM: begin
      xfer = hn_xfer_t'(sys_get(d, DESC_OFF_XFER_PARAM, DESC_XFER_BYTES));
      xfer.address += 4;
      hn_tb_put(d, DESC_OFF_XFER_PARAM, 1024'(xfer), DESC_XFER_BYTES);
    end
    FIELD_XFER_STORE: begin
      xfer = hn_xfer_t'(sys_get(d, DESC_OFF_XFER_STORE, DESC_XFER_BYTES));
      xfer.address = SYS_ADDRESS_LIMIT - 256;
      hn_tb_put(d, DESC_OFF_XFER_STORE, 1024'(xfer), DESC_XFER_BYTES);
    end
    FIELD_LAYER_SHAPE: layer.act_mode = hn_act_mode_e'(8'd3);
    FIELD_REGION: layer.param_region.row_count = 12'd1;
    FIELD_SCRATCHPAD: mapping.group_log2 = 8'd3;
    FIELD_ROUTE: begin
      route = hn_route_t'(sys_get(d, DESC_OFF_WEIGHT_ROUTES, 4));
      route.local1 = ROUTE_FROM_WEST;
      hn_tb_put(d, DESC_OFF_WEIGHT_ROUTES, 1024'(route), 4);
    end
    FIELD_CHANNEL_BLOCK: begin
      placement = hn_placement_t'(sys_get(d, DESC_OFF_PLACEMENT, 4));
      placement.lcol = 8'd2;
      hn_tb_put(d, DESC_OFF_PLACEMENT, 1024'(placement), 4);
    end
    FIELD_OUTPUT_GROUP: mapping.pe_col_enable = 8'b0111;
    FIELD_POOL_WINDOW: begin
      layer.pool_mode = POOL_MAX;
      mapping.out_row = layer_case.formula(2, 255, 1, 0, 0, 0, 0);
      mapping.out_col = '0;
    end
    FIELD_FEEDER: begin
      feeder = hn_feeder_prog_t'(sys_get(d, DESC_OFF_FEEDERS, DESC_FEEDER_BYTES));
      feeder.base = 16'h7FF0;
      hn_tb_put(d, DESC_OFF_FEEDERS, 1024'(feeder), DESC_FEEDER_BYTES);
    end
    FIELD_UNSUPPORTED: mapping.cluster_enable[MAX_MESH_DIM-1] = 1'b1;
    FIELD_LOOK_AHEAD: begin
      // Swap the column and channel group loops, so that each PE row takes its groups of every
      // column before the next PE row takes any, eight positions ahead
      feeder = hn_feeder_prog_t'(sys_get(d, DESC_OFF_FEEDERS, DESC_FEEDER_BYTES));
      {feeder.count0, feeder.count1} = {feeder.count1, feeder.count0};
      {feeder.stride0, feeder.stride1} = {feeder.stride1, feeder.stride0};
      feeder.tag_row_select = 8'b0010;
      hn_tb_put(d, DESC_OFF_FEEDERS, 1024'(feeder), DESC_FEEDER_BYTES);
    end
    default: ;
  endcase
  hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
  hn_tb_put(d, DESC_OFF_LAYER, 1024'(layer), 64);
  hn_tb_put(d, DESC_OFF_MAPPING, 1024'(mapping), 128);

  // The testbench's own rule model must agree that exactly this field is broken
  legality = new();
  legality.mesh_dim = MESH_DIM;
  fields = legality.broken(d);
  env.check(fields == (32'h1 << field), $sformatf("%s: the rule model finds fields %b", what, fields
            ));

  // The mapping model checks the route and placement rules, so it must refuse the route case
  // and find the route tables of every other case legal
  network = new();
  route_fields = network.route_rules(d, MESH_DIM);
  env.check(route_fields == (field == FIELD_ROUTE ? 32'h1 << field : '0), $sformatf(
            "%s: the mapping model's route rules refuse fields %b", what, route_fields));
  if (field == FIELD_ROUTE) begin
    network.run(d, layer_case.input_words, layer_case.weight_stream, MESH_DIM);
    env.check(network.refused == (32'h1 << field), $sformatf(
              "%s: the mapping model refuses fields %b", what, network.refused));
  end
  index = env.ring_tail;
  env.put_descriptor(d);
  env.flits.enabled = 1'b0;
  env.mark_counters();
  env.doorbell();
  expected.push_back(env.fault_exact(env.next_job, index, FAULT_ILLEGAL_DESC, 64'(field), 0));
  env.next_job++;
  sys_finish(expected, 40000, what);
  sys_close_unpredicted(what);
  env.sample_fault(int'(FAULT_ILLEGAL_DESC));
endtask

// Test: read and write errors, and an error beside an older store
task automatic test_faults_more();
  hn_tb_conv_case layer_case;
  hn_tb_conv_case older;
  hn_tb_conv_case younger;
  hn_tb_record_expect_t expected[$];
  hn_tb_error_rule rule;
  longint store_end;
  int index;
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;

  // Read SLVERR returned while at least 20 reads are outstanding
  env.knobs.set_stress(300);
  env.knobs.ar_ready_percent = 100;
  env.knobs.read_latency_min = 150;
  env.knobs.error_min_outstanding = 20;
  layer_case = new("faults_slverr");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  sys_bus_error(layer_case, 1'b0, AXI_RESP_SLVERR, 4, layer_case.input_address & ~64'(15),
                sys_input_end(layer_case), FAULT_READ_SLVERR, "read SLVERR");
  $display("read SLVERR: %0d reads outstanding when the error returned",
           env.knobs.error_outstanding_seen.size() > 0 ? env.knobs.error_outstanding_seen[0] : 0);
  env.check(
      env.knobs.error_outstanding_seen.size() == 1 && env.knobs.error_outstanding_seen[0] >= 20,
      "read SLVERR: at least 20 reads outstanding at the error");
  sys_close_unpredicted("read SLVERR");
  env.knobs.set_stress(40);
  sys_clean_job("faults_clean_slverr");

  // Read DECERR on the weight stream
  layer_case = new("faults_decerr");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  sys_bus_error(layer_case, 1'b0, AXI_RESP_DECERR, 1, layer_case.weight_address,
                layer_case.weight_address + layer_case.weight_stream.size(), FAULT_READ_DECERR,
                "read DECERR");
  sys_close_unpredicted("read DECERR");
  sys_clean_job("faults_clean_decerr");

  // SLVERR and DECERR on a store's write responses
  layer_case = new("faults_write_slverr");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  sys_bus_error(layer_case, 1'b1, AXI_RESP_SLVERR, 0, layer_case.output_address & ~64'(15),
                sys_output_end(layer_case), FAULT_WRITE_SLVERR, "write SLVERR");
  sys_close_unpredicted("write SLVERR");
  sys_clean_job("faults_clean_write_slverr");
  layer_case = new("faults_write_decerr");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  sys_bus_error(layer_case, 1'b1, AXI_RESP_DECERR, 1, layer_case.output_address & ~64'(15),
                sys_output_end(layer_case), FAULT_WRITE_DECERR, "write DECERR");
  sys_close_unpredicted("write DECERR");
  sys_clean_job("faults_clean_write_decerr");

  // SLVERR on a younger load while the older descriptor stores
  env.knobs.set_quiet();
  env.knobs.write_latency_max = 150;
  env.knobs.b_valid_percent = 30;
  older = new("faults_older");
  older.set_directed(MESH_DIM);
  older.record = 1'b1;
  older.fill(env.rng);
  younger = sys_small_case("faults_younger", 150);
  index = env.ring_tail;
  env.flits.enabled = 1'b0;
  env.prepare(older, 0, 1'b1);
  env.prepare_place(younger, 1024, 1'b1);
  env.prepare_finish(younger);
  rule = env.knobs.add_rule(1'b0, younger.input_address & ~64'(15), sys_input_end(younger), 0,
                            AXI_RESP_SLVERR);
  env.knobs.error_release_armed = 1'b1;
  env.knobs.error_release_low = older.output_address;
  env.knobs.error_release_high = sys_output_end(older);
  env.knobs.clear_logs();
  $display("older store: %s", older.describe());
  $display("younger load: %s", younger.describe());
  env.mark_counters();
  env.doorbell();
  env.wait_records(2, 150000, sys_reached);
  store_end = env.knobs.last_edge(2, older.output_address, sys_output_end(older));
  $display("younger load: error returned at %0d, older store's last write response at %0d",
           env.knobs.error_return_cycle.size() > 0 ? env.knobs.error_return_cycle[0] : -1,
           store_end);
  env.check(env.knobs.error_return_cycle.size() == 1 && env.knobs.error_return_cycle[0] < store_end,
            "younger load: the error returned while the older descriptor stored");
  expected.push_back(env.completion(env.next_job, index, 1));
  expected.push_back(env.fault_exact(
                     env.next_job,
                     index + 1,
                     FAULT_READ_SLVERR,
                     rule.hit_address.size() > 0 ? rule.hit_address[0] : 0,
                     1
                     ));
  env.next_job++;
  sys_finish(expected, 150000, "younger load");
  expected.delete();
  env.check_output(older);
  sys_close_unpredicted("younger load");
  env.sample_fault(int'(FAULT_READ_SLVERR));
  env.knobs.set_quiet();
  sys_clean_job("faults_clean_younger");

  check_axil("faults more");
endtask

// Refuse a pooled layer whose nine PEs of two fmaps each open nine pooled words per pixel pair
task automatic sys_illegal_gather();
  hn_tb_directed_pkg::hn_tb_plan plan;
  int cursor;
  cursor = 0;
  plan   = pooled_plan("illegal_18", POOL_MODE_AVG, ACT_MODE_NONE, 3, 3, 2, 2, 1);
  if (!stage_plan(plan, cursor)) return;
  env.mark_counters();
  refuse_plan(plan, int'(FIELD_GATHER), $sformatf("illegal field %0d", FIELD_GATHER));
  env.check_counters($sformatf("illegal field %0d", FIELD_GATHER));
endtask

// Test: an illegal descriptor of every field class of the validation table
task automatic test_faults_fields();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  env.knobs.set_stress(40);

  // Leave out the run limit, which no legal scratchpad reaches, and the cluster outside the
  // build, which only a smaller mesh has
  for (int field = FIELD_MAGIC; field <= FIELD_UNSUPPORTED; field++) begin
    if (field == FIELD_RUN_LIMIT) continue;
    if (field == FIELD_UNSUPPORTED && MESH_DIM == MAX_MESH_DIM) begin
      $display("illegal field %0d: every cluster lies inside the %0dx%0d build, left out", field,
               MESH_DIM, MESH_DIM);
      continue;
    end
    sys_illegal(field);
    sys_clean_job($sformatf("faults_clean_field%0d", field));
  end

  // Nine pooled words for one gather table, on a pooled layer of its own
  sys_illegal_gather();
  sys_clean_job($sformatf("faults_clean_field%0d", FIELD_GATHER));

  // Feeder order that breaks the PE look-ahead
  sys_illegal(FIELD_LOOK_AHEAD);
  sys_clean_job($sformatf("faults_clean_field%0d", FIELD_LOOK_AHEAD));

  // Link into a router that never reads it
  sys_illegal_link();
  sys_clean_job("faults_clean_link");

  // Spilling chain with a second reloading cluster
  sys_illegal_reloaders();
  sys_clean_job("faults_clean_reloaders");
  check_axil("faults fields");
endtask

// Chains of two clusters down every mesh column spill in the first channel pass, and the chain in
// column 0 is reloaded at both of its clusters
task automatic sys_illegal_reloaders();
  hn_tb_directed_pkg::hn_tb_plan plan;
  string what;
  int cursor;
  what   = "two reloading clusters";
  plan   = reload_chain_plan("illegal_reloaders", 2);
  cursor = 0;
  if (!stage_plan(plan, cursor)) return;
  check_plan_refusal(plan, 0, $sformatf("%s: one reloading cluster", what));
  plan.placement[0].reload_in = 1'b1;
  check_plan_refusal(plan, int'(FIELD_ROUTE), what);
  env.flits.enabled = 1'b0;
  env.mark_counters();
  refuse_plan(plan, int'(FIELD_ROUTE), what);
  sys_close_unpredicted(what);
  env.sample_fault(int'(FAULT_ILLEGAL_DESC));
endtask

// Route table whose router (0, 0) also drives its south output, which router (1, 0) does not
// read
task automatic sys_illegal_link();
  hn_tb_conv_case layer_case;
  hn_tb_record_expect_t expected[$];
  hn_tb_legality legality;
  bit [31:0] fields;
  bit [7:0] d[];
  hn_route_t route;
  string what;
  int index;
  what = "illegal link";
  layer_case = new("illegal_link");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  layer_case.build_descriptor(d);
  route = hn_route_t'(sys_get(d, DESC_OFF_ACT_ROUTES, DESC_ROUTE_BYTES));
  route.south = ROUTE_FROM_WEST;
  hn_tb_put(d, DESC_OFF_ACT_ROUTES, 1024'(route), DESC_ROUTE_BYTES);
  route = hn_route_t'(sys_get(d, DESC_OFF_ACT_ROUTES + 4 * DESC_ROUTE_BYTES, DESC_ROUTE_BYTES));
  env.check(
      route.north == ROUTE_NONE && route.south != ROUTE_FROM_NORTH &&
                route.local0 != ROUTE_FROM_NORTH && route.local1 != ROUTE_FROM_NORTH,
      $sformatf("%s: router (1, 0) reads no north input", what));
  legality = new();
  legality.mesh_dim = MESH_DIM;
  fields = legality.broken(d);
  env.check(fields == 32'h1 << FIELD_ROUTE, $sformatf(
            "%s: the rule model finds fields %b", what, fields));
  index = env.ring_tail;
  env.put_descriptor(d);
  env.flits.enabled = 1'b0;
  env.mark_counters();
  env.doorbell();
  expected.push_back(env.fault_exact(env.next_job, index, FAULT_ILLEGAL_DESC, 64'(FIELD_ROUTE), 0));
  env.next_job++;
  sys_finish(expected, 40000, what);
  sys_close_unpredicted(what);
  env.sample_fault(int'(FAULT_ILLEGAL_DESC));
endtask

// Write ABORT once the trigger of a case is seen, and expect one abort record for the job
task automatic sys_abort(int index, string trigger, longint threshold, string what);
  hn_tb_record_expect_t expected[$];
  hn_tb_directed_pkg::hn_tb_buffer_counts buffer;
  longint start_lanes;
  longint start_feeds;
  longint start_posts;
  longint start_spills;
  longint posts_at_abort;
  longint spills_at_abort;
  longint trigger_edge;
  longint start_drains;
  bit fired;
  int waited;
  buffer = hn_tb_directed_pkg::hn_tb_directed_globals::buffer;
  buffer.enabled = 1'b1;
  start_lanes = env.flits.mac_lanes_total;
  start_feeds = hn_tb_globals::probe_transfers("feeder_done");
  start_posts = hn_tb_globals::probe_transfers("post_done");
  start_spills = buffer.sum_of(gb_port_spill(0), gb_port_spill(MESH_DIM - 1));
  start_drains = hn_tb_globals::drain_cycles;
  env.mark_counters();
  env.doorbell();

  // Wait for the trigger
  fired  = 1'b0;
  waited = 0;
  while (!fired && waited < 100000) begin
    @(posedge clk);
    waited++;
    case (trigger)
      "lanes": fired = env.flits.mac_lanes_total - start_lanes >= threshold;
      "feed": fired = hn_tb_globals::probe_transfers("feeder_done") > start_feeds;
      default:
      fired = buffer.sum_of(gb_port_spill(0), gb_port_spill(MESH_DIM - 1)) - start_spills >=
          threshold;
    endcase
  end
  trigger_edge = hn_tb_edge();
  env.check(fired, $sformatf("%s: trigger '%s' seen within 100000 cycles", what, trigger));
  env.axil.write_ok(REG_ABORT, 32'h1);
  posts_at_abort  = hn_tb_globals::probe_transfers("post_done") - start_posts;
  spills_at_abort = buffer.sum_of(gb_port_spill(0), gb_port_spill(MESH_DIM - 1)) - start_spills;
  $display(
      "%s: trigger at edge %0d, abort accepted at edge %0d, %0d lanes, %0d spill words written",
      what, trigger_edge, env.axil.write_accept_edge, env.flits.mac_lanes_total - start_lanes,
      spills_at_abort);
  env.check(posts_at_abort == 0, $sformatf(
            "%s: the abort was accepted before post-processing reported the layer", what));
  expected.push_back(env.fault_exact(env.next_job, index, FAULT_ABORT, 0, 0));
  env.next_job++;
  sys_finish(expected, 60000, what);
  $display("%s: %0d drain cycles without a lane, not counted as stalls", what,
           hn_tb_globals::drain_cycles - start_drains);
  sys_close_unpredicted(what);
  env.sample_fault(int'(FAULT_ABORT));
  buffer.enabled = 1'b0;
  buffer.clear();
endtask

// Test: an abort in the middle of a layer, while a chain drains and while a spill drains
task automatic test_faults_abort();
  hn_tb_conv_case layer_case;
  hn_tb_directed_pkg::hn_tb_plan plan;
  int cursor;
  int index;
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  env.knobs.set_quiet();

  // Abort once the PEs have issued 2000 lanes of a 1x1 layer on every cluster
  layer_case = new("faults_abort");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.flits.enabled = 1'b0;
  index = env.ring_tail;
  env.prepare(layer_case, 0, 1'b0);
  $display("abort mid-layer: %s", layer_case.describe());
  sys_abort(index, "lanes", 2000, "abort mid-layer");
  sys_clean_job("faults_clean_abort");

  // Abort when the feeders finish a layer chained down every mesh column
  cursor = 0;
  plan   = long_run_plan("faults_abort_chain", 64 * MESH_DIM, 8 * MESH_DIM, 4, 1'b0);
  plan.build_long_run(env.rng, MESH_DIM, 1, MESH_DIM, 4, 0);
  if (stage_plan(plan, cursor)) begin
    env.flits.enabled = 1'b0;
    index = env.ring_tail;
    submit_plan(plan, 1'b1, 1'b1, 1'b1);
    $display("abort in chain drain: chain of %0d clusters, 4 outputs", MESH_DIM);
    sys_abort(index, "feed", 0, "abort in chain drain");
  end
  sys_clean_job("faults_clean_abort_chain");

  // Abort after the first spill words of a layer of two channel passes have reached the buffer
  cursor = 0;
  plan   = pointwise_plan("faults_abort_spill", 4, 128, 8 * MESH_DIM * MESH_DIM);
  plan.fill(env.rng, 1'b0, 12, 18);
  plan.model.run();
  plan.build_long_run(env.rng, 1, 2, MESH_DIM, 4, MESH_DIM);
  if (stage_plan(plan, cursor)) begin
    env.flits.enabled = 1'b0;
    index = env.ring_tail;
    submit_plan(plan, 1'b1, 1'b1, 1'b1);
    $display("abort in spill drain: %0d spill words a cluster and pass",
             int'(plan.mapping.spill_words));
    sys_abort(index, "spill", 4, "abort in spill drain");
  end
  sys_clean_job("faults_clean_abort_spill");
  check_axil("faults abort");
endtask

// Test: store then load of one range, semaphores with a weight change, full completion queue
task automatic test_host();
  hn_tb_conv_case producer;
  hn_tb_conv_case consumer;
  hn_tb_conv_case guarded;
  hn_tb_conv_case queued[3];
  hn_tb_record_expect_t expected[$];
  hn_record_t record;
  bit [7:0] d[];
  bit [7:0] old_stream[];
  bit [31:0] value;
  hn_desc_flags_t flags;
  longint store_end;
  longint load_start;
  longint set_edge;
  longint unsigned sem_area;
  longint unsigned wait_address;
  longint unsigned signal_address;
  longint polls[$];
  longint start_lanes;
  int index;
  env.knobs.set_stress(40);
  env.configure(8, 2);
  env.knobs.log_enable = 1'b1;

  // Three jobs into a completion queue of two entries
  for (int j = 0; j < 3; j++) begin
    queued[j] = sys_small_case($sformatf("host_queue_%0d", j), 150);
    env.prepare(queued[j], 0, 1'b0);
    queued[j].predict_flits(env.flits);
  end
  env.mark_counters();
  env.axil.write_ok(REG_DOORBELL, 32'd1);
  env.axil.write_ok(REG_DOORBELL, 32'd2);
  env.axil.write_ok(REG_DOORBELL, 32'd3);
  env.wait_records(2, 150000, sys_reached);
  env.check(sys_reached, "full queue: two records");
  repeat (3000) @(posedge clk);
  env.axil.read_ok(REG_CQ_TAIL, value);
  env.check(value[15:0] == 16'd2, $sformatf("full queue: CQ_TAIL %0d while full", value[15:0]));
  env.axil.read_ok(REG_STATUS, value);
  env.check(!value[STATUS_IDLE_BIT], $sformatf("full queue: STATUS %h not idle", value));
  record = env.record_at(0);
  env.check(
      record.kind == RECORD_COMPLETION && record.job == 0 && record.ring_index == 0 &&
                  record.descriptors == 1,
      $sformatf(
      "full queue: record 0 kind %0d job %0d ring %0d descriptors %0d",
      record.kind,
      record.job,
      record.ring_index,
      record.descriptors
      ));
  env.cq_head = 1;
  env.axil.write_ok(REG_CQ_HEAD, 32'd1);
  env.wait_records(2, 100000, sys_reached);
  env.check(sys_reached, "full queue: third record after one entry is freed");
  env.next_job = 3;
  expected.push_back(env.completion(1, 1, 1));
  expected.push_back(env.completion(2, 2, 1));
  repeat (100) @(posedge clk);
  env.check_records(expected, "full queue");
  expected.delete();
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, "full queue");
  foreach (queued[j]) env.check_output(queued[j]);
  env.check_flits("full queue");
  env.check_bus("full queue");
  env.check_idle("full queue");
  env.check_counters("full queue");
  // Producer stores a tile that the younger consumer loads from the same memory range
  producer = new("host_producer");
  producer.set_directed(MESH_DIM);
  producer.fill(env.rng);
  consumer = new("host_consumer");
  consumer.set_directed(MESH_DIM);
  consumer.fill(env.rng);
  foreach (consumer.model.activation[i]) consumer.model.activation[i] = producer.model.result[i];
  consumer.model.run();
  sys_refresh_input(consumer);
  env.prepare(producer, 0, 1'b1);
  env.prepare_place(consumer, 1024, 1'b1);
  consumer.input_address = producer.output_address;
  consumer.input_pitch = producer.output_pitch;
  consumer.input_xfer_variant = 0;
  env.prepare_finish(consumer);
  env.memory.poison(producer.output_address - 8, int'(producer.height * producer.output_pitch) + 16,
                    8'hEE);
  producer.predict_flits(env.flits);
  consumer.predict_flits(env.flits);
  env.knobs.clear_logs();
  env.mark_counters();
  env.doorbell();
  expected.push_back(env.completion(env.next_job, env.ring_tail - 1, 2));
  env.next_job++;
  sys_finish(expected, 120000, "store then load");
  expected.delete();
  env.check_output(producer);
  env.check_output(consumer);
  store_end  = env.knobs.last_edge(2, producer.output_address, sys_output_end(producer));
  load_start = env.knobs.first_edge(0, producer.output_address, sys_output_end(producer));
  $display("store then load: last store response at %0d, first load read at %0d", store_end,
           load_start);
  env.check(store_end > 0 && load_start > store_end,
            "store then load: the load waits for the store's last write response");
  env.check_flits("store then load");
  env.check_bus("store then load");
  env.check_counters("store then load");

  // Semaphore wait while the weights change in memory, then a signal after the store
  env.knobs.set_quiet();
  sem_area = (env.arena + 4095) & ~64'(4095);
  env.arena = sem_area + 4096;
  wait_address = sem_area + 64'h24;
  signal_address = sem_area + 64'h104;
  env.memory.write32(wait_address, 32'h0);
  env.memory.poison(signal_address - 16, 36, 8'h5A);
  env.knobs.add_window(signal_address, signal_address + 4);
  guarded = new("host_semaphore");
  guarded.set_directed(MESH_DIM);
  guarded.fill(env.rng);
  env.prepare_place(guarded, 0, 1'b0);
  guarded.write_memory(env.memory);
  guarded.build_descriptor(d);
  flags = hn_desc_flags_t'(sys_get(d, DESC_OFF_FLAGS, 4));
  flags.sem_wait = 1'b1;
  flags.sem_signal = 1'b1;
  hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
  hn_tb_put(d, DESC_OFF_SEM_WAIT_ADDR, 1024'(wait_address), 8);
  hn_tb_put(d, DESC_OFF_SEM_WAIT_VALUE, 1024'(32'h1234_5678), 4);
  hn_tb_put(d, DESC_OFF_SEM_SIGNAL_VALUE, 1024'(32'hCAFE_0001), 4);
  hn_tb_put(d, DESC_OFF_SEM_SIGNAL_ADDR, 1024'(signal_address), 8);
  index = env.ring_tail;
  env.put_descriptor(d);
  env.knobs.add_window(guarded.output_address, sys_output_end(guarded));
  env.knobs.clear_logs();
  env.mark_counters();
  start_lanes = env.flits.mac_lanes_total;
  env.doorbell();
  repeat (1500) @(posedge clk);
  env.knobs.event_edges(0, wait_address, wait_address + 4, polls);
  $display("semaphore: %0d polls in 1500 cycles", polls.size());
  env.check(polls.size() >= 2, "semaphore: the wait address is polled");
  for (int i = 1; i < polls.size(); i++) begin
    env.check(polls[i] - polls[i-1] >= SEM_POLL_INTERVAL, $sformatf(
              "semaphore: polls %0d cycles apart", polls[i] - polls[i-1]));
  end
  env.check(env.flits.mac_lanes_total == start_lanes && env.knobs.event_count(
            0, guarded.weight_address, guarded.weight_address + guarded.weight_stream.size()
            ) == 0 && env.knobs.event_count(0, guarded.input_address, sys_input_end(guarded)) == 0,
            "semaphore: no load, weight read or product before the semaphore is set");

  // New weights of the same stream length, then set the semaphore
  old_stream = guarded.weight_stream;
  foreach (guarded.model.weight[i]) guarded.model.weight[i] = byte'(env.rng.range(-128, 127));
  guarded.model.run();
  guarded.build_weights(env.rng);
  env.check(guarded.weight_stream.size() == old_stream.size(),
            "semaphore: new weight stream of the same length");
  env.memory.write_array(guarded.weight_address, guarded.weight_stream);
  env.check_mapping(guarded, d);
  guarded.dump($sformatf("%s/%s.txt", env.dump_dir, guarded.name));
  env.dumps++;
  guarded.predict_flits(env.flits);
  set_edge = hn_tb_edge();
  env.memory.write32(wait_address, 32'h1234_5678);
  expected.push_back(env.completion(env.next_job, index, 1));
  env.next_job++;
  sys_finish(expected, 80000, "semaphore");
  expected.delete();
  env.check_output(guarded);
  env.check(env.knobs.first_edge(
            0, guarded.weight_address, guarded.weight_address + guarded.weight_stream.size()
            ) > set_edge, "semaphore: weights read only after the semaphore is set");
  value = env.memory.read32(signal_address);
  env.check(value == 32'hCAFE_0001 && env.memory.read32(signal_address - 4
            ) == 32'h5A5A_5A5A && env.memory.read32(signal_address + 4) == 32'h5A5A_5A5A, $sformatf(
            "semaphore: signal word %h, neighbours kept", value));
  store_end = env.knobs.last_edge(2, guarded.output_address, sys_output_end(guarded));
  env.check(env.knobs.first_edge(1, signal_address, signal_address + 4) > store_end,
            "semaphore: signal written after the store's last write response");
  env.check_flits("semaphore");
  env.check_bus("semaphore");
  env.check_counters("semaphore");

  check_axil("host");
endtask

// Mutations whose legal values change nothing or only what the model follows
typedef enum int {
  MUTATE_MAGIC,
  MUTATE_WEIGHT_ADDRESS,
  MUTATE_WEIGHT_BYTES,
  MUTATE_WAIT,
  MUTATE_SIGNAL,
  MUTATE_XFER,
  MUTATE_SHAPE,
  MUTATE_ACTIVATION,
  MUTATE_REGION,
  MUTATE_MAPPING,
  MUTATE_ROUTE,
  MUTATE_FEEDER,
  MUTATE_PLACEMENT,
  MUTATE_KINDS
} sys_mutation_e;

// Change one field of a legal descriptor; returns a description, or "" when the
// change is legal but has an effect the model does not follow
function automatic string sys_mutate(hn_tb_conv_case layer_case, ref bit [7:0] d[],
                                     input longint unsigned sem_area, output bit modeled);
  hn_desc_flags_t flags;
  hn_layer_t layer;
  hn_mapping_t mapping;
  hn_xfer_t xfer;
  hn_route_t route;
  hn_feeder_prog_t feeder;
  hn_placement_t placement;
  sys_mutation_e kind;
  string text;
  int pick;
  int offset;
  modeled = 1'b0;
  flags = hn_desc_flags_t'(sys_get(d, DESC_OFF_FLAGS, 4));
  layer = hn_layer_t'(sys_get(d, DESC_OFF_LAYER, 64));
  mapping = hn_mapping_t'(sys_get(d, DESC_OFF_MAPPING, 128));
  kind = sys_mutation_e'(env.rng.range(0, MUTATE_KINDS - 1));
  case (kind)
    MUTATE_MAGIC: begin
      flags.magic = env.rng.chance(20) ? DESC_MAGIC : 8'(env.rng.range(0, 255));
      modeled = 1'b1;
      text = $sformatf("magic %h", flags.magic);
    end
    MUTATE_WEIGHT_ADDRESS: begin
      longint unsigned address;
      address = longint'(sys_get(d, DESC_OFF_WEIGHT_ADDR, 8));
      pick = env.rng.range(0, 2);
      if (pick == 0) address += 8 * env.rng.range(1, 1);
      else if (pick == 1) address += env.rng.range(1, 7);
      else address = SYS_ADDRESS_LIMIT - 16;
      hn_tb_put(d, DESC_OFF_WEIGHT_ADDR, 1024'(address), 8);
      text = $sformatf("weight address %h", address);
    end
    MUTATE_WEIGHT_BYTES: begin
      int bytes;
      bytes = int'(sys_get(d, DESC_OFF_WEIGHT_BYTES, 4));
      pick  = env.rng.range(0, 2);
      bytes = pick == 0 ? 0 : bytes + (pick == 1 ? 8 : env.rng.range(1, 7));
      hn_tb_put(d, DESC_OFF_WEIGHT_BYTES, 1024'(bytes), 4);
      text = $sformatf("weight bytes %0d", bytes);
    end
    MUTATE_WAIT: begin
      longint unsigned address;
      address = env.rng.chance(10) ? SYS_ADDRESS_LIMIT - 2 : sem_area + env.rng.range(0, 63);
      flags.sem_wait = 1'b1;
      hn_tb_put(d, DESC_OFF_SEM_WAIT_ADDR, 1024'(address), 8);
      hn_tb_put(d, DESC_OFF_SEM_WAIT_VALUE, 1024'(env.memory.read32(address)), 4);
      modeled = 1'b1;
      text = $sformatf("semaphore wait at %h", address);
    end
    MUTATE_SIGNAL: begin
      longint unsigned address;
      address = env.rng.chance(10) ? SYS_ADDRESS_LIMIT - 2 : sem_area + 256 + env.rng.range(0, 63);
      flags.sem_signal = 1'b1;
      hn_tb_put(d, DESC_OFF_SEM_SIGNAL_ADDR, 1024'(address), 8);
      hn_tb_put(d, DESC_OFF_SEM_SIGNAL_VALUE, 1024'(32'h5EED_0000 + env.rng.range(0, 255)), 4);
      modeled = 1'b1;
      text = $sformatf("semaphore signal at %h", address);
    end
    MUTATE_XFER: begin
      int section;
      int offsets [3];
      offsets = '{DESC_OFF_XFER_INPUT, DESC_OFF_XFER_PARAM, DESC_OFF_XFER_STORE};
      section = env.rng.range(0, 2);
      offset = offsets[section];
      xfer = hn_xfer_t'(sys_get(d, offset, DESC_XFER_BYTES));
      pick = env.rng.range(0, 6);
      case (pick)
        0: xfer.run_bytes += 16'(env.rng.range(1, 7));
        1: xfer.count1 = '0;
        2: xfer.count2 = '0;
        3: xfer.count3 = '0;
        4: xfer.address += 64'(env.rng.range(1, 7));
        5: xfer.region.row_count = 12'(xfer.region.row_count / 2);
        default: xfer.address = SYS_ADDRESS_LIMIT - 64;
      endcase
      hn_tb_put(d, offset, 1024'(xfer), DESC_XFER_BYTES);
      text = $sformatf("transfer at %h change %0d", offset, pick);
    end
    MUTATE_SHAPE: begin
      pick = env.rng.range(0, 5);
      case (pick)
        0: layer.kind = hn_layer_kind_e'(8'(env.rng.range(2, 255)));
        1: layer.filter_rows = env.rng.chance(30) ? 8'd0 : 8'(env.rng.range(4, 255));
        2: layer.filter_cols = env.rng.chance(30) ? 8'd0 : 8'(env.rng.range(4, 255));
        3: layer.stride = env.rng.chance(30) ? 8'd0 : 8'(env.rng.range(3, 255));
        4: layer.int4 = 8'(env.rng.range(2, 255));
        default: layer.pool_mode = hn_pool_mode_e'(8'(env.rng.range(3, 255)));
      endcase
      text = $sformatf("layer shape change %0d", pick);
    end
    MUTATE_ACTIVATION: begin
      layer.act_mode =
          hn_act_mode_e'(8'(env.rng.chance(50) ? env.rng.range(0, 2) : env.rng.range(3, 255)));
      layer.act_max = 8'(env.rng.range(0, 255));
      if (int'(layer.act_mode) <= 2) begin
        layer_case.act_mode = int'(layer.act_mode);
        layer_case.act_max = int'($signed(layer.act_max));
        layer_case.model.act_mode = layer_case.act_mode;
        layer_case.model.act_max = layer_case.act_max;
        layer_case.model.run();
      end
      modeled = 1'b1;
      text = $sformatf("activation %0d max %0d", layer.act_mode, $signed(layer.act_max));
    end
    MUTATE_REGION: begin
      hn_region_t region;
      int which;
      which = env.rng.range(0, 2);
      region = which == 0 ? layer.input_region : (which == 1 ? layer.output_region :
                                                     layer.param_region);
      pick = env.rng.range(0, 3);
      case (pick)
        0: region.row_count = '0;
        1: region.row_count = 12'(region.row_count / 2);
        2: region.base_row = GB_ROW_W'(GB_ROWS - 1);
        default: begin
          region.bank_log2  = 2'd3;
          region.first_bank = GB_BANK_W'(env.rng.range(1, 7));
        end
      endcase
      if (which == 0) layer.input_region = region;
      else if (which == 1) layer.output_region = region;
      else layer.param_region = region;
      text = $sformatf("region %0d change %0d", which, pick);
    end
    MUTATE_MAPPING: begin
      pick = env.rng.range(0, 5);
      case (pick)
        0: mapping.channels_per_flit = 8'(env.rng.range(0, 16));
        1: mapping.group_log2 = 8'(env.rng.range(0, 4));
        2: mapping.filters = 8'(env.rng.range(0, 31));
        3: mapping.pe_col_enable = 8'(env.rng.range(0, 15));
        4: mapping.chain_end_rows = 8'(env.rng.range(0, 15));
        default: mapping.out_ch_pass_step = 16'(env.rng.range(0, 64));
      endcase
      text = $sformatf("mapping change %0d", pick);
    end
    MUTATE_ROUTE: begin
      int router;
      int output_index;
      bit weights;
      router = env.rng.range(0, 15);
      weights = env.rng.chance(50);
      offset = (weights ? DESC_OFF_WEIGHT_ROUTES : DESC_OFF_ACT_ROUTES) + router * 4;
      route = hn_route_t'(sys_get(d, offset, 4));
      output_index = env.rng.range(0, ROUTER_OUTPUTS - 1);
      route[3*output_index+:3] = 3'(env.rng.range(1, 7));
      hn_tb_put(d, offset, 1024'(route), 4);
      text = $sformatf("%s route %0d output %0d", weights ? "weight" : "activation", router,
                       output_index);
    end
    MUTATE_FEEDER: begin
      pick = env.rng.range(0, 7);
      offset = DESC_OFF_FEEDERS + pick * DESC_FEEDER_BYTES;
      feeder = hn_feeder_prog_t'(sys_get(d, offset, DESC_FEEDER_BYTES));
      feeder.enable = 1'b1;
      case (env.rng.range(
          0, 4
      ))
        0: feeder.count0 = '0;
        1: feeder.count1 = '0;
        2: feeder.count2 = '0;
        3: feeder.count3 = '0;
        default: feeder.base = 16'(env.rng.range(4096, 65535));
      endcase
      hn_tb_put(d, offset, 1024'(feeder), DESC_FEEDER_BYTES);
      text = $sformatf("feeder %0d", pick);
    end
    default: begin
      pick = env.rng.range(0, 15);
      offset = DESC_OFF_PLACEMENT + pick * 4;
      placement = hn_placement_t'(sys_get(d, offset, 4));
      placement.lcol = 8'(placement.lcol + env.rng.range(1, 3));
      hn_tb_put(d, offset, 1024'(placement), 4);
      text = $sformatf("placement %0d lcol %0d", pick, placement.lcol);
    end
  endcase
  hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
  hn_tb_put(d, DESC_OFF_LAYER, 1024'(layer), 64);
  hn_tb_put(d, DESC_OFF_MAPPING, 1024'(mapping), 128);
  return text;
endfunction

// Test: descriptors with one field changed, refused with a named field or bit-exact
task automatic test_mutate(int count);
  hn_tb_legality legality;
  longint unsigned sem_area;
  int refused;
  int completed;
  int several;
  int skipped;
  env.knobs.set_quiet();
  env.configure(8, 16);
  env.knobs.log_enable = 1'b1;
  legality = new();
  legality.mesh_dim = MESH_DIM;
  sem_area = (env.arena + 4095) & ~64'(4095);
  env.arena = sem_area + 4096;
  for (int i = 0; i < 64; i++) env.memory.write32(sem_area + 4 * i, env.rng.next32());
  env.knobs.add_window(sem_area + 256, sem_area + 512);
  refused   = 0;
  completed = 0;
  several   = 0;
  skipped   = 0;
  for (int n = 0; n < count; n++) begin
    hn_tb_conv_case layer_case;
    hn_tb_record_expect_t expected[$];
    bit [7:0] d[];
    bit [31:0] fields;
    bit modeled;
    string text;
    string what;
    int index;
    int tries;
    bit fitting;
    what  = $sformatf("mutant %0d", n);

    // Draw until the change breaks the rule of exactly one field, or is legal with an effect the
    // model follows. Validation names any one of several broken fields, so a change that breaks
    // more than one is drawn again, and every refusal then has one predicted field.
    tries = 0;
    do begin
      layer_case = new($sformatf("mutate_%0d", n));
      layer_case.choose(env.rng, MESH_DIM, 150);
      layer_case.fill(env.rng);
      env.prepare_place(layer_case, 0, 1'b0);
      layer_case.build_descriptor(d);
      text   = sys_mutate(layer_case, d, sem_area, modeled);
      fields = legality.broken(d);
      tries++;
      if ($countones(fields) > 1) begin
        $display("%s: %s breaks fields %b, drawn again", what, text, fields);
        several++;
      end
      fitting = $countones(fields) == 1 || (fields == 0 && modeled);
    end while (!fitting && tries < 50);
    if (!fitting) begin
      $display("%s: no fitting change in %0d draws, skipped", what, tries);
      skipped++;
      continue;
    end
    layer_case.write_memory(env.memory);
    index = env.ring_tail;
    env.put_descriptor(d);
    env.knobs.add_window(layer_case.output_address, sys_output_end(layer_case));
    $display("%s: %s, %s, broken fields %b", what, layer_case.describe(), text, fields);
    env.mark_counters();
    if (fields == 0) begin
      env.check_mapping(layer_case, d);
      layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
      env.dumps++;
      layer_case.predict_flits(env.flits);
      env.doorbell();
      expected.push_back(env.completion(env.next_job, index, 1));
      env.next_job++;
      sys_finish(expected, 60000, what);
      env.check_output(layer_case);
      env.check_flits(what);
      env.check_bus(what);
      env.check_counters(what);
      completed++;
    end else begin
      hn_record_t record;
      bit reached;
      int predicted;
      predicted = $clog2(fields);
      env.flits.enabled = 1'b0;
      env.doorbell();
      env.wait_records(1, 60000, reached);
      env.check(reached, $sformatf("%s: record within 60000 cycles", what));
      if (!reached) env.report_state(what);
      record = env.record_at(env.cq_head);
      env.check(
          record.kind == RECORD_FAULT && record.code == FAULT_ILLEGAL_DESC &&
                      record.detail == predicted && record.detail_hi == 0,
          $sformatf(
          "%s: refused with field %0d (code %0d), rule model predicts field %0d",
          what,
          record.detail,
          record.code,
          predicted
          ));
      expected.push_back(env.fault_exact(
                         env.next_job, index, FAULT_ILLEGAL_DESC, longint'(record.detail), 0));
      env.next_job++;
      repeat (100) @(posedge clk);
      env.check_records(expected, what);
      env.clear_irq(32'h1 << IRQ_FAULT_BIT, what);
      env.check_idle(what);
      sys_close_unpredicted(what);
      refused++;
      sys_clean_job($sformatf("mutate_clean_%0d", n));
    end
  end
  $display("mutate: %0d refused, %0d completed, %0d skipped, %0d draws broke several fields",
           refused, completed, skipped, several);
  check_axil("mutate");
endtask
