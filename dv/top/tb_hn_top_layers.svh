// Directed layer tests

// Read one 64-bit counter, low half first
task automatic read_counter(logic [AXIL_ADDR_W-1:0] low_address, output longint value);
  bit [31:0] lo;
  bit [31:0] hi;
  env.axil.read_ok(low_address, lo);
  env.axil.read_ok(low_address + 4, hi);
  value = longint'({hi, lo});
endtask

// Fields that the testbench's rule model finds broken in the last plan submitted
bit [31:0] plan_broken;

// Append one descriptor of a plan with the chosen sections
task automatic submit_plan(hn_tb_directed_pkg::hn_tb_plan plan, bit load, bit compute, bit store);
  bit [7:0] descriptor[];
  hn_tb_legality legality;
  plan.load_input = load;
  plan.load_param = load;
  plan.compute = compute;
  plan.store = store;
  plan.input_xfer = plan.input_transfer(
      plan.model.pad_top,
      int'(plan.layer.in_height) - plan.model.in_height - plan.model.pad_top,
      plan.model.pad_left
  );
  plan.param_xfer = plan.param_transfer();
  plan.store_xfer = plan.store_transfer();
  plan.build_descriptor(descriptor);

  // Run the rule model over the descriptor before the design sees it
  legality = new();
  legality.mesh_dim = MESH_DIM;
  plan_broken = legality.broken(descriptor);
  if (plan_broken != 0) $display("%s: the rule model finds fields %b", plan.name, plan_broken);
  env.put_descriptor(descriptor);
endtask

// Ring the doorbell for the descriptors appended since first_index and check the record
task automatic finish_job(int first_index, int count, int limit, string what, output bit seen);
  hn_tb_record_expect_t expected[$];
  env.doorbell();
  env.wait_irq(limit, seen);
  env.check(seen, $sformatf("%s: interrupt within %0d cycles", what, limit));
  if (!seen) begin
    env.flits.report_pending();
    return;
  end
  expected.push_back(env.completion(env.next_job, (first_index + count - 1) % 65536, count));
  env.next_job++;
  env.check_records(expected, what);
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, what);
endtask

// Check a plan's mapping in software before the design sees it
function automatic bit plan_ready(hn_tb_directed_pkg::hn_tb_plan plan);
  int errors;
  plan.interpret();
  errors = plan.compare();
  env.check(errors == 0, $sformatf(
            "%s: mapping check agrees with the model (%0d errors, %0d products)",
            plan.name,
            errors,
            plan.products
            ));
  if (env.dump_enable) begin
    plan.dump($sformatf("%s/%s.txt", env.dump_dir, plan.name));
    env.dumps++;
  end
  return errors == 0;
endfunction

function automatic void check_plan_output(hn_tb_directed_pkg::hn_tb_plan plan);
  int errors;
  errors = plan.check_output(env.memory, 10);
  env.check(errors == 0, $sformatf("%s: output bit-exact (%0d byte errors)", plan.name, errors));
endfunction

// Depthwise layer description for the reference model
function automatic hn_tb_directed_pkg::hn_tb_plan depthwise_plan(string name, int height, int width,
                                                                 int channels, int stride, int pad);
  hn_tb_directed_pkg::hn_tb_plan plan;
  plan = new(name, MESH_DIM);
  plan.model = new();
  plan.model.kind = KIND_DEPTHWISE;
  plan.model.in_height = height;
  plan.model.in_width = width;
  plan.model.in_channels = channels;
  plan.model.out_channels = channels;
  plan.model.filter_rows = 3;
  plan.model.filter_cols = 3;
  plan.model.stride = stride;
  plan.model.pad_top = pad;
  plan.model.pad_left = pad;
  plan.model.out_height = (height + 2 * pad - 3) / stride + 1;
  plan.model.out_width = (width + 2 * pad - 3) / stride + 1;
  plan.model.act_mode = ACT_MODE_RELU;
  plan.model.act_max = 0;
  plan.model.pool_mode = POOL_MODE_NONE;
  plan.model.residual_enable = 1'b0;
  return plan;
endfunction

// Test: MAC-active of the 28x28x64 depthwise 3x3 layer with its tensors resident
task automatic test_depthwise_perf();
  hn_tb_directed_pkg::hn_tb_plan plan;
  hn_tb_directed_pkg::hn_tb_buffer_counts buffer;
  hn_tb_perf_pkg::hn_tb_pass_counts passes;
  int pass_pairs;
  int clusters;
  int errors;
  int cursor;
  int output_cursor;
  int first_index;
  bit seen;
  longint cycles;
  longint macs;
  longint stalls;
  longint accesses;
  longint first_read;
  longint last_write;
  longint window;
  longint products;
  longint start_lanes;
  longint lanes;
  real ratio;
  env.knobs.set_quiet();
  env.configure(8, 16);
  buffer = hn_tb_directed_pkg::hn_tb_directed_globals::buffer;

  // Layer, mapping and tensors
  plan   = depthwise_plan("depthwise_perf", 28, 28, 64, 1, 1);
  plan.fill(env.rng, 1'b0, 8, 14);
  plan.model.run();
  plan.build_depthwise(env.rng, 4, 2, 1'b0);
  cursor = 0;
  output_cursor = 0;
  if ($test$plusargs("shared_banks")) plan.place_regions(cursor);
  else plan.place_split_regions(cursor, output_cursor, $test$plusargs("param_with_input"));
  plan.place_memory(env.arena);
  plan.write_memory(env.memory);
  env.knobs.add_window(plan.output_address - 64,
                       plan.output_address + plan.model.out_height * plan.output_pitch + 64);
  if (!plan_ready(plan)) return;
  products = longint'(plan.model.out_height) * plan.model.out_width * plan.model.out_channels * 9;
  $display("depthwise perf: %0d products, %0d passes, %0d weight bytes", products,
           plan.mapping.passes, plan.weight_stream.size());

  // Pairs that each cluster sends in one pass
  clusters = $countones(plan.mapping.cluster_enable);
  pass_pairs = plan.model.out_height * plan.model.out_width * plan.model.out_channels / 2
      / (clusters * int'(plan.mapping.passes));
  passes = new();
  hn_tb_perf_pkg::hn_tb_perf_globals::counts = passes;

  // Job 0: input with its zero border, and parameters
  first_index = env.ring_tail;
  submit_plan(plan, 1'b1, 1'b0, 1'b0);
  finish_job(first_index, 1, 100000, "depthwise perf load", seen);
  if (!seen) return;

  // Job 1: the layer alone, counted from the doorbell to the interrupt
  plan.predict_flits(env.flits);
  start_lanes = env.flits.mac_lanes_total;
  first_index = env.ring_tail;
  submit_plan(plan, 1'b0, 1'b1, 1'b0);
  env.axil.write_ok(REG_COUNTER_CTRL, 32'h1);
  buffer.clear();
  buffer.enabled = 1'b1;
  passes.enabled = 1'b1;
  finish_job(first_index, 1, 60000, "depthwise perf layer", seen);
  buffer.enabled = 1'b0;
  passes.enabled = 1'b0;
  env.axil.write_ok(REG_COUNTER_CTRL, 32'h2);
  if (!seen) return;
  read_counter(REG_CYCLES_LO, cycles);
  read_counter(REG_MAC_ACTIVE_LO, macs);
  read_counter(REG_STALL_LO, stalls);
  read_counter(REG_GB_ACCESS_LO, accesses);
  env.axil.write_ok(REG_COUNTER_CTRL, 32'h0);
  lanes = env.flits.mac_lanes_total - start_lanes;

  // First flit to last output word, taken at the buffer ports
  first_read =
      buffer.first_of(gb_port_feeder(MESH_DIM, 0), gb_port_feeder(MESH_DIM, 2 * MESH_DIM - 1));
  last_write =
      buffer.last_of(gb_port_post_write(MESH_DIM, 0), gb_port_post_write(MESH_DIM, MESH_DIM - 1));
  window = last_write - first_read + 1;
  ratio = window > 0 ? real'(products) / (512.0 * real'(window)) : 0.0;
  $display(
      "depthwise perf: first feeder read at %0d, last output write at %0d, %0d cycles, MAC-active %0.1f%% against the 40%% target (at most 2205 cycles)",
      first_read, last_write, window, 100.0 * ratio);
  $display(
      "depthwise perf: doorbell to interrupt CYCLES %0d MAC_ACTIVE %0d STALL %0d GB_ACCESS %0d",
      cycles, macs, stalls, accesses);
  $display(
      "depthwise perf: buffer accesses feeders %0d, output writes %0d, parameter reads %0d",
      buffer.sum_of(gb_port_feeder(MESH_DIM, 0), gb_port_feeder(MESH_DIM, 2 * MESH_DIM - 1)),
      buffer.sum_of(gb_port_post_write(MESH_DIM, 0), gb_port_post_write(MESH_DIM, MESH_DIM - 1)),
      buffer.sum_of(gb_port_post_read(MESH_DIM, 0), gb_port_post_read(MESH_DIM, MESH_DIM - 1)));
  buffer.report("depthwise perf");
  $display("depthwise perf: output stages sent %0.1f psums a cycle over the %0d-cycle window",
           window > 0 ? 2.0 * real'(buffer.total_of(buffer.out_pairs)) / real'(window) : 0.0,
           window);
  $display("depthwise perf: %0d clusters, %0d pairs each in each pass", clusters, pass_pairs);
  errors = passes.report("depthwise perf", int'(plan.mapping.passes), pass_pairs);
  env.check(errors == 0 && passes.last_write - passes.first_feed + 1 == window, $sformatf(
            "depthwise perf: pass-change counts cover the %0d-cycle window (%0d cycles from edge %0d)",
            window,
            passes.last_write - passes.first_feed + 1,
            passes.first_feed
            ));
  env.check(macs == products && lanes == products, $sformatf(
            "depthwise perf: MAC_ACTIVE %0d and the PE lanes %0d equal the %0d products",
            macs,
            lanes,
            products
            ));
  env.check(accesses == buffer.total, $sformatf(
            "depthwise perf: GB_ACCESS %0d equals the accesses counted at the buffer ports %0d",
            accesses,
            buffer.total
            ));
  env.check(window > 0, "depthwise perf: the buffer ports saw a feeder read and an output write");
  env.check(window <= 2205, "depthwise perf: first flit to last output word within 2205 cycles");
  env.check_flits("depthwise perf");

  // Job 2: store the result
  first_index = env.ring_tail;
  submit_plan(plan, 1'b0, 1'b0, 1'b1);
  finish_job(first_index, 1, 100000, "depthwise perf store", seen);
  if (!seen) return;
  check_plan_output(plan);
  env.check_bus("depthwise perf");
  env.check_idle("depthwise perf");
  check_axil("depthwise perf");
endtask

// Pointwise long-row layer description for the reference model
function automatic hn_tb_directed_pkg::hn_tb_plan pointwise_plan(string name, int pixels,
                                                                 int in_channels, int out_channels);
  hn_tb_directed_pkg::hn_tb_plan plan;
  plan = new(name, MESH_DIM);
  plan.model = new();
  plan.model.kind = KIND_CONV;
  plan.model.in_height = 1;
  plan.model.in_width = pixels;
  plan.model.in_channels = in_channels;
  plan.model.out_channels = out_channels;
  plan.model.filter_rows = 1;
  plan.model.filter_cols = 1;
  plan.model.stride = 1;
  plan.model.pad_top = 0;
  plan.model.pad_left = 0;
  plan.model.out_height = 1;
  plan.model.out_width = pixels;
  plan.model.act_mode = ACT_MODE_RELU;
  plan.model.act_max = 0;
  plan.model.pool_mode = POOL_MODE_NONE;
  plan.model.residual_enable = 1'b0;
  return plan;
endfunction

// One layer of the mode sequence: grouped, broadcast, unicast, interleaved activations or
// interleaved weights
function automatic hn_tb_directed_pkg::hn_tb_plan mode_plan(int mode, int index);
  hn_tb_directed_pkg::hn_tb_plan plan;
  string names[5] = '{"grouped", "reuse", "bandwidth", "interleaved", "interleaved_weights"};
  string name;
  name = $sformatf("modes_%0d_%s", index, names[mode]);
  unique case (mode)
    0: plan = pointwise_plan(name, MESH_DIM * 8, 16, 16 * MESH_DIM);
    1: plan = pointwise_plan(name, 16, 16, 8 * MESH_DIM * MESH_DIM);
    2: plan = pointwise_plan(name, 2 * MESH_DIM * 32, 8, 8);
    3: plan = pointwise_plan(name, 2 * MESH_DIM * 8, 8, 8 * MESH_DIM);
    default: plan = pointwise_plan(name, MESH_DIM * (MESH_DIM / 2) * 8, 8, 32);
  endcase
  plan.fill(env.rng, 1'b0, 10, 16);
  plan.model.run();
  unique case (mode)
    0: plan.build_grouped(env.rng, 8);
    1: plan.build_broadcast(env.rng, 2);
    2: plan.build_unicast(env.rng, 8);
    3: plan.build_interleaved(env.rng, 8);
    default: plan.build_interleaved_weights(env.rng, 8);
  endcase
  return plan;
endfunction

// Test: back-to-back layers that change the delivery mode of both networks
task automatic test_modes();
  hn_tb_directed_pkg::hn_tb_plan plans[$];
  hn_tb_directed_pkg::hn_tb_buffer_counts buffer;
  int layer_modes[7] = '{0, 1, 2, 3, 1, 4, 2};
  string names[5] = '{
      "grouped multicast",
      "high reuse",
      "high bandwidth",
      "interleaved multicast",
      "grouped activations, interleaved weights"
  };
  longint reads[$];
  longint writes[$];
  int cursor;
  int first_index;
  int read_index;
  int write_index;
  longint previous_read;
  int unicast_packets;
  int broadcast_packets;
  bit seen;
  env.knobs.set_quiet();
  env.configure(16, 16);
  buffer = hn_tb_directed_pkg::hn_tb_directed_globals::buffer;

  // Plans with their own regions, so that every load can overlap the layer before
  cursor = 0;
  foreach (layer_modes[i]) begin
    hn_tb_directed_pkg::hn_tb_plan plan;
    plan = mode_plan(layer_modes[i], i);
    plan.place_regions(cursor);
    plan.place_memory(env.arena);
    plan.write_memory(env.memory);
    env.knobs.add_window(plan.output_address - 64,
                         plan.output_address + plan.model.out_height * plan.output_pitch + 64);
    if (!plan_ready(plan)) return;
    broadcast_packets += plan.broadcast_packets;
    unicast_packets += plan.addressed_packets;
    plans.push_back(plan);
  end
  env.check(
      broadcast_packets > 0 && unicast_packets > 0, $sformatf(
      "modes: %0d broadcast and %0d addressed weight packets", broadcast_packets, unicast_packets));

  // One job of all layers
  first_index = env.ring_tail;
  foreach (plans[i]) begin
    plans[i].predict_flits(env.flits);
    submit_plan(plans[i], 1'b1, 1'b1, 1'b1);
    $display("modes: layer %0d %s, %0d pixels, %0d to %0d channels, %0d weight words", i,
             names[layer_modes[i]], plans[i].model.out_width, plans[i].model.in_channels,
             plans[i].model.out_channels, plans[i].weight_stream.size() / 8);
  end
  buffer.clear();
  buffer.record  = 1'b1;
  buffer.enabled = 1'b1;
  flow_handovers.delete();
  finish_job(first_index, plans.size(), 200000, "modes", seen);
  report_handover_gaps("modes");
  buffer.enabled = 1'b0;
  buffer.record  = 1'b0;
  if (!seen) return;

  // Feed of each layer starts before the layer ahead has written its last word
  hn_tb_directed_pkg::hn_tb_access_times(buffer, gb_port_feeder(MESH_DIM, 0), gb_port_feeder(
                                         MESH_DIM, 2 * MESH_DIM - 1), reads);
  hn_tb_directed_pkg::hn_tb_access_times(buffer, gb_port_post_write(MESH_DIM, 0),
                                         gb_port_post_write(MESH_DIM, MESH_DIM - 1), writes);
  read_index  = 0;
  write_index = 0;
  foreach (plans[i]) begin
    longint first_read;
    longint last_read;
    longint last_write;
    int count_reads;
    int count_writes;
    count_reads  = plans[i].feeder_reads();
    count_writes = plans[i].output_words();
    if (read_index + count_reads > reads.size() || write_index + count_writes > writes.size()) begin
      env.check(1'b0, $sformatf(
                "modes: layer %0d buffer accesses missing (%0d reads, %0d writes)",
                i,
                reads.size(),
                writes.size()
                ));
      break;
    end
    first_read = reads[read_index];
    last_read  = reads[read_index+count_reads-1];
    read_index += count_reads;
    write_index += count_writes;
    last_write = writes[write_index-1];
    $display("modes: layer %0d feeds from %0d to %0d, last output word at %0d", i, first_read,
             last_read, last_write);
    if (i > 0) begin
      $display("modes: feeders idle %0d cycles between layer %0d and layer %0d",
               first_read - previous_read - 1, i - 1, i);
    end
    previous_read = last_read;
    if (i + 1 < plans.size() && read_index < reads.size()) begin
      env.check(reads[read_index] <= last_write, $sformatf(
                "modes: layer %0d (%s) starts feeding at %0d, before layer %0d (%s) writes its last word at %0d",
                i + 1,
                names[layer_modes[i+1]],
                reads[read_index],
                i,
                names[layer_modes[i]],
                last_write
                ));
    end
  end
  env.check(read_index == reads.size() && write_index == writes.size(), $sformatf(
            "modes: %0d feeder reads and %0d output writes, %0d and %0d expected",
            reads.size(),
            writes.size(),
            read_index,
            write_index
            ));

  foreach (plans[i]) check_plan_output(plans[i]);
  env.check_flits("modes");
  env.check_bus("modes");
  env.check_idle("modes");
  check_axil("modes");
endtask

// Append a transfer-only descriptor that loads one tile
task automatic submit_load(hn_xfer_t input_xfer, bit with_param, hn_xfer_t param_xfer);
  bit [7:0] descriptor[];
  hn_desc_flags_t flags;
  descriptor = new[DESC_BYTES];
  foreach (descriptor[i]) descriptor[i] = 8'h00;
  flags = '0;
  flags.magic = DESC_MAGIC;
  flags.load_input = 1'b1;
  flags.load_param = with_param;
  hn_tb_put(descriptor, DESC_OFF_FLAGS, 1024'(flags), 4);
  hn_tb_put(descriptor, DESC_OFF_XFER_INPUT, 1024'(input_xfer), DESC_XFER_BYTES);
  if (with_param) hn_tb_put(descriptor, DESC_OFF_XFER_PARAM, 1024'(param_xfer), DESC_XFER_BYTES);
  env.put_descriptor(descriptor);
endtask

// Convolution description for the reference model
function automatic hn_tb_directed_pkg::hn_tb_plan conv_plan(
    string name, int height, int width, int in_channels, int out_channels, int stride, int pad);
  hn_tb_directed_pkg::hn_tb_plan plan;
  plan = depthwise_plan(name, height, width, in_channels, stride, pad);
  plan.model.kind = KIND_CONV;
  plan.model.out_channels = out_channels;
  return plan;
endfunction

// Test: buffer accesses per MAC of the 14x14, 64 to 64 3x3 convolution
task automatic test_conv_access();
  hn_tb_directed_pkg::hn_tb_plan plan;
  hn_tb_directed_pkg::hn_tb_buffer_counts buffer;
  hn_xfer_t xfer;
  hn_region_t row_region;
  int cursor;
  int first_index;
  int failed_before;
  int row_words;
  bit seen;
  longint accesses;
  longint products;
  longint macs;
  longint cycles;
  real per_mac;
  env.knobs.set_quiet();
  env.configure(8, 16);
  buffer = hn_tb_directed_pkg::hn_tb_directed_globals::buffer;

  // Layer, mapping and tensors
  plan   = conv_plan("conv_access", 14, 14, 64, 64, 1, 1);
  plan.fill(env.rng, 1'b0, 14, 20);
  plan.model.run();
  plan.build_conv_passes(env.rng);
  cursor = 0;
  plan.place_regions(cursor);
  plan.layer.spill_region = plan.wide_region(16 * int'(plan.mapping.spill_words), cursor);
  plan.place_memory(env.arena);
  plan.write_memory(env.memory);
  env.knobs.add_window(plan.output_address - 64,
                       plan.output_address + plan.model.out_height * plan.output_pitch + 64);
  if (!plan_ready(plan)) return;
  products = longint'(14) * 14 * 64 * 64 * 9;
  $display("conv access: %0d products, %0d passes, %0d weight bytes", products,
           plan.mapping.passes, plan.weight_stream.size());

  // Job 0: the input rows with channel groups outside the columns, zero rows, parameters
  row_words = 8 * 16;
  first_index = env.ring_tail;
  plan.param_xfer = plan.param_transfer();
  xfer = '0;
  xfer.address = plan.input_address;
  xfer.region = plan.layer.input_region;
  xfer.region.base_row = plan.layer.input_region.base_row + GB_ROW_W'(row_words / 8);
  xfer.region.row_count = 12'(14 * row_words / 8);
  xfer.run_bytes = 16'd8;
  xfer.count1 = 16'd14;
  xfer.stride1 = 32'd64;
  xfer.pad_before1 = 8'd1;
  xfer.pad_after1 = 8'd1;
  xfer.count2 = 16'd8;
  xfer.stride2 = 32'd8;
  xfer.count3 = 16'd14;
  xfer.stride3 = 32'(plan.input_pitch);
  submit_load(xfer, 1'b1, plan.param_xfer);
  for (int side = 0; side < 2; side++) begin
    row_region = plan.layer.input_region;
    row_region.base_row = plan.layer.input_region.base_row + GB_ROW_W'(side * 15 * row_words / 8);
    row_region.row_count = 12'(row_words / 8);
    xfer = '0;
    xfer.address = plan.weight_address + plan.weight_stream.size() + 64;
    xfer.region = row_region;
    xfer.run_bytes = 16'(row_words * 8);
    xfer.count1 = 16'd1;
    xfer.count2 = 16'd1;
    xfer.count3 = 16'd1;
    submit_load(xfer, 1'b0, xfer);
  end
  finish_job(first_index, 3, 100000, "conv access load", seen);
  if (!seen) return;

  // Job 1: the layer alone
  plan.predict_flits(env.flits);
  first_index = env.ring_tail;
  submit_plan(plan, 1'b0, 1'b1, 1'b0);
  env.axil.write_ok(REG_COUNTER_CTRL, 32'h1);
  buffer.clear();
  buffer.enabled = 1'b1;
  failed_before  = env.failed;
  finish_job(first_index, 1, 200000, "conv access layer", seen);
  buffer.enabled = 1'b0;
  env.axil.write_ok(REG_COUNTER_CTRL, 32'h2);
  if (!seen) return;
  read_counter(REG_CYCLES_LO, cycles);
  read_counter(REG_MAC_ACTIVE_LO, macs);
  read_counter(REG_GB_ACCESS_LO, accesses);
  env.axil.write_ok(REG_COUNTER_CTRL, 32'h0);
  per_mac = real'(accesses) / real'(products);
  $display(
      "conv access: GB_ACCESS %0d over %0d products, %0.4f accesses per MAC against the 0.1 target (at most 722534)",
      accesses, products, per_mac);
  $display(
      "conv access: at the buffer ports %0d, feeders %0d, spill %0d, reload %0d, output writes %0d, parameter reads %0d; CYCLES %0d MAC_ACTIVE %0d",
      buffer.total, buffer.sum_of(gb_port_feeder(MESH_DIM, 0), gb_port_feeder(MESH_DIM,
                                                                              2 * MESH_DIM - 1)),
      buffer.sum_of(gb_port_spill(0), gb_port_spill(MESH_DIM - 1)), buffer.sum_of(
      gb_port_reload(MESH_DIM, 0), gb_port_reload(MESH_DIM, MESH_DIM - 1)), buffer.sum_of(
      gb_port_post_write(MESH_DIM, 0), gb_port_post_write(MESH_DIM, MESH_DIM - 1)), buffer.sum_of(
      gb_port_post_read(MESH_DIM, 0), gb_port_post_read(MESH_DIM, MESH_DIM - 1)), cycles, macs);
  env.check(accesses == buffer.total, $sformatf(
            "conv access: GB_ACCESS %0d equals the accesses counted at the buffer ports %0d",
            accesses,
            buffer.total
            ));
  env.check(macs == products, $sformatf(
            "conv access: MAC_ACTIVE %0d equals the %0d products", macs, products));
  env.check(accesses > 0 && accesses <= 722534, $sformatf(
            "conv access: %0d buffer accesses, at most 722534", accesses));
  env.check_flits("conv access");
  if (env.failed != failed_before) return;

  // Job 2: store the result
  first_index = env.ring_tail;
  submit_plan(plan, 1'b0, 1'b0, 1'b1);
  finish_job(first_index, 1, 100000, "conv access store", seen);
  if (!seen) return;
  check_plan_output(plan);
  env.check_bus("conv access");
  env.check_idle("conv access");
  check_axil("conv access");
endtask

// Run a list of plans as one job with loads and stores, and check each output
task automatic run_plans(hn_tb_directed_pkg::hn_tb_plan plans[$], int limit, string what);
  int first_index;
  int failed_before;
  bit seen;
  first_index = env.ring_tail;
  foreach (plans[i]) begin
    plans[i].predict_flits(env.flits);
    submit_plan(plans[i], 1'b1, 1'b1, 1'b1);
    env.check(plan_broken == 0, $sformatf("%s: legal by the rule model", plans[i].name));
  end
  failed_before = env.failed;
  finish_job(first_index, plans.size(), limit, what, seen);
  if (!seen) return;
  foreach (plans[i]) check_plan_output(plans[i]);
  env.check_flits(what);
  env.check_bus(what);
  env.check_idle(what);
endtask

// Place a plan in the buffer and memory and check its mapping
function automatic bit stage_plan(hn_tb_directed_pkg::hn_tb_plan plan, ref int cursor);
  plan.place_regions(cursor);
  if (plan.mapping.spill_words != 0)
    plan.layer.spill_region = plan.wide_region(16 * int'(plan.mapping.spill_words), cursor);
  plan.place_memory(env.arena);
  plan.write_memory(env.memory);
  env.knobs.add_window(plan.output_address - 64,
                       plan.output_address + plan.model.result_height * plan.output_pitch + 64);
  return plan_ready(plan);
endfunction

// Test: stride-2 depthwise tiles of an odd width, a three-channel first layer, and a fully
// connected layer with more input channels than one pass holds
task automatic test_corners();
  hn_tb_directed_pkg::hn_tb_plan plans[$];
  hn_tb_directed_pkg::hn_tb_plan left;
  hn_tb_directed_pkg::hn_tb_plan right;
  hn_tb_directed_pkg::hn_tb_plan first;
  hn_tb_directed_pkg::hn_tb_plan wide;
  byte image[];
  int cursor;
  env.knobs.set_quiet();
  env.configure(8, 16);
  cursor = 0;

  // Odd-width image split into two column tiles; the DMA pads the left tile's edge and the
  // feeders pad the right tile's edge
  image  = new[15 * 15 * 16];
  foreach (image[i]) image[i] = byte'(env.rng.range(-128, 127));
  left = depthwise_plan("corner_dw_left", 15, 8, 16, 2, 1);
  right = depthwise_plan("corner_dw_right", 15, 8, 16, 2, 1);
  right.model.pad_left = 0;
  right.model.out_width = 4;
  left.fill(env.rng, 1'b0, 6, 12);
  right.fill(env.rng, 1'b0, 6, 12);
  right.model.weight = left.model.weight;
  right.model.bias   = left.model.bias;
  right.model.scale  = left.model.scale;
  right.model.shift  = left.model.shift;
  for (int y = 0; y < 15; y++) begin
    for (int x = 0; x < 8; x++) begin
      for (int c = 0; c < 16; c++) begin
        left.model.activation[(y*8+x)*16+c]  = image[(y*15+x)*16+c];
        right.model.activation[(y*8+x)*16+c] = image[(y*15+x+7)*16+c];
      end
    end
  end
  left.model.run();
  right.model.run();
  left.build_depthwise(env.rng, 1, MESH_DIM / 2, 1'b0);
  right.build_depthwise(env.rng, 1, MESH_DIM / 2, 1'b0);
  $display(
      "corners: stride-2 depthwise tiles, left %0dx%0d padded by the DMA, right %0dx%0d padded by the feeders",
      left.layer.in_height, left.layer.in_width, right.layer.in_height, right.layer.in_width);

  // First layer of three input channels on PE rows of filter rows
  first = conv_plan("corner_first", 4 * MESH_DIM, 4 * MESH_DIM, 3, 16, 1, 1);
  first.fill(env.rng, 1'b0, 10, 16);
  first.model.run();
  first.build_conv_rows(env.rng, MESH_DIM, 2);
  if (!stage_plan(left, cursor) || !stage_plan(right, cursor) || !stage_plan(first, cursor)) return;
  plans.push_back(left);
  plans.push_back(right);
  plans.push_back(first);
  run_plans(plans, 100000, "corners");

  // Fully connected layer with two channel passes, spilled and reloaded
  wide = conv_plan("corner_fc", 1, 1, 128, 8 * MESH_DIM, 1, 0);
  wide.model.filter_rows = 1;
  wide.model.filter_cols = 1;
  wide.model.out_height = 1;
  wide.model.out_width = 1;
  wide.fill(env.rng, 1'b0, 12, 18);
  wide.model.run();
  wide.build_long_run(env.rng, 1, 2, MESH_DIM, 1, 0);
  plans.delete();
  cursor = 0;
  if (!stage_plan(wide, cursor)) return;
  plans.push_back(wide);
  run_plans(plans, 100000, "corners fc");
  check_axil("corners");
endtask

// Extreme operands on every product of a long run
function automatic hn_tb_directed_pkg::hn_tb_plan long_run_plan(
    string name, int in_channels, int out_channels, int pixels, bit int4);
  hn_tb_directed_pkg::hn_tb_plan plan;
  plan = pointwise_plan(name, pixels, in_channels, out_channels);
  plan.fill(env.rng, int4, 8, 16);
  foreach (plan.model.activation[i]) plan.model.activation[i] = byte'(-128);
  foreach (plan.model.weight[i]) plan.model.weight[i] = int4 ? byte'(-8) : byte'(-128);
  foreach (plan.model.bias[m]) begin
    plan.model.bias[m]  = 0;
    plan.model.scale[m] = 1;
    plan.model.shift[m] = int4 ? 10 : 16;
  end
  plan.model.run();
  plan.layer.int4 = 8'(int4);
  return plan;
endfunction

// Test: longest runs with extreme operands, a spill race and a route change while psums drain
task automatic test_fold_corners();
  hn_tb_directed_pkg::hn_tb_plan plans[$];
  hn_tb_directed_pkg::hn_tb_plan plan;
  int cursor;
  env.knobs.set_quiet();
  env.configure(8, 16);

  // Longest run inside one cluster: 16 products a PE over four PE rows, INT8 and INT4
  cursor = 0;
  for (int int4 = 0; int4 < 2; int4++) begin
    plan = long_run_plan(int4 ? "fold_run_int4" : "fold_run_int8", 64, 8 * MESH_DIM, 4, int4);
    plan.build_long_run(env.rng, 1, 1, MESH_DIM, 4, 0);
    $display("fold corners: %s, %0d products in each psum, accumulator %0d", plan.name, 64,
             plan.model.acc[0]);
    if (!stage_plan(plan, cursor)) return;
    plans.push_back(plan);
  end
  run_plans(plans, 100000, "fold corners runs");

  // The same run chained down a whole mesh column
  plans.delete();
  cursor = 0;
  plan   = long_run_plan("fold_chain_int8", 64 * MESH_DIM, 8 * MESH_DIM, 4, 1'b0);
  plan.build_long_run(env.rng, MESH_DIM, 1, MESH_DIM, 4, 0);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);

  // A layer with other routes straight after, while the chain drains
  plan = mode_plan(1, 1);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);
  run_plans(plans, 100000, "fold corners chain");

  // Two channel passes, eight psums a cluster a pass, so the reload of word 0 follows the
  // spill of word 0 closely, with the memory at its slowest
  plans.delete();
  cursor = 0;
  env.knobs.set_stress(300);
  plan = conv_plan("fold_spill_race", 1, 1, 128, 8 * MESH_DIM * MESH_DIM, 1, 0);
  plan.model.filter_rows = 1;
  plan.model.filter_cols = 1;
  plan.model.out_height = 1;
  plan.model.out_width = 1;
  plan.fill(env.rng, 1'b0, 12, 18);
  plan.model.run();
  plan.build_long_run(env.rng, 1, 2, MESH_DIM, 1, MESH_DIM);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);
  run_plans(plans, 200000, "fold corners spill race");
  check_axil("fold corners");
endtask

// Pooled 1x1 layer of eight channels, laid out by build_pooled. The feeder sends every pixel of
// one PE before the next PE's, while the output stage takes pixel x of every chain-end PE before
// pixel x + 1, so outputs must stay within the pixels that a PE holds in its activation window
// and psums (four with one fmap, two with two fmaps) to avoid a deadlock.
function automatic hn_tb_directed_pkg::hn_tb_plan pooled_plan(
    string name, int pool_mode, int act_mode, int pe_rows, int pe_cols, int fmaps, int outputs,
    int clusters);
  hn_tb_directed_pkg::hn_tb_plan plan;
  plan = pointwise_plan(name, pe_cols * outputs, 8, 8);
  plan.model.in_height = fmaps * pe_rows * clusters;
  plan.model.out_height = fmaps * pe_rows * clusters;
  plan.model.pool_mode = pool_mode;
  plan.model.act_mode = act_mode;
  plan.fill(env.rng, 1'b0, 10, 16);
  plan.model.run();
  plan.build_pooled(pe_rows, pe_cols, fmaps, outputs, clusters);
  $display("%s: %0dx%0d pooled to %0dx%0d, %0d PE rows, %0d PE columns, %0d fmaps, %0d clusters",
           name, plan.model.out_height, plan.model.out_width, plan.model.result_height,
           plan.model.result_width, pe_rows, pe_cols, fmaps, clusters);
  return plan;
endfunction

// Submit a plan that validation must refuse, and check the fault record names the field
task automatic refuse_plan(hn_tb_directed_pkg::hn_tb_plan plan, int field, string what);
  hn_tb_record_expect_t expected[$];
  int index;
  bit seen;
  index = env.ring_tail;
  submit_plan(plan, 1'b1, 1'b1, 1'b1);
  env.check(plan_broken == (32'h1 << field), $sformatf(
            "%s: the rule model finds exactly field %0d broken", what, field));
  env.doorbell();
  env.wait_irq(40000, seen);
  env.check(seen, $sformatf("%s: interrupt within 40000 cycles", what));
  if (!seen) return;
  expected.push_back(env.fault_exact(env.next_job, index, FAULT_ILLEGAL_DESC, 64'(field), 0));
  env.next_job++;
  env.check_records(expected, what);
  env.clear_irq(32'h1 << IRQ_FAULT_BIT, what);
  env.check_flits(what);
  env.check_idle(what);
endtask

// Run the mapping model and the rule model over a staged plan and check the fields each refuses
// it with, where field 0 stands for a legal plan whose results must match the reference model
function automatic void check_plan_refusal(hn_tb_directed_pkg::hn_tb_plan plan, int field,
                                           string what);
  hn_mapping_model_pkg::hn_mapping_model network;
  hn_tb_legality legality;
  bit [7:0] descriptor[];
  bit [31:0] expected;
  bit [31:0] broken;
  int errors;
  expected = field == 0 ? '0 : 32'h1 << field;
  plan.build_descriptor(descriptor);
  network = new();
  network.run(descriptor, plan.input_words, plan.weight_stream, MESH_DIM);
  errors = network.compare(plan.model.acc, plan.model.out_height, plan.model.out_width,
                           plan.model.out_channels);
  env.check(network.refused == expected && (field != 0 || errors == 0), $sformatf(
            "%s: the mapping model refuses fields %b with %0d errors, %b expected",
            what,
            network.refused,
            errors,
            expected
            ));
  legality = new();
  legality.mesh_dim = MESH_DIM;
  broken = legality.broken(descriptor);
  env.check(broken == expected, $sformatf(
            "%s: the rule model finds fields %b, %b expected", what, broken, expected));
endfunction

// Fully connected layer of two channel passes on spilling chains of a number of clusters down
// every mesh column, each chain reloaded at its spilling end
function automatic hn_tb_directed_pkg::hn_tb_plan reload_chain_plan(string name,
                                                                    int chain_clusters);
  hn_tb_directed_pkg::hn_tb_plan plan;
  plan = conv_plan(name, 1, 1, 128 * chain_clusters, 8 * MESH_DIM, 1, 0);
  plan.model.filter_rows = 1;
  plan.model.filter_cols = 1;
  plan.model.out_height = 1;
  plan.model.out_width = 1;
  plan.fill(env.rng, 1'b0, 12, 18);
  plan.model.run();
  plan.build_long_run(env.rng, chain_clusters, 2, MESH_DIM, 1, 0);
  return plan;
endfunction

// Move the reload of the chain in mesh column 0 to its top, to both ends and to neither; exactly
// one reloading cluster a spilling chain is legal
function automatic void check_reload_rules(int chain_clusters);
  hn_tb_directed_pkg::hn_tb_plan plan;
  string name;
  int cursor;
  int last;
  name   = $sformatf("reload_chain%0d", chain_clusters);
  plan   = reload_chain_plan(name, chain_clusters);
  cursor = 0;
  if (!stage_plan(plan, cursor)) return;
  last = 4 * (chain_clusters - 1);
  env.check(
      plan.placement[last].dest == PSUM_DEST_SPILL && plan.placement[last].reload_in &&
                !plan.placement[0].reload_in,
      $sformatf("%s: cluster %0d spills and reloads its own chain", name, last));
  check_plan_refusal(plan, 0, $sformatf("%s: reload at the spilling cluster", name));

  plan.placement[last].reload_in = 1'b0;
  plan.placement[0].reload_in = 1'b1;
  check_plan_refusal(plan, 0, $sformatf("%s: reload at the top of the chain", name));

  plan.placement[last].reload_in = 1'b1;
  check_plan_refusal(plan, int'(FIELD_ROUTE), $sformatf("%s: two reloading clusters", name));

  plan.placement[0].reload_in = 1'b0;
  plan.placement[last].reload_in = 1'b0;
  check_plan_refusal(plan, int'(FIELD_ROUTE), $sformatf("%s: no reloading cluster", name));
endfunction

// Test: a 2x2 max-pooled and a 2x2 average-pooled layer
task automatic test_pool();
  hn_tb_directed_pkg::hn_tb_plan plans[$];
  hn_tb_directed_pkg::hn_tb_plan plan;
  int cursor;
  env.knobs.set_quiet();
  env.configure(8, 16);
  cursor = 0;

  // Max pooling after ReLU, window rows on two PE rows
  plan   = pooled_plan("pool_max", POOL_MODE_MAX, ACT_MODE_RELU, 2, 4, 1, 4, 1);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);

  // Average pooling without an activation, so that negative sums are rounded
  plan = pooled_plan("pool_average", POOL_MODE_AVG, ACT_MODE_NONE, 4, 2, 1, 4, 1);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);
  run_plans(plans, 60000, "pool");
  check_axil("pool");
endtask

// Test: the gather table at its limit and one word past it, and a window split over clusters
task automatic test_pool_limits();
  hn_tb_directed_pkg::hn_tb_plan plans[$];
  hn_tb_directed_pkg::hn_tb_plan plan;
  int cursor;
  env.knobs.set_quiet();
  env.configure(8, 16);

  // Eight PEs of two fmaps each: eight open pooled words for every two pixels
  cursor = 0;
  plan   = pooled_plan("pool_limit", POOL_MODE_AVG, ACT_MODE_NONE, 2, 4, 2, 2, 1);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);
  run_plans(plans, 60000, "pool limit");

  // Nine PEs of two fmaps each: nine pooled words, refused and followed by a clean layer
  plans.delete();
  cursor = 0;
  plan   = pooled_plan("pool_past_limit", POOL_MODE_AVG, ACT_MODE_NONE, 3, 3, 2, 2, 1);
  if (!stage_plan(plan, cursor)) return;
  refuse_plan(plan, int'(FIELD_GATHER), "pool past limit");
  plan = pooled_plan("pool_after_limit", POOL_MODE_MAX, ACT_MODE_RELU, 2, 4, 1, 4, 1);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);
  run_plans(plans, 60000, "pool after limit");

  // The two rows of every window in two clusters, refused and followed by a clean layer
  plans.delete();
  cursor = 0;
  plan   = pooled_plan("pool_split", POOL_MODE_MAX, ACT_MODE_RELU, 1, 4, 1, 4, 2);
  if (!stage_plan(plan, cursor)) return;
  refuse_plan(plan, int'(FIELD_POOL_WINDOW), "pool split");
  plan = pooled_plan("pool_after_split", POOL_MODE_AVG, ACT_MODE_NONE, 4, 2, 1, 4, 1);
  if (!stage_plan(plan, cursor)) return;
  plans.push_back(plan);
  run_plans(plans, 60000, "pool after split");
  check_axil("pool limits");
endtask
