// Next-layer weight preload tests

// Check that some weight flits of each next layer reached its PEs before their last activation
// flit of the layer ahead, so before any PE could have switched
function automatic void check_early_weights(int first, int last, string names[$], string what);
  for (int label = first; label < last; label++) begin
    int pes;
    int flits;
    flits = env.flits.early_weights(label, label + 1, pes);
    $display("%s: %0d weight flits of %s taken at %0d PEs before their last activation of %s",
             what, flits, names[label+1], pes, names[label]);
    env.check(flits > 0, $sformatf(
              "%s: weights of %s reach the PEs while they still run %s (%0d flits at %0d PEs)",
              what,
              names[label+1],
              names[label],
              flits,
              pes
              ));
  end
endfunction

// Test: a 12x28, 64 to 128 pointwise layer in three row tiles and a 3x3 convolution folded over
// channel passes, in one job, with both tensors resident in the buffer
task automatic test_preload_tiles();
  hn_tb_conv_case full;
  hn_tb_conv_case tiles[$];
  hn_tb_directed_pkg::hn_tb_plan conv;
  hn_tb_record_expect_t expected[$];
  bit [7:0] descriptor[];
  hn_desc_flags_t flags;
  hn_xfer_t xfer;
  hn_region_t input_all;
  hn_region_t param_region;
  hn_region_t out_regions[2];
  int tile_rows[3] = '{4, 4, 4};
  string names[$];
  longint unsigned image_address;
  int first_row;
  int first_index;
  int cursor;
  bit seen;
  env.knobs.set_quiet();
  env.configure(8, 16);

  // Whole pointwise layer in one model run
  full = new("preload_full");
  full.set_pointwise_tile(12);
  full.fill(env.rng);
  full.build_weights(env.rng);
  full.place_memory(env.rng, env.arena);
  full.write_memory(env.memory);

  // Buffer plan: resident input, parameters, two output tiles, then the convolution
  input_all = '0;
  input_all.bank_log2 = 2'd3;
  input_all.row_count = 12'd336;
  param_region = '0;
  param_region.bank_log2 = 2'd3;
  param_region.base_row = GB_ROW_W'(336);
  param_region.row_count = 12'd32;
  for (int i = 0; i < 2; i++) begin
    out_regions[i] = '0;
    out_regions[i].bank_log2 = 2'd3;
    out_regions[i].base_row = GB_ROW_W'(368 + 224 * i);
    out_regions[i].row_count = 12'd224;
  end
  cursor = 816;

  // The 3x3 convolution, 4x4 from 32 to 64 channels over two channel passes, at 48 weight bytes
  // a pass. Its buffer image goes to memory as it is and loads in one run.
  conv   = conv_plan("preload_conv", 4, 4, 32, 64, 1, 1);
  conv.fill(env.rng, 1'b0, 14, 20);
  conv.model.run();
  conv.build_conv_passes(env.rng);
  if (!stage_plan(conv, cursor)) return;
  image_address = (env.arena + 4095) & ~64'(4095);
  env.memory.write_array(image_address, conv.input_words);
  env.arena = image_address + conv.input_words.size() + 4096;
  $display("preload tiles: %s, %0d passes, %0d weight bytes", conv.name, conv.mapping.passes,
           conv.weight_stream.size());

  // Job 0: both inputs and both parameter sets
  first_index = env.ring_tail;
  descriptor  = new[DESC_BYTES];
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
  xfer = '0;
  xfer.address = image_address;
  xfer.region = conv.layer.input_region;
  xfer.run_bytes = 16'(conv.input_words.size());
  xfer.count1 = 1;
  xfer.count2 = 1;
  xfer.count3 = 1;
  submit_load(xfer, 1'b1, conv.param_transfer());
  finish_job(first_index, 2, 100000, "preload tiles load", seen);
  if (!seen) return;

  // Job 1: three row tiles with alternating output regions, then the convolution
  env.flits.clear_takes();
  env.flits.log_takes = 1'b1;
  first_row = 0;
  first_index = env.ring_tail;
  foreach (tile_rows[t]) begin
    hn_tb_conv_case tile;
    tile = new($sformatf("preload_tile%0d", t));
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
    env.flits.layer = t;
    tile.predict_flits(env.flits);
    tiles.push_back(tile);
    names.push_back(tile.name);
    if (env.dump_enable) begin
      tile.dump($sformatf("%s/%s.txt", env.dump_dir, tile.name));
      env.dumps++;
    end
    first_row += tile_rows[t];
  end
  env.knobs.add_window(full.output_address, full.output_address + 336 * 128);
  env.memory.poison(full.output_address, 336 * 128, 8'hEE);
  env.flits.layer = 3;
  conv.predict_flits(env.flits);
  submit_plan(conv, 1'b0, 1'b1, 1'b1);
  env.check(plan_broken == 0, "preload tiles: convolution legal by the rule model");
  names.push_back(conv.name);
  finish_job(first_index, 4, 200000, "preload tiles", seen);
  env.flits.log_takes = 1'b0;
  if (!seen) return;

  foreach (tiles[t]) env.check_output(tiles[t]);
  check_plan_output(conv);
  check_early_weights(0, 3, names, "preload tiles");
  env.check_flits("preload tiles");
  env.check_bus("preload tiles");
  env.check_idle("preload tiles");
  check_axil("preload tiles");
endtask

// Run grouped, interleaved and grouped 1x1 layers as one job while the memory holds back the
// middle layer's input or store, and the last layer's weight read returns during that stall
task automatic preload_stall_job(bit store_path, int stall, int weight_delay, string what);
  hn_tb_directed_pkg::hn_tb_plan plans[$];
  string names[$];
  int modes[3] = '{0, 3, 0};
  int cursor;
  int first_index;
  bit seen;
  longint unsigned low;
  longint unsigned high;
  longint unsigned weight_low;
  longint unsigned weight_high;
  longint stall_start;
  longint stall_end;
  longint weight_landed;
  cursor = 0;
  foreach (modes[i]) begin
    hn_tb_directed_pkg::hn_tb_plan plan;
    plan = mode_plan(modes[i], i);
    plan.name = $sformatf("%s_%0d", what, i);
    if (!stage_plan(plan, cursor)) return;
    plans.push_back(plan);
    names.push_back(plan.name);
  end

  // Slow ranges: the middle layer's input or output, and the last layer's weight stream
  if (store_path) begin
    low  = plans[1].output_address;
    high = plans[1].output_address + plans[1].model.result_height * plans[1].output_pitch;
  end else begin
    low  = plans[1].input_address;
    high = plans[1].input_address + plans[1].model.in_height * plans[1].input_pitch;
  end
  weight_low  = plans[2].weight_address;
  weight_high = plans[2].weight_address + plans[2].weight_stream.size();
  env.knobs.clear_slow();
  env.knobs.add_slow(store_path, low, high, stall);
  env.knobs.add_slow(1'b0, weight_low, weight_high, weight_delay);
  env.knobs.clear_logs();
  env.knobs.log_enable = 1'b1;
  env.flits.clear_takes();
  env.flits.log_takes = 1'b1;

  first_index = env.ring_tail;
  foreach (plans[i]) begin
    env.flits.layer = i;
    plans[i].predict_flits(env.flits);
    submit_plan(plans[i], 1'b1, 1'b1, 1'b1);
    env.check(plan_broken == 0, $sformatf("%s: legal by the rule model", plans[i].name));
  end
  finish_job(first_index, plans.size(), 100000, what, seen);
  env.flits.log_takes  = 1'b0;
  env.knobs.log_enable = 1'b0;
  env.knobs.clear_slow();
  if (!seen) return;

  // The stall runs from the first address of the held range to its first answer
  stall_start = env.knobs.first_edge(store_path ? 1 : 0, low, high);
  stall_end = env.knobs.first_edge(store_path ? 2 : 3, low, high);
  weight_landed = env.knobs.last_edge(3, weight_low, weight_high);
  $display("%s: %s held from %0d to %0d, last weight beat of %s at %0d", what,
           store_path ? "store of the middle layer" : "input load of the middle layer",
           stall_start, stall_end, names[2], weight_landed);
  env.check(stall_start >= 0 && weight_landed > stall_start && weight_landed < stall_end, $sformatf(
            "%s: the weight read of %s lands while %s waits for memory", what, names[2], names[1]));
  if (!store_path) check_early_weights(1, 2, names, what);
  foreach (plans[i]) check_plan_output(plans[i]);
  env.check_flits(what);
  env.check_bus(what);
  env.check_idle(what);
endtask

// Test: next-layer weights that arrive while the current layer waits for its input, and while
// it waits for its store
task automatic test_preload_stall();
  env.knobs.set_quiet();
  env.configure(8, 16);
  preload_stall_job(1'b0, 6000, 1500, "preload input stall");
  preload_stall_job(1'b1, 8000, 3000, "preload store stall");
  check_axil("preload stall");
endtask
