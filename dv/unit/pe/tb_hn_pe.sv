// Processing element testbench

`timescale 1ns / 1ps

module tb_hn_pe;

  import hn_pkg::*;
  import hn_cluster_pkg::*;

  localparam int RandomLayers = 60;
  localparam int WatchdogCycles = 400000;
  localparam int IdleLimit = 20000;

  // One layer as the testbench sees it
  typedef struct {
    bit depthwise;
    bit int4;
    int q;
    int group_log2;
    int groups;
    int fmaps;
    int taps;
    int stride;
    int filters;
    int outputs;
    int passes;
    bit act_half;
    bit chain_start;
    bit chain_end;
    bit enabled;
    bit parity;
    bit extreme;
  } layer_t;

  typedef struct {
    int layer;
    logic parity;
    logic end_marker;
    logic [1:0] lane_valid;
    logic [1:0][PE_PSUM_W-1:0] value;
    logic chain_end;
    bit exact;
    int exact_value[2];
  } expect_t;

  typedef struct {
    logic parity;
    logic pass_parity;
    logic [WORD_W-1:0] data;
  } flit_t;

  logic clk;
  logic rst_n;
  logic flush;
  logic cfg_valid;
  logic cfg_take;
  hn_pe_cfg_t cfg;
  logic layer_active;
  logic layer_done;
  hn_flit_t act_flit;
  logic act_ready;
  logic act_room;
  logic act_pass_parity;
  logic act_take;
  hn_flit_t weight_flit;
  logic weight_ready;
  logic weight_room;
  logic weight_pass_parity;
  logic weight_take;
  logic preload_open;
  logic preload_room;
  logic preload_ready;
  logic preload_take;
  logic psum_in_valid;
  logic psum_in_ready;
  hn_pe_psum_t psum_in;
  logic psum_out_valid;
  logic psum_out_ready;
  hn_pe_psum_t psum_out;
  logic psum_out_chain_end;
  logic [2:0] mac_lanes;

  hn_pe u_pe (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .cfg_valid         (cfg_valid),
      .cfg_take          (cfg_take),
      .cfg               (cfg),
      .layer_active      (layer_active),
      .layer_done        (layer_done),
      .act_flit          (act_flit),
      .act_ready         (act_ready),
      .act_room          (act_room),
      .act_pass_parity   (act_pass_parity),
      .act_take          (act_take),
      .weight_flit       (weight_flit),
      .weight_ready      (weight_ready),
      .weight_room       (weight_room),
      .weight_pass_parity(weight_pass_parity),
      .weight_take       (weight_take),
      .preload_open      (preload_open),
      .preload_room      (preload_room),
      .preload_ready     (preload_ready),
      .preload_take      (preload_take),
      .psum_in_valid     (psum_in_valid),
      .psum_in_ready     (psum_in_ready),
      .psum_in           (psum_in),
      .psum_out_valid    (psum_out_valid),
      .psum_out_ready    (psum_out_ready),
      .psum_out          (psum_out),
      .psum_out_chain_end(psum_out_chain_end),
      .mac_lanes         (mac_lanes)
  );

  // Stimulus and expectations
  layer_t layers[$];
  hn_pe_cfg_t cfgs[$];
  flit_t act_stream[$];
  flit_t weight_stream[$];
  hn_pe_psum_t above_stream[$];
  expect_t expected[$];
  logic [7:0] weight_mem[int];
  logic [WORD_W-1:0] act_mem[int];
  longint expected_lanes;
  longint seen_lanes;
  int layer_errors[int];
  int layer_pairs[int];
  int passed;
  int failed;
  int seed;
  int act_gap;
  int weight_gap;
  int above_gap;
  int out_stall;
  longint cycle;
  longint last_progress;
  bit drivers_go = 1'b0;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Model, written from the PE rules of the specification
  // ---------------------------------------------------------------------------

  function automatic int filters_padded(layer_t layer);
    int lanes;
    lanes = layer.int4 ? 4 : 2;
    return ((layer.filters + lanes - 1) / lanes) * lanes;
  endfunction

  function automatic int effective_filters(layer_t layer);
    return layer.depthwise ? layer.q * layer.groups : layer.filters;
  endfunction

  function automatic int weight_bytes(layer_t layer);
    int unit_count;
    if (layer.depthwise) begin
      unit_count = layer.groups * layer.taps * layer.q;
    end else begin
      unit_count = layer.groups * layer.taps * layer.q * filters_padded(layer);
    end
    return (layer.int4 != 0) ? (unit_count + 1) / 2 : unit_count;
  endfunction

  function automatic int weight_key(int layer, int pass, int index);
    return (layer * 64 + pass) * 128 + index;
  endfunction

  function automatic int act_key(int layer, int pass, int position, int fmap, int group);
    return (((layer * 64 + pass) * 256 + position) * 4 + fmap) * 4 + group;
  endfunction

  // Weight at unit index, a byte or a nibble
  function automatic int weight_value(layer_t layer, int layer_index, int pass, int index);
    logic [7:0] data;
    logic [3:0] nibble;
    if (layer.int4) begin
      data   = weight_mem[weight_key(layer_index, pass, index/2)];
      nibble = (index % 2 == 1) ? data[7:4] : data[3:0];
      return int'($signed(nibble));
    end
    data = weight_mem[weight_key(layer_index, pass, index)];
    return int'($signed(data));
  endfunction

  function automatic int act_value(layer_t layer, int layer_index, int pass, int position, int fmap,
                                   int group, int channel);
    logic [WORD_W-1:0] word;
    logic [7:0] data;
    int byte_index;
    word = act_mem[act_key(layer_index, pass, position, fmap, group)];
    byte_index = (layer.q == 4) ? layer.act_half * 4 + channel : channel;
    data = word[byte_index*8+:8];
    return int'($signed(data));
  endfunction

  function automatic int model_psum(layer_t layer, int layer_index, int pass, int pixel, int fmap,
                                    int filter);
    int sum;
    int padded;
    sum = 0;
    padded = filters_padded(layer);
    for (int group = 0; group < layer.groups; group++) begin
      for (int tap = 0; tap < layer.taps; tap++) begin
        for (int channel = 0; channel < layer.q; channel++) begin
          int position;
          position = pixel * layer.stride + tap;
          if (layer.depthwise) begin
            if (group * layer.q + channel == filter) begin
              sum += weight_value(layer, layer_index, pass,
                                  (group * layer.taps + tap) * layer.q + channel) *
                  act_value(layer, layer_index, pass, position, fmap, group, channel);
            end
          end else begin
            sum += weight_value(
                layer,
                layer_index,
                pass,
                ((group * layer.taps + tap) * layer.q + channel) * padded + filter
            ) * act_value(
                layer, layer_index, pass, position, fmap, group, channel
            );
          end
        end
      end
    end
    return sum;
  endfunction

  // Encode the configuration the sequencer would hand over
  function automatic hn_pe_cfg_t encode_cfg(layer_t layer);
    hn_pe_cfg_t pe_cfg;
    int bytes;
    int q_log2;
    int fmap_log2;
    pe_cfg = '0;
    q_log2 = (layer.q == 8) ? 3 : 2;
    fmap_log2 = (layer.fmaps == 4) ? 2 : layer.fmaps - 1;
    bytes = weight_bytes(layer);
    pe_cfg.layer_parity = 1'(layer.parity);
    pe_cfg.enabled = 1'(layer.enabled);
    pe_cfg.chain_start = 1'(layer.chain_start);
    pe_cfg.chain_end = 1'(layer.chain_end);
    pe_cfg.depthwise = 1'(layer.depthwise);
    pe_cfg.int4 = 1'(layer.int4);
    pe_cfg.act_half = 1'(layer.act_half);
    pe_cfg.act_port = 1'b0;
    pe_cfg.q8 = (layer.q == 8);
    pe_cfg.group_log2 = 2'(layer.group_log2);
    pe_cfg.fmap_last = 2'(layer.fmaps - 1);
    pe_cfg.fmap_psum_stride =
        5'(layer.depthwise ? effective_filters(layer) : filters_padded(layer));
    pe_cfg.taps = 2'(layer.taps);
    pe_cfg.stride = 2'(layer.stride);
    pe_cfg.filters = 5'(effective_filters(layer));
    pe_cfg.outputs = 16'(layer.outputs);
    pe_cfg.passes = 16'(layer.passes);
    pe_cfg.positions = 17'((layer.outputs - 1) * layer.stride + layer.taps);
    pe_cfg.weight_flits = 5'((bytes + 7) / 8);
    pe_cfg.weight_double = (bytes <= 48);
    pe_cfg.psum_double = (
        layer.fmaps * (layer.depthwise ? effective_filters(layer) : filters_padded(layer)) <= 8);
    pe_cfg.pairs = 4'((effective_filters(layer) + 1) / 2);
    pe_cfg.slot_log2 = 2'(4 - q_log2 - layer.group_log2 - fmap_log2);
    pe_cfg.pixel_step = 4'((layer.stride << (q_log2 + layer.group_log2 + fmap_log2)) % 16);
    return pe_cfg;
  endfunction

  // Draw a legal random layer
  function automatic layer_t random_layer(int parity);
    layer_t layer;
    int tries;
    tries = 0;
    do begin
      layer.depthwise = ($urandom_range(0, 3) == 0);
      layer.int4 = 1'($urandom_range(0, 1));
      layer.q = ($urandom_range(0, 1) != 0) ? 8 : 4;
      layer.taps = $urandom_range(1, 3);
      layer.stride = $urandom_range(1, 2);
      layer.group_log2 = $urandom_range(0, 2);
      layer.groups = 1 << layer.group_log2;
      layer.fmaps = 1 << $urandom_range(0, 2);
      layer.filters = $urandom_range(1, 16);
      layer.outputs = $urandom_range(1, 6);
      layer.passes = $urandom_range(1, 3);
      layer.act_half = 1'($urandom_range(0, 1));
      layer.chain_start = 1'($urandom_range(0, 1));
      layer.chain_end = 1'($urandom_range(0, 1));
      layer.enabled = ($urandom_range(0, 9) != 0);
      layer.parity = 1'(parity);
      layer.extreme = 1'b0;
      tries++;
    end while (!(layer.fmaps * layer.taps * layer.q * layer.groups <= 16 && weight_bytes(
        layer
    ) <= 96 && layer.fmaps * effective_filters(
        layer
    ) <= 16));
    return layer;
  endfunction

  // Build streams and expectations of one layer
  task automatic add_layer(layer_t layer);
    int index;
    int bytes;
    int flits;
    int positions;
    index = layers.size();
    layers.push_back(layer);
    cfgs.push_back(encode_cfg(layer));
    layer_errors[index] = 0;
    layer_pairs[index]  = 0;
    if (!layer.enabled) begin
      return;
    end
    bytes = weight_bytes(layer);
    flits = (bytes + 7) / 8;
    positions = (layer.outputs - 1) * layer.stride + layer.taps;
    for (int pass = 0; pass < layer.passes; pass++) begin
      for (int flit = 0; flit < flits; flit++) begin
        flit_t entry;
        entry.parity = 1'(layer.parity);
        entry.pass_parity = 1'(pass);
        for (int b = 0; b < 8; b++) begin
          logic [7:0] value;
          case ($urandom_range(
              0, 7
          ))
            0: value = 8'h80;
            1: value = 8'h88;
            2: value = 8'h7f;
            default: value = 8'($urandom);
          endcase
          if (layer.extreme) value = layer.int4 ? 8'h88 : 8'h80;
          weight_mem[weight_key(index, pass, flit*8+b)] = value;
          entry.data[b*8+:8] = value;
        end
        weight_stream.push_back(entry);
      end

      // Send each position as fmap 0 groups, then fmap 1 groups, and so on
      for (int position = 0; position < positions; position++) begin
        for (int fmap = 0; fmap < layer.fmaps; fmap++) begin
          for (int group = 0; group < layer.groups; group++) begin
            flit_t entry;
            entry.parity = 1'(layer.parity);
            entry.pass_parity = 1'(pass);
            for (int b = 0; b < 8; b++) begin
              case ($urandom_range(
                  0, 5
              ))
                0, 1: entry.data[b*8+:8] = 8'h00;
                2: entry.data[b*8+:8] = 8'h80;
                default: entry.data[b*8+:8] = 8'($urandom);
              endcase
              if (layer.extreme) entry.data[b*8+:8] = 8'h80;
            end
            act_mem[act_key(index, pass, position, fmap, group)] = entry.data;
            act_stream.push_back(entry);
          end
        end
      end

      // Expect pairs per pixel, fmap and filter pair
      for (int pixel = 0; pixel < layer.outputs; pixel++) begin
        int total;
        int products;
        int pairs;
        total = effective_filters(layer);
        pairs = (total + 1) / 2;
        products = layer.groups * layer.taps * layer.q * layer.fmaps;
        if (!layer.depthwise) products = products * total;
        expected_lanes += longint'(products);
        for (int fmap = 0; fmap < layer.fmaps; fmap++) begin
          for (int pair = 0; pair < pairs; pair++) begin
            expect_t item;
            hn_pe_psum_t above;
            int above_exact[2];
            item.layer = index;
            item.parity = 1'(layer.parity);
            item.end_marker = (pass == layer.passes - 1) && (pixel == layer.outputs - 1)
                && (fmap == layer.fmaps - 1) && (pair == pairs - 1);
            item.lane_valid = {(2 * pair + 1 < total), 1'b1};
            item.chain_end = 1'(layer.chain_end);
            item.exact = layer.extreme;
            above.layer_parity = item.parity;
            above.end_marker = item.end_marker;
            above.lane_valid = item.lane_valid;
            for (int lane = 0; lane < 2; lane++) begin
              int own;
              own = model_psum(layer, index, pass, pixel, fmap, 2 * pair + lane);
              // Fill the run from above up to the longest legal run of extreme products
              above_exact[lane] = layer.extreme ? own / (layer.q * layer.groups * layer.taps)
                  * ((layer.int4 ? RUN_LIMIT_INT4 : RUN_LIMIT_INT8) - layer.q * layer.groups * layer.taps)
                  : int'($signed(24'($urandom)));
              above.value[lane] = 24'(above_exact[lane]);
              item.exact_value[lane] = own + (layer.chain_start ? 0 : above_exact[lane]);
              item.value[lane] = 24'(item.exact_value[lane]);
            end
            if (!layer.chain_start) begin
              above_stream.push_back(above);
            end
            expected.push_back(item);
          end
        end
      end
    end
  endtask

  // Directed layers for the first-priority shapes
  function automatic layer_t directed_layer(int depthwise, int int4, int q, int group_log2,
                                            int taps, int stride, int filters, int outputs,
                                            int passes, int chain_start, int parity, int fmaps = 1);
    layer_t layer;
    layer.fmaps = fmaps;
    layer.extreme = 1'b0;
    layer.depthwise = 1'(depthwise);
    layer.int4 = 1'(int4);
    layer.q = q;
    layer.group_log2 = group_log2;
    layer.groups = 1 << group_log2;
    layer.taps = taps;
    layer.stride = stride;
    layer.filters = filters;
    layer.outputs = outputs;
    layer.passes = passes;
    layer.act_half = 1;
    layer.chain_start = 1'(chain_start);
    layer.chain_end = 1'b1;
    layer.enabled = 1'b1;
    layer.parity = 1'(parity);
    return layer;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Offer configurations in order
  initial begin
    cfg_valid = 1'b0;
    cfg = '0;
    wait (drivers_go);
    for (int index = 0; index < cfgs.size(); index++) begin
      @(negedge clk);
      cfg_valid = 1'b1;
      cfg = cfgs[index];
      do @(posedge clk); while (!cfg_take);
      @(negedge clk);
      cfg_valid = 1'b0;
    end
  end

  // Offer activation flits, taking each only when the PE is ready
  initial begin
    act_take = 1'b0;
    act_flit = '0;
    wait (drivers_go);
    foreach (act_stream[index]) begin
      int gap;
      @(negedge clk);
      act_take = 1'b0;
      act_flit.data = act_stream[index].data;
      act_flit.tag = '0;
      act_flit.tag.layer_parity = act_stream[index].parity;
      act_flit.tag.pass_parity = act_stream[index].pass_parity;
      gap = ($urandom_range(0, 99) < act_gap) ? $urandom_range(1, 4) : 0;
      repeat (gap) @(negedge clk);
      forever begin
        #0.1;
        if (act_ready) break;
        @(negedge clk);
      end
      act_take = 1'b1;
      @(posedge clk);
    end
    @(negedge clk);
    act_take = 1'b0;
  end

  // Offer weight flits, as the switch does for the PE's own layer or as a preload of the next
  initial begin
    weight_take  = 1'b0;
    preload_take = 1'b0;
    weight_flit  = '0;
    wait (drivers_go);
    foreach (weight_stream[index]) begin
      int gap;
      @(negedge clk);
      weight_take = 1'b0;
      preload_take = 1'b0;
      weight_flit.data = weight_stream[index].data;
      weight_flit.tag = '0;
      weight_flit.tag.layer_parity = weight_stream[index].parity;
      weight_flit.tag.pass_parity = weight_stream[index].pass_parity;
      gap = ($urandom_range(0, 99) < weight_gap) ? $urandom_range(1, 6) : 0;
      repeat (gap) @(negedge clk);
      forever begin
        #0.1;
        if (weight_ready || preload_ready) break;
        @(negedge clk);
      end
      weight_take  = weight_ready;
      preload_take = !weight_ready;
      @(posedge clk);
    end
    @(negedge clk);
    weight_take  = 1'b0;
    preload_take = 1'b0;
  end

  // Count preloads by how the next layer starts
  longint preload_words;
  int preload_full;
  int preload_partial;
  int preload_half1;

  always @(posedge clk) begin
    if (rst_n && preload_take) preload_words++;
    if (rst_n && cfg_take && u_pe.u_fetch.preload_word_q != '0) begin
      if (u_pe.u_fetch.preload_full_q) preload_full++;
      else preload_partial++;
      if (u_pe.u_fetch.fill_half_q) preload_half1++;
    end
  end

  // Offer the chained pairs from above
  initial begin
    psum_in_valid = 1'b0;
    psum_in = '0;
    wait (drivers_go);
    foreach (above_stream[index]) begin
      int gap;
      @(negedge clk);
      psum_in_valid = 1'b0;
      gap = ($urandom_range(0, 99) < above_gap) ? $urandom_range(1, 5) : 0;
      repeat (gap) @(negedge clk);
      psum_in_valid = 1'b1;
      psum_in = above_stream[index];
      do @(posedge clk); while (!psum_in_ready);
    end
    @(negedge clk);
    psum_in_valid = 1'b0;
  end

  // Stall the output at random
  always @(negedge clk) begin
    psum_out_ready <= ($urandom_range(0, 99) >= out_stall);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && psum_out_valid && psum_out_ready) begin
      expect_t item;
      last_progress <= cycle;
      if (expected.size() == 0) begin
        $display("ERROR: unexpected psum pair %h", psum_out);
        failed++;
      end else begin
        logic mismatch;
        item = expected.pop_front();
        mismatch = (psum_out.layer_parity !== item.parity) || (psum_out.end_marker !== item.end_marker)
            || (psum_out.lane_valid !== item.lane_valid) || (psum_out.value[0] !== item.value[0])
            || (item.lane_valid[1] && (psum_out.value[1] !== item.value[1]))
            || (psum_out_chain_end !== item.chain_end)
            || (item.exact && (int'($signed(psum_out.value[0])) != item.exact_value[0] ||
            int'($signed(psum_out.value[1])) != item.exact_value[1]));
        layer_pairs[item.layer]++;
        if (mismatch) begin
          layer_errors[item.layer]++;
          if (layer_errors[item.layer] <= 3) begin
            $display("ERROR: layer %0d pair got value %h %h lanes %b end %b parity %b chain_end %b",
                     item.layer, psum_out.value[1], psum_out.value[0], psum_out.lane_valid,
                     psum_out.end_marker, psum_out.layer_parity, psum_out_chain_end);
            $display("       expected value %h %h lanes %b end %b parity %b chain_end %b",
                     item.value[1], item.value[0], item.lane_valid, item.end_marker, item.parity,
                     item.chain_end);
          end
        end
      end
    end
    if (rst_n) begin
      seen_lanes += longint'(mac_lanes);
    end
  end

  // Report each layer as it completes
  int reported;
  always @(posedge clk) begin
    if (rst_n && reported < layers.size()) begin
      layer_t layer;
      layer = layers[reported];
      if (expected.size() == 0 || expected[0].layer > reported) begin
        if (layer_errors[reported] == 0) begin
          passed++;
        end else begin
          failed++;
        end
        $display(
            "layer %0d: %s, %s %0s q=%0d G=%0d n=%0d S=%0d U=%0d P=%0d F=%0d passes=%0d chain=%0d enabled=%0d%0s, %0d pairs, %0d errors",
            reported, (layer_errors[reported] == 0) ? "pass" : "FAIL",
            layer.depthwise ? "depthwise" : "conv", layer.int4 ? "int4" : "int8", layer.q,
            layer.groups, layer.fmaps, layer.taps, layer.stride, layer.filters, layer.outputs,
            layer.passes, int'(!layer.chain_start), layer.enabled,
            layer.extreme ? " longest run" : "", layer_pairs[reported], layer_errors[reported]);
        reported <= reported + 1;
      end
    end
  end

  // Sequence the test
  initial begin
    int parity;
    cycle = 0;
    last_progress = 0;
    passed = 0;
    failed = 0;
    reported = 0;
    expected_lanes = 0;
    seen_lanes = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    act_gap = $urandom_range(0, 40);
    weight_gap = $urandom_range(0, 40);
    above_gap = $urandom_range(0, 40);
    out_stall = $urandom_range(0, 50);
    $display("tb_hn_pe: seed %0d, gaps act %0d weight %0d above %0d, output stall %0d%%", seed,
             act_gap, weight_gap, above_gap, out_stall);

    // Pointwise shapes first, then random layers
    parity = 0;
    add_layer(directed_layer(0, 0, 8, 0, 1, 1, 8, 6, 2, 1, parity));
    parity ^= 1;
    add_layer(directed_layer(0, 1, 8, 0, 1, 1, 8, 5, 2, 0, parity));
    parity ^= 1;
    add_layer(directed_layer(0, 0, 8, 1, 1, 1, 5, 4, 3, 0, parity));
    parity ^= 1;
    add_layer(directed_layer(0, 1, 8, 1, 1, 1, 12, 3, 2, 1, parity));
    parity ^= 1;
    add_layer(directed_layer(0, 0, 4, 0, 3, 1, 4, 6, 2, 0, parity));
    parity ^= 1;
    add_layer(directed_layer(1, 0, 4, 0, 3, 2, 4, 5, 2, 1, parity));
    parity ^= 1;
    add_layer(directed_layer(1, 1, 4, 0, 3, 1, 4, 4, 1, 0, parity));
    parity ^= 1;

    // Several fmaps per PE, conv and depthwise, INT8 and INT4
    add_layer(directed_layer(0, 0, 4, 0, 2, 1, 8, 4, 2, 1, parity, 2));
    parity ^= 1;
    add_layer(directed_layer(0, 1, 4, 0, 1, 1, 4, 5, 2, 0, parity, 4));
    parity ^= 1;
    add_layer(directed_layer(0, 1, 8, 0, 1, 2, 5, 3, 2, 0, parity, 2));
    parity ^= 1;
    add_layer(directed_layer(0, 0, 4, 0, 1, 1, 3, 4, 3, 1, parity, 4));
    parity ^= 1;
    add_layer(directed_layer(1, 0, 4, 0, 2, 2, 4, 4, 2, 0, parity, 2));
    parity ^= 1;
    add_layer(directed_layer(1, 1, 4, 0, 1, 1, 4, 6, 1, 1, parity, 4));
    parity ^= 1;
    add_layer(directed_layer(1, 1, 8, 0, 1, 1, 8, 3, 2, 0, parity, 2));
    parity ^= 1;

    // Longest runs of the most negative operands, the rest of the run arriving from above
    for (int int4 = 0; int4 < 2; int4++) begin
      layer_t layer;
      layer = directed_layer(0, int4, 8, 1, 1, 1, 4, 3, 1, 0, parity);
      layer.extreme = 1'b1;
      add_layer(layer);
      parity ^= 1;
    end
    for (int index = 0; index < RandomLayers; index++) begin
      add_layer(random_layer(parity));
      parity ^= 1;
    end

    flush = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    drivers_go = 1'b1;

    // Wait for every layer, with a watchdog
    while (reported < layers.size()) begin
      @(posedge clk);
      if (cycle > longint'(WatchdogCycles) || cycle - last_progress > longint'(IdleLimit)) begin
        $display("ERROR: watchdog at cycle %0d, layer %0d of %0d, %0d pairs outstanding", cycle,
                 reported, layers.size(), expected.size());
        $display(
            "       state %0d loaded %0d fill pass %0d word %0d, act pos %0d group %0d ahead %0d, pass %0d pixel %0d, drains %0d",
            u_pe.state_q, u_pe.u_fetch.weight_loaded_q, u_pe.u_fetch.fill_pass_q,
            u_pe.u_fetch.fill_word_q, u_pe.u_fetch.act_pos_q, u_pe.u_fetch.act_group_q,
            u_pe.u_fetch.act_ahead_q, u_pe.u_fetch.pass_q, u_pe.u_fetch.pixel_q,
            u_pe.u_mac.drain_count_q);
        failed++;
        break;
      end
    end
    repeat (20) @(posedge clk);

    // Check the preload ran and started layers in both halves
    $display("preload: %0d words, %0d full and %0d partial starts, %0d in half 1", preload_words,
             preload_full, preload_partial, preload_half1);
    if (preload_full != 0 && preload_half1 != 0) begin
      passed++;
      $display("preload: pass, full preloads started layers in both halves");
    end else begin
      failed++;
      $display("ERROR: preload: no full preload, or none into half 1");
    end

    // Count multiplier lanes
    if (seen_lanes == expected_lanes) begin
      passed++;
      $display("mac lanes: pass, %0d", seen_lanes);
    end else begin
      failed++;
      $display("ERROR: mac lanes counted %0d, expected %0d", seen_lanes, expected_lanes);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
