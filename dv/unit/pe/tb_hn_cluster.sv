// Cluster pointwise testbench

`timescale 1ns / 1ps

module tb_hn_cluster;

  import hn_pkg::*;

  localparam int Groups = PE_DIM;
  localparam int InChannels = Groups * 8;
  localparam int FiltersPerPe = 8;
  localparam int PassChannels = PE_DIM * FiltersPerPe;
  localparam int WatchdogCycles = 200000;
  localparam int MaxLayers = 16;
  localparam int TrailDelay = 40;
  localparam logic [7:0] NoMatchRow = 8'h40;

  localparam int DestPost = 0;
  localparam int DestChain = 1;
  localparam int DestSpill = 2;
  localparam int RowStep = 7;
  localparam int FmapRowStep = 5;
  localparam int PreloadPasses[6] = '{3, 1, 2, 1, 3, 2};

  // One pointwise layer
  typedef struct {
    bit int4;
    bit parity;
    int outputs;
    int stride;
    int passes;
    int group_log2;
    bit used;
    bit one_port;
    int trailing;
    int fmaps;
    int channel_passes;
    hn_psum_dest_e dest;
    bit chain_in;
    bit reload_in;
    bit [3:0] col_enable;
    int gate_pe;
    int gate_word;
  } layer_t;

  typedef struct {
    int layer;
    hn_psum_pair_t pair;
  } expect_t;

  typedef struct {hn_cluster_cfg_t cfg;} cfg_item_t;

  logic clk;
  logic clk_on;
  logic cluster_clk;
  // Start the reset high, so that asserting it at time zero is a falling edge that clears
  // every flop at once
  logic rst_n = 1'b1;
  logic flush;
  logic cfg_valid;
  logic cfg_ready;
  hn_cluster_cfg_t cfg;
  logic [1:0] act_valid;
  logic [1:0] act_ready;
  hn_flit_t [1:0] act_flit;
  logic weight_valid;
  logic weight_ready;
  hn_flit_t weight_flit;
  logic chain_in_valid;
  logic chain_in_ready;
  hn_psum_pair_t chain_in;
  logic reload_valid;
  logic reload_ready;
  hn_psum_pair_t reload;
  logic post_valid;
  logic post_ready;
  hn_psum_pair_t post;
  logic chain_out_valid;
  logic chain_out_ready;
  hn_psum_pair_t chain_out;
  logic spill_valid;
  logic spill_ready;
  hn_psum_pair_t spill;
  logic [MAC_COUNT_W-1:0] mac_lanes;
  logic busy;

  // Gate the cluster clock as the power manager does, changing the enable while clk is low
  assign cluster_clk = clk & clk_on;

  hn_cluster u_cluster (
      .clk            (cluster_clk),
      .rst_n          (rst_n),
      .cfg_valid      (cfg_valid),
      .cfg_ready      (cfg_ready),
      .cfg            (cfg),
      .act_valid      (act_valid),
      .act_ready      (act_ready),
      .act_flit       (act_flit),
      .weight_valid   (weight_valid),
      .weight_ready   (weight_ready),
      .weight_flit    (weight_flit),
      .chain_in_valid (chain_in_valid),
      .chain_in_ready (chain_in_ready),
      .chain_in       (chain_in),
      .reload_valid   (reload_valid),
      .reload_ready   (reload_ready),
      .reload         (reload),
      .post_valid     (post_valid),
      .post_ready     (post_ready),
      .post           (post),
      .chain_out_valid(chain_out_valid),
      .chain_out_ready(chain_out_ready),
      .chain_out      (chain_out),
      .spill_valid    (spill_valid),
      .spill_ready    (spill_ready),
      .spill          (spill),
      .mac_lanes      (mac_lanes),
      .busy           (busy),
      .flush          (flush)
  );

  layer_t layers[$];
  hn_cluster_cfg_t cfgs[$];
  hn_flit_t act_stream[2][$];
  hn_flit_t weight_stream[$];
  hn_psum_pair_t chain_stream[$];
  hn_psum_pair_t reload_stream[$];
  int act_gate[2][$];
  int weight_gate[$];
  bit layer_ended[MaxLayers];
  bit [4:0] driver_done;
  bit drivers_hold;
  bit drivers_stop;
  int layer_pairs[MaxLayers];
  int dest_stall[3];
  int chain_gap;
  longint overlap_cycles;
  longint early_cycles[3];
  longint hold_cycles;
  string case_name;
  expect_t expected[3][$];
  longint expected_lanes;
  longint seen_lanes;
  longint cycle;
  int passed;
  int failed;
  int errors;
  int seed;
  int stall;
  int gap;
  bit drivers_go = 1'b0;

  initial begin
    clk = 1'b0;
    clk_on = 1'b1;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Build an identifier formula
  function automatic hn_formula_t formula(int row_shift, int row_mask, int row_mult, int col_shift,
                                          int col_mask, int col_mult, int offset);
    hn_formula_t value;
    value.row_shift = 8'(row_shift);
    value.row_mask = 8'(row_mask);
    value.row_mult = 8'(row_mult);
    value.col_shift = 8'(col_shift);
    value.col_mask = 8'(col_mask);
    value.col_mult = 8'(col_mult);
    value.offset = 16'(offset);
    return value;
  endfunction

  // Signed weight of filter m and input channel c, a byte or a nibble
  function automatic int weight_of(logic [7:0] weights[int], int layer, int pass, int m, int c);
    return int'($signed(weights[(layer*4+pass)*8192+m*128+c]));
  endfunction

  logic [7:0] weight_mem[int];
  logic [7:0] act_mem[int];

  function automatic int act_key(int layer, int pass, int pixel, int fmap, int channel);
    return (((layer * 4 + pass) * 256 + pixel) * 2 + fmap) * 128 + channel;
  endfunction

  // Pending expectations over all destinations
  function automatic int expected_count();
    return expected[DestPost].size() + expected[DestChain].size() + expected[DestSpill].size();
  endfunction

  // Build the configuration, streams and expected pairs of one layer
  task automatic add_layer(layer_t layer);
    hn_cluster_cfg_t value;
    int index;
    int groups_per_pe;
    int in_channels;
    int act_first[2];
    int positions;
    index = layers.size();
    layers.push_back(layer);
    groups_per_pe = 1 << layer.group_log2;
    in_channels = InChannels * groups_per_pe;
    positions = (layer.outputs - 1) * layer.stride + 1;

    value = '0;
    value.layer_parity = layer.parity;
    value.layer.kind = LAYER_CONV;
    value.layer.filter_rows = 8'd1;
    value.layer.filter_cols = 8'd1;
    value.layer.stride = 8'(layer.stride);
    value.layer.int4 = 8'(layer.int4);
    value.layer.in_channels = 16'(in_channels);
    value.layer.out_channels = 16'(PassChannels * layer.passes);
    value.mapping.filters = 8'(FiltersPerPe);
    value.mapping.channels_per_flit = 8'd8;
    value.mapping.group_log2 = 8'(layer.group_log2);
    value.mapping.fmaps = 8'(layer.fmaps);
    value.mapping.channel_passes = 16'(layer.channel_passes);
    value.mapping.fmap_out_row_step = 16'(FmapRowStep);
    value.mapping.out_row_pass_step = 16'(RowStep);
    value.mapping.outputs_per_pass = 16'(layer.outputs);
    value.mapping.passes = 16'(layer.passes);
    value.mapping.chain_start_rows = 8'b0001;
    value.mapping.chain_end_rows = 8'b1000;
    value.mapping.cluster_enable = 16'hffff;
    value.mapping.pe_row_enable = 8'hf;
    value.mapping.pe_col_enable = 8'(layer.col_enable);
    value.mapping.act_row = formula(0, 255, 1, 0, 0, 0, 0);
    value.mapping.act_col = formula(0, 0, 0, 0, 0, 0, 0);
    value.mapping.act_half = formula(0, 0, 0, 0, 0, 0, 0);
    value.mapping.act_port = layer.one_port ? formula(0, 0, 0, 0, 0, 0, 0) :
        formula(1, 1, 1, 0, 0, 0, 0);
    value.mapping.w_row = formula(0, 255, 1, 0, 0, 0, 0);
    value.mapping.w_col = formula(0, 0, 0, 0, 255, 1, 0);
    value.mapping.out_ch = formula(0, 0, 0, 0, 255, FiltersPerPe, 0);
    value.mapping.out_row = formula(0, 0, 0, 0, 0, 0, 3);
    value.mapping.out_col = formula(0, 0, 0, 0, 0, 0, 100);
    value.mapping.out_ch_pass_step = 16'(PassChannels);
    value.placement.dest = layer.dest;
    value.placement.chain_in = layer.chain_in;
    value.placement.reload_in = layer.reload_in;

    // Leave the cluster out as the top level does, by clearing its PE enables
    if (!layer.used) begin
      value.mapping.pe_row_enable = '0;
      value.mapping.pe_col_enable = '0;
      cfgs.push_back(value);
      return;
    end
    cfgs.push_back(value);
    act_first[0] = act_stream[0].size();
    act_first[1] = act_stream[1].size();

    for (int pass = 0; pass < layer.passes; pass++) begin
      // Weights: PE (pr, pc) holds filters 8pc.. of input channels of its groups
      for (int m = 0; m < PassChannels; m++) begin
        for (int c = 0; c < in_channels; c++) begin
          logic [7:0] w;
          w = layer.int4 ? 8'($signed(4'($urandom))) : 8'($urandom);
          if ($urandom_range(0, 9) == 0) w = layer.int4 ? 8'hf8 : 8'h80;
          weight_mem[(index*4+pass)*8192+m*128+c] = w;
        end
      end
      for (int pe = 0; pe < PES_PER_CLUSTER; pe++) begin
        int pr;
        int pc;
        logic [7:0] bytes[96];
        int count;
        pr = pe / PE_DIM;
        pc = pe % PE_DIM;
        if (!layer.col_enable[pc]) continue;
        foreach (bytes[b]) bytes[b] = '0;
        count = 0;
        for (int gi = 0; gi < groups_per_pe; gi++) begin
          for (int c = 0; c < 8; c++) begin
            for (int f = 0; f < FiltersPerPe; f++) begin
              int unit;
              int channel;
              logic [7:0] w;
              unit = (gi * 8 + c) * FiltersPerPe + f;
              channel = (pr * groups_per_pe + gi) * 8 + c;
              w = weight_mem[(index*4+pass)*8192+(pc*FiltersPerPe+f)*128+channel];
              if (layer.int4) begin
                if (unit % 2 == 0) bytes[unit/2][3:0] = w[3:0];
                else bytes[unit/2][7:4] = w[3:0];
                count = unit / 2 + 1;
              end else begin
                bytes[unit] = w;
                count = unit + 1;
              end
            end
          end
        end
        for (int word = 0; word < (count + 7) / 8; word++) begin
          hn_flit_t flit;
          flit = '0;
          flit.tag.layer_parity = layer.parity;
          flit.tag.pass_parity = 1'(pass);
          flit.tag.row = 8'(pr);
          flit.tag.col = 8'(pc);
          for (int b = 0; b < 8; b++) flit.data[b*8+:8] = bytes[word*8+b];
          weight_stream.push_back(flit);
          // Hold one first-pass word until the previous layer has ended, which cuts its preload
          weight_gate.push_back(
              (pass == 0 && pe == layer.gate_pe && word == layer.gate_word) ? index - 1 : -1);
        end
      end

      // Activations: flit row tag is the channel group of the PE row, every input position sent
      // Each PE row takes its groups of fmap 0, then of fmap 1
      for (int position = 0; position < positions; position++) begin
        for (int fmap = 0; fmap < layer.fmaps; fmap++) begin
          for (int group = 0; group < Groups * groups_per_pe; group++) begin
            hn_flit_t flit;
            int port;
            flit = '0;
            flit.tag.layer_parity = layer.parity;
            flit.tag.pass_parity = 1'(pass);
            flit.tag.row = 8'(group / groups_per_pe);
            flit.tag.col_all = 1'b1;
            for (int b = 0; b < 8; b++) begin
              logic [7:0] a;
              a = ($urandom_range(0, 3) == 0) ? 8'h00 : 8'($urandom);
              act_mem[act_key(index, pass, position, fmap, group*8+b)] = a;
              flit.data[b*8+:8] = a;
            end
            port = layer.one_port ? 0 : (group / groups_per_pe) / 2;
            act_stream[port].push_back(flit);
            act_gate[port].push_back(-1);
          end
        end
      end

      // Expected pairs, from the layer definition and the output stage rules
      begin
        int out_pass;
        int channel_pass;
        int passes_per_output;
        int dest;
        int last_col;
        passes_per_output = (layer.channel_passes == 0) ? 1 : layer.channel_passes;
        out_pass = pass / passes_per_output;
        channel_pass = pass % passes_per_output;
        case (layer.dest)
          PSUM_DEST_CHAIN: dest = DestChain;
          PSUM_DEST_SPILL: dest = (channel_pass == passes_per_output - 1) ? DestPost : DestSpill;
          default: dest = DestPost;
        endcase
        last_col = 0;
        for (int pc = 0; pc < PE_DIM; pc++) if (layer.col_enable[pc]) last_col = pc;
        for (int pixel = 0; pixel < layer.outputs; pixel++) begin
          for (int pc = 0; pc < PE_DIM; pc++) begin
            if (!layer.col_enable[pc]) continue;
            for (int fmap = 0; fmap < layer.fmaps; fmap++) begin
              for (int pair = 0; pair < FiltersPerPe / 2; pair++) begin
                expect_t item;
                hn_psum_pair_t added;
                item.layer = index;
                item.pair = '0;
                item.pair.layer_parity = layer.parity;
                item.pair.end_marker = (pass == layer.passes - 1) && (pixel == layer.outputs - 1)
                    && (pc == last_col) && (fmap == layer.fmaps - 1) && (pair == FiltersPerPe / 2 - 1);
                item.pair.lane_valid = 2'b11;
                item.pair.row = OUT_ROW_W'(3 + out_pass * RowStep + fmap * FmapRowStep);
                item.pair.col = OUT_COL_W'(100 + pixel);
                item.pair.channel = OUT_CH_W'(out_pass * PassChannels + pc * FiltersPerPe + 2 * pair);
                for (int lane = 0; lane < 2; lane++) begin
                  int sum;
                  int m;
                  m   = pc * FiltersPerPe + 2 * pair + lane;
                  sum = 0;
                  for (int c = 0; c < in_channels; c++) begin
                    sum += weight_of(weight_mem, index, pass, m, c) *
                        int'($signed(act_mem[act_key(index, pass, pixel*layer.stride, fmap, c)]));
                  end
                  item.pair.value[lane] = sum;
                end

                // The cluster above sends a pair with the same coordinates
                if (layer.chain_in) begin
                  added = item.pair;
                  added.value[0] = $urandom;
                  added.value[1] = $urandom;
                  chain_stream.push_back(added);
                  item.pair.value[0] += added.value[0];
                  item.pair.value[1] += added.value[1];
                end

                // The reload reader sends values and the layer parity in every later channel pass
                if (layer.reload_in && channel_pass != 0) begin
                  added = '0;
                  added.layer_parity = layer.parity;
                  added.end_marker = item.pair.end_marker;
                  added.lane_valid = 2'b11;
                  added.value[0] = $urandom;
                  added.value[1] = $urandom;
                  reload_stream.push_back(added);
                  item.pair.value[0] += added.value[0];
                  item.pair.value[1] += added.value[1];
                end
                expected[dest].push_back(item);
              end
            end
          end
        end
      end
      expected_lanes += longint'(layer.outputs * PE_DIM * $countones(
          4'(layer.col_enable)
      ) * 8 * groups_per_pe * FiltersPerPe * layer.fmaps);
    end

    // Send flits that match no PE after the layer has ended, ahead of its last flit
    for (int count = 0; count < layer.trailing; count++) begin
      hn_flit_t flit;
      flit = '0;
      flit.tag.layer_parity = layer.parity;
      flit.tag.pass_parity = 1'(layer.passes - 1);
      flit.tag.row = NoMatchRow;
      flit.tag.col_all = 1'b1;
      flit.data = {$urandom, $urandom};
      for (int port = 0; port < 2; port++) begin
        if (act_stream[port].size() > act_first[port]) begin
          act_stream[port].push_back(flit);
          act_gate[port].push_back(index);
        end
      end
      flit.tag.col_all = 1'b0;
      weight_stream.push_back(flit);
      weight_gate.push_back(index);
    end

    // Mark the last flit of the layer on every stream that carries it
    for (int port = 0; port < 2; port++) begin
      if (act_stream[port].size() > act_first[port]) begin
        act_stream[port][act_stream[port].size()-1].tag.last = 1'b1;
      end
    end
    weight_stream[weight_stream.size()-1].tag.last = 1'b1;
  endtask

  // Hold a trailing flit until its layer has ended at the output. A hold for a flush ends the wait,
  // because the flushed layer never ends and the driver must move on to the fresh stream.
  task automatic wait_gate(int gate);
    if (gate >= 0) begin
      while (!layer_ended[gate] && !drivers_hold) @(negedge clk);
      if (!drivers_hold) repeat (TrailDelay) @(negedge clk);
    end
  endtask

  // Drivers take the head of their queue and pop it only once it is taken. A hold parks them with
  // valid low, and a stop lets them return once their queue is empty.
  initial begin
    cfg_valid = 1'b0;
    cfg = '0;
    wait (drivers_go);
    forever begin
      bit taken;
      @(negedge clk);
      cfg_valid = 1'b0;
      if (drivers_stop && cfgs.size() == 0) break;
      if (drivers_hold || cfgs.size() == 0) continue;
      cfg_valid = 1'b1;
      cfg = cfgs[0];
      do begin
        @(posedge clk);
        taken = cfg_ready;
      end while (!taken && !drivers_hold);
      if (taken) void'(cfgs.pop_front());
    end
    driver_done[3] = 1'b1;
  end

  for (genvar port = 0; port < 2; port++) begin : g_act_driver
    initial begin
      act_valid[port] = 1'b0;
      act_flit[port]  = '0;
      wait (drivers_go);
      forever begin
        bit taken;
        @(negedge clk);
        act_valid[port] = 1'b0;
        if (drivers_stop && act_stream[port].size() == 0) break;
        if (drivers_hold || act_stream[port].size() == 0) continue;
        if ($urandom_range(0, 99) < gap) repeat ($urandom_range(1, 3)) @(negedge clk);
        wait_gate(act_gate[port][0]);
        if (drivers_hold || act_stream[port].size() == 0) continue;
        act_valid[port] = 1'b1;
        act_flit[port]  = act_stream[port][0];
        do begin
          @(posedge clk);
          taken = act_ready[port];
        end while (!taken && !drivers_hold);
        if (taken) begin
          void'(act_stream[port].pop_front());
          void'(act_gate[port].pop_front());
        end
      end
      driver_done[port] = 1'b1;
    end
  end

  initial begin
    weight_valid = 1'b0;
    weight_flit  = '0;
    wait (drivers_go);
    forever begin
      bit taken;
      @(negedge clk);
      weight_valid = 1'b0;
      if (drivers_stop && weight_stream.size() == 0) break;
      if (drivers_hold || weight_stream.size() == 0) continue;
      if ($urandom_range(0, 99) < gap) repeat ($urandom_range(1, 3)) @(negedge clk);
      wait_gate(weight_gate[0]);
      if (drivers_hold || weight_stream.size() == 0) continue;
      weight_valid = 1'b1;
      weight_flit  = weight_stream[0];
      do begin
        @(posedge clk);
        taken = weight_ready;
      end while (!taken && !drivers_hold);
      if (taken) begin
        void'(weight_stream.pop_front());
        void'(weight_gate.pop_front());
      end
    end
    driver_done[2] = 1'b1;
  end

  // Play the cluster above and the reload reader
  initial begin
    chain_in_valid = 1'b0;
    chain_in = '0;
    wait (drivers_go);
    forever begin
      bit taken;
      @(negedge clk);
      chain_in_valid = 1'b0;
      if (drivers_stop && chain_stream.size() == 0) break;
      if (drivers_hold || chain_stream.size() == 0) continue;
      if ($urandom_range(0, 99) < chain_gap) repeat ($urandom_range(1, 6)) @(negedge clk);
      if (drivers_hold || chain_stream.size() == 0) continue;
      chain_in_valid = 1'b1;
      chain_in = chain_stream[0];
      do begin
        @(posedge clk);
        taken = chain_in_ready;
      end while (!taken && !drivers_hold);
      if (taken) void'(chain_stream.pop_front());
    end
    driver_done[4] = 1'b1;
  end

  initial begin
    reload_valid = 1'b0;
    reload = '0;
    wait (drivers_go);
    forever begin
      bit taken;
      @(negedge clk);
      reload_valid = 1'b0;
      if (drivers_stop && reload_stream.size() == 0) break;
      if (drivers_hold || reload_stream.size() == 0) continue;
      if ($urandom_range(0, 99) < chain_gap) repeat ($urandom_range(1, 6)) @(negedge clk);
      if (drivers_hold || reload_stream.size() == 0) continue;
      reload_valid = 1'b1;
      reload = reload_stream[0];
      do begin
        @(posedge clk);
        taken = reload_ready;
      end while (!taken && !drivers_hold);
      if (taken) void'(reload_stream.pop_front());
    end
  end

  // Stall every destination at random
  always @(negedge clk) begin
    post_ready <= ($urandom_range(0, 99) >= dest_stall[DestPost]);
    chain_out_ready <= ($urandom_range(0, 99) >= dest_stall[DestChain]);
    spill_ready <= ($urandom_range(0, 99) >= dest_stall[DestSpill]);
  end

  // Compare a pair leaving on one destination with the head of its queue
  task automatic check_pair(int dest, string name, hn_psum_pair_t pair);
    expect_t item;
    if (expected[dest].size() == 0) begin
      $display("ERROR: unexpected pair on %s: %h", name, pair);
      errors++;
      return;
    end
    item = expected[dest].pop_front();
    layer_pairs[item.layer]++;
    if (pair !== item.pair) begin
      errors++;
      if (errors <= 5) begin
        $display(
            "ERROR: %s layer %0d got ch %0d row %0d col %0d end %b lanes %b parity %b values %0d %0d",
            name, item.layer, pair.channel, pair.row, pair.col, pair.end_marker, pair.lane_valid,
            pair.layer_parity, $signed(pair.value[0]), $signed(pair.value[1]));
        $display("       expected ch %0d row %0d col %0d end %b lanes %b parity %b values %0d %0d",
                 item.pair.channel, item.pair.row, item.pair.col, item.pair.end_marker,
                 item.pair.lane_valid, item.pair.layer_parity, $signed(item.pair.value[0]),
                 $signed(item.pair.value[1]));
      end
    end
    if (item.pair.end_marker) begin
      layer_ended[item.layer] = 1'b1;
      $display("layer %0d: end marker seen on %s at cycle %0d, %0d errors so far", item.layer,
               name, cycle, errors);
    end
  endtask

  // Compare every pair leaving the cluster
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (post_valid && post_ready) check_pair(DestPost, "post", post);
      if (chain_out_valid && chain_out_ready) check_pair(DestChain, "chain", chain_out);
      if (spill_valid && spill_ready) check_pair(DestSpill, "spill", spill);
    end
    if (rst_n) seen_lanes += longint'(mac_lanes);
    // Count cycles in which a pair waits on the chain while a PE already computes the next layer
    if (rst_n && chain_out_valid && u_cluster.g_pe[0].u_pe.layer_active
        && u_cluster.g_pe[0].u_pe.cfg_q.layer_parity != chain_out.layer_parity) begin
      overlap_cycles++;
    end
    // Count flits held for an unpublished layer after the first, and publications held by the switch
    if (rst_n && u_cluster.u_seq.publish_count != '0) begin
      for (int port = 0; port < 3; port++) begin
        if (u_cluster.u_switch.head_valid[port] && u_cluster.u_switch.port_distance[port] == '0) begin
          early_cycles[port]++;
        end
      end
    end
    if (rst_n && u_cluster.u_switch.layer_hold && u_cluster.u_seq.raw_valid_q
        && u_cluster.u_seq.state_q == u_cluster.u_seq.SEQ_IDLE
        && u_cluster.u_seq.pending_q[u_cluster.u_seq.write_slot_q] == '0) begin
      hold_cycles++;
    end
  end

  // Count preloads by how each PE starts its next layer
  int preload_full;
  int preload_partial;
  int preload_half1;
  int fallback_next;
  int fallback_current;
  longint preload_words;
  longint preload_past_disabled;
  logic [PES_PER_CLUSTER-1:0] preload_started;
  logic [PES_PER_CLUSTER-1:0] leaving_pe;
  logic [PES_PER_CLUSTER-1:0] has_run;

  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_preload_count
    assign preload_started[pe] = (u_cluster.g_pe[pe].u_pe.u_fetch.preload_word_q != '0);
    // A PE still running a layer while the next one leaves it out
    assign leaving_pe[pe] = u_cluster.pe_active[pe] && u_cluster.consumer_offer[pe]
        && !u_cluster.g_pe[pe].pe_cfg.enabled;

    always @(posedge clk) begin
      if (!rst_n || flush) begin
        has_run[pe] <= 1'b0;
      end else if (u_cluster.consumer_take[pe]) begin
        has_run[pe] <= 1'b1;
        if (preload_started[pe]) begin
          if (u_cluster.g_pe[pe].u_pe.u_fetch.preload_full_q) preload_full++;
          else preload_partial++;
          if (u_cluster.g_pe[pe].u_pe.u_fetch.fill_half_q) preload_half1++;
        end
        if (has_run[pe] && u_cluster.g_pe[pe].u_pe.cfg_q.enabled
            && u_cluster.g_pe[pe].pe_cfg.enabled) begin
          if (u_cluster.g_pe[pe].u_pe.cfg_q.weight_double && !u_cluster.g_pe[pe].pe_cfg.weight_double)
            fallback_next++;
          if (!u_cluster.g_pe[pe].u_pe.cfg_q.weight_double && u_cluster.g_pe[pe].pe_cfg.weight_double)
            fallback_current++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_cluster.pe_weight_preload_take != '0) begin
      preload_words += longint'($countones(u_cluster.pe_weight_preload_take));
      if (leaving_pe != '0) preload_past_disabled++;
    end
  end

  // Report a directed check
  task automatic check_count(input bit ok, input string pass_text, input string fail_text);
    if (ok) begin
      $display("%s: pass", pass_text);
      passed++;
    end else begin
      $display("ERROR: %s", fail_text);
      failed++;
    end
  endtask

  // Offer one flit on every port until all three wait at the switch heads
  task automatic park_flits(input bit parity, output bit parked);
    hn_flit_t flit;
    flit = '0;
    flit.tag.layer_parity = parity;
    flit.tag.row_all = 1'b1;
    flit.tag.col_all = 1'b1;
    @(negedge clk);
    act_valid = 2'b11;
    act_flit = {flit, flit};
    weight_valid = 1'b1;
    weight_flit = flit;
    repeat (8) @(negedge clk);
    act_valid = 2'b00;
    weight_valid = 1'b0;
    repeat (4) @(negedge clk);
    parked = (u_cluster.u_switch.head_valid == 3'b111);
  endtask

  // Check the cluster is back in its reset state with nothing parked
  task automatic check_clear(input string step);
    repeat (4) @(negedge clk);
    if (u_cluster.u_switch.head_valid != '0 || busy || post_valid || !cfg_ready) begin
      $display("ERROR: %s: heads %b busy %b post %b cfg_ready %b", step,
               u_cluster.u_switch.head_valid, busy, post_valid, cfg_ready);
      failed++;
    end else begin
      $display("%s: pass, switch empty and cluster idle", step);
      passed++;
    end
  endtask

  // Drop parked flits with a flush, then with a reset while the cluster clock is stopped
  task automatic run_clear_steps(input bit parity);
    bit parked;
    park_flits(parity, parked);
    if (!parked) begin
      $display("ERROR: flush step: flits did not park at the switch heads (%b)",
               u_cluster.u_switch.head_valid);
      failed++;
    end
    @(negedge clk);
    flush = 1'b1;
    repeat (FLUSH_CYCLES) @(negedge clk);
    flush = 1'b0;
    check_clear("flush with flits waiting");

    park_flits(parity, parked);
    if (!parked) begin
      $display("ERROR: reset step: flits did not park at the switch heads (%b)",
               u_cluster.u_switch.head_valid);
      failed++;
    end
    @(negedge clk);
    clk_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (7) @(negedge clk);

    // Check every input port is closed in reset
    if (cfg_ready || act_ready != '0 || weight_ready || chain_in_ready || reload_ready) begin
      $display("ERROR: reset step: ready in reset (cfg %b, act %b, weight %b, chain %b, reload %b)",
               cfg_ready, act_ready, weight_ready, chain_in_ready, reload_ready);
      failed++;
    end else begin
      $display("reset step: pass, every input port closed in reset");
      passed++;
    end
    rst_n = 1'b1;
    @(negedge clk);
    clk_on = 1'b1;
    check_clear("reset with the cluster clock stopped");
  endtask

  // Draw the psum routes of a layer for the chaining, spill and reload cases
  function automatic void set_routes(ref layer_t layer, input int index);
    int pick;
    case (case_name)
      "chain": begin
        layer.chain_in = 1'b1;
        layer.dest = (index % 2 == 0) ? PSUM_DEST_CHAIN : PSUM_DEST_POST;
        layer.fmaps = (index % 3 == 2 && layer.group_log2 == 0) ? 2 : 1;
      end
      "reload": begin
        layer.channel_passes = 2;
        layer.passes = 2 * $urandom_range(1, 2);
        layer.reload_in = 1'b1;
        layer.dest = (index % 2 == 0) ? PSUM_DEST_POST : PSUM_DEST_SPILL;
      end
      "spill": begin
        layer.channel_passes = (index % 3 == 2) ? 1 : $urandom_range(2, 3);
        layer.passes = (layer.channel_passes == 2) ? 2 * $urandom_range(1, 2) :
            layer.channel_passes;
        layer.dest = PSUM_DEST_SPILL;
      end
      "both": begin
        layer.channel_passes = 2;
        layer.passes = 2 * $urandom_range(1, 2);
        layer.chain_in = 1'b1;
        layer.reload_in = 1'b1;
        case (index % 3)
          0: layer.dest = PSUM_DEST_SPILL;
          1: layer.dest = PSUM_DEST_CHAIN;
          default: layer.dest = PSUM_DEST_POST;
        endcase
      end
      "fmaps": begin
        layer.fmaps  = (layer.group_log2 == 0) ? 2 : 1;
        layer.stride = (index % 2 == 0) ? 2 : 1;
      end
      "flush", "random": begin
        pick = $urandom_range(0, 3);
        layer.channel_passes = (pick >= 2) ? 2 : 0;
        if (pick >= 2) layer.passes = 2 * $urandom_range(1, 2);
        layer.chain_in  = 1'($urandom_range(0, 1));
        layer.reload_in = (pick >= 2) && ($urandom_range(0, 1) != 0);
        case ($urandom_range(
            0, 2
        ))
          0: layer.dest = PSUM_DEST_POST;
          1: layer.dest = PSUM_DEST_CHAIN;
          default: layer.dest = PSUM_DEST_SPILL;
        endcase
        layer.fmaps = (layer.group_log2 == 0 && $urandom_range(0, 1) != 0) ? 2 : 1;
      end
      default: ;
    endcase
  endfunction

  // Flush in mid-stream: park the drivers, drop everything queued, and check the cluster is empty
  task automatic flush_mid_stream();
    // Raise the flush with the hold, because a driver withdraws its offer when held
    $display("flush: dropping the stream at cycle %0d", cycle);
    drivers_hold = 1'b1;
    flush = 1'b1;
    repeat (2) @(negedge clk);
    cfgs.delete();
    foreach (act_stream[port]) begin
      act_stream[port].delete();
      act_gate[port].delete();
    end
    weight_stream.delete();
    weight_gate.delete();
    chain_stream.delete();
    reload_stream.delete();
    foreach (expected[dest]) expected[dest].delete();
    repeat (FLUSH_CYCLES - 2) @(negedge clk);
    flush = 1'b0;
    check_clear("flush in mid-stream");
    seen_lanes = 0;
    expected_lanes = 0;
  endtask

  initial begin
    int parity;
    int flush_layer;
    cycle = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    expected_lanes = 0;
    seen_lanes = 0;
    hold_cycles = 0;
    overlap_cycles = 0;
    driver_done = '0;
    drivers_hold = 1'b0;
    drivers_stop = 1'b0;
    foreach (early_cycles[port]) early_cycles[port] = 0;
    foreach (layer_ended[layer]) layer_ended[layer] = 1'b0;
    foreach (layer_pairs[layer]) layer_pairs[layer] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stall = $urandom_range(0, 40);
    gap = $urandom_range(0, 30);
    chain_gap = $urandom_range(0, 40);
    dest_stall[DestPost] = stall;
    dest_stall[DestChain] = $urandom_range(0, 60);
    dest_stall[DestSpill] = $urandom_range(0, 60);

    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    // Drain the chain slowly so that the next layer starts while a chain still drains
    if (case_name == "chain") dest_stall[DestChain] = 75;
    $display(
        "tb_hn_cluster: seed %0d, case %s, stall post %0d%% chain %0d%% spill %0d%%, gaps %0d%% added %0d%%",
        seed, case_name, dest_stall[DestPost], dest_stall[DestChain], dest_stall[DestSpill], gap,
        chain_gap);

    parity = 0;
    for (int index = 0; index < 6; index++) begin
      layer_t layer;
      layer.int4 = (index >= 4) ? 1'b1 : 1'(index % 2);
      layer.parity = 1'(parity);
      layer.outputs = $urandom_range(2, 7);
      layer.stride = 1;
      layer.passes = $urandom_range(1, 3);
      layer.group_log2 = (index >= 4) ? 1 : 0;
      layer.used = 1'b1;
      layer.one_port = 1'b0;
      layer.trailing = 0;
      layer.fmaps = 1;
      layer.channel_passes = 0;
      layer.dest = PSUM_DEST_POST;
      layer.chain_in = 1'b0;
      layer.reload_in = 1'b0;
      layer.col_enable = 4'hf;
      layer.gate_pe = -1;
      layer.gate_word = 0;
      case (case_name)
        // Used, left out, used: the next layer's flits reach the switch before it is published
        "skip": layer.used = (index != 1) && (index != 3);
        // Activation port 1 unused in two layers in a row
        "port": layer.one_port = (index == 1) || (index == 2) || (index == 4);
        // Flits that match no PE trail every layer after all PEs have finished it
        "trailing": layer.trailing = 1 + index % 3;
        // Layers of the same parity two apart with nothing for the cluster between them
        "parity": layer.used = (index == 0) || (index == 3) || (index == 5);
        // Stride 2 and stride 1 in turn, so each layer's input position count differs from the last
        "stride": layer.stride = (index % 2 == 0) ? 2 : 1;
        "random", "chain", "reload", "spill", "both", "fmaps", "flush": set_routes(layer, index);
        // Layers of at most 48 weight bytes per PE and pass, with odd pass counts so that layers
        // start in both halves, and two held words that cut the preload short
        "preload", "preload_flush": begin
          layer.int4 = 1'b1;
          layer.group_log2 = 0;
          layer.passes = PreloadPasses[index];
          if (index == 2) begin
            layer.gate_pe   = 0;
            layer.gate_word = 2;
          end
          if (index == 4) layer.gate_pe = 9;
        end
        // Preloading and full-size layers in both orders: INT4, INT8, INT4, INT4, INT8, INT4
        "fallback": begin
          layer.int4 = (index != 1) && (index != 4);
          layer.group_log2 = 0;
        end
        // Every other layer leaves the fourth PE column out while it preloads
        "disable": begin
          layer.int4 = 1'b1;
          layer.group_log2 = 0;
          layer.col_enable = (index % 2 == 1) ? 4'b0111 : 4'hf;
        end
        default: begin
          $display("ERROR: unknown case %s", case_name);
          failed++;
        end
      endcase
      add_layer(layer);
      parity ^= 1;
    end

    flush = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    drivers_go = 1'b1;

    // Flush while the second layer is leaving, or while a PE holds preloaded weights, then run two
    // fresh layers
    if (case_name == "flush" || case_name == "preload_flush") begin
      flush_layer = 1;
      if (case_name == "flush") begin
        while (layer_pairs[flush_layer] < 4 && cycle < longint'(WatchdogCycles)) @(negedge clk);
      end else begin
        while (preload_started == '0 && cycle < longint'(WatchdogCycles)) @(negedge clk);
        repeat (2) @(negedge clk);
        check_count(preload_started != '0, "preload flush: PEs hold preloaded words at the flush",
                    "preload flush: no PE holds preloaded words at the flush");
      end
      flush_mid_stream();
      parity = 0;
      for (int index = 0; index < 2; index++) begin
        layer_t layer;
        layer.int4 = (case_name == "preload_flush") ? 1'b1 : 1'(index);
        layer.parity = 1'(parity);
        layer.outputs = $urandom_range(2, 5);
        layer.stride = 1;
        layer.passes = $urandom_range(1, 2);
        layer.group_log2 = 0;
        layer.used = 1'b1;
        layer.one_port = 1'b0;
        layer.trailing = 0;
        layer.fmaps = 1;
        layer.channel_passes = 0;
        layer.dest = PSUM_DEST_POST;
        layer.chain_in = 1'b0;
        layer.reload_in = 1'b0;
        layer.col_enable = 4'hf;
        layer.gate_pe = -1;
        layer.gate_word = 0;
        set_routes(layer, index);
        add_layer(layer);
        parity ^= 1;
      end
      drivers_hold = 1'b0;
    end

    while (expected_count() != 0 && cycle < longint'(WatchdogCycles)) @(posedge clk);
    if (expected_count() != 0) begin
      $display("ERROR: watchdog at cycle %0d with %0d post, %0d chain, %0d spill pairs outstanding",
               cycle, expected[DestPost].size(), expected[DestChain].size(),
               expected[DestSpill].size());
      $display("       ports valid %b ready %b, weight valid %b ready %b, busy %b", act_valid,
               act_ready, weight_valid, weight_ready, busy);
      errors++;
    end
    repeat (20) @(posedge clk);

    if (errors == 0) passed++;
    else failed++;
    if (seen_lanes == expected_lanes && !busy) begin
      passed++;
      $display("mac lanes: pass, %0d; cluster idle", seen_lanes);
    end else begin
      failed++;
      $display("ERROR: mac lanes %0d, expected %0d, busy %b", seen_lanes, expected_lanes, busy);
    end
    if (chain_stream.size() != 0 || reload_stream.size() != 0) begin
      failed++;
      $display("ERROR: %0d chained and %0d reloaded pairs never taken", chain_stream.size(),
               reload_stream.size());
    end

    // Let every stream finish before the flush and reset steps drive the ports
    drivers_stop = 1'b1;
    while (driver_done != 5'b11111 && cycle < longint'(WatchdogCycles)) @(posedge clk);
    if (driver_done != 5'b11111) begin
      $display("ERROR: streams not finished (%b)", driver_done);
      failed++;
    end

    // Check the directed cases met the condition they were written for
    $display(
        "flits waiting for their layer: act0 %0d act1 %0d weight %0d cycles; slot held %0d cycles",
        early_cycles[0], early_cycles[1], early_cycles[2], hold_cycles);
    if (case_name == "skip" || case_name == "parity") begin
      if (early_cycles[2] != 0) begin
        $display("early flits: pass, weight flits waited for their layer");
        passed++;
      end else begin
        $display("ERROR: early flits: no weight flit arrived ahead of its layer");
        failed++;
      end
    end
    if (case_name == "port") begin
      if (early_cycles[1] != 0) begin
        $display("early flits: pass, port 1 flits waited for their layer");
        passed++;
      end else begin
        $display("ERROR: early flits: no port 1 flit arrived ahead of its layer");
        failed++;
      end
    end
    if (case_name == "chain") begin
      if (overlap_cycles != 0) begin
        $display("chain drain: pass, the next layer ran for %0d cycles while a chain drained",
                 overlap_cycles);
        passed++;
      end else begin
        $display("ERROR: chain drain: no layer started while a chain drained");
        failed++;
      end
    end
    if (case_name == "trailing") begin
      if (hold_cycles != 0) begin
        $display("slot hold: pass, a configuration waited for trailing flits");
        passed++;
      end else begin
        $display("ERROR: slot hold: no configuration waited for trailing flits");
        failed++;
      end
    end
    $display(
        "preload: %0d words, %0d full and %0d partial starts, %0d in half 1; fallback %0d into and %0d out of full-size layers",
        preload_words, preload_full, preload_partial, preload_half1, fallback_next,
        fallback_current);
    if (case_name == "preload") begin
      check_count(preload_full != 0, "preload: full preloads", "preload: no full preload");
      check_count(preload_partial != 0, "preload: partial preloads finished after the switch",
                  "preload: no partial preload");
      check_count(preload_half1 != 0, "preload: layers started in half 1",
                  "preload: no layer started in half 1");
    end
    if (case_name == "fallback") begin
      check_count(fallback_next != 0 && fallback_current != 0 && preload_full != 0,
                  "fallback: both orders fell back and INT4 pairs preloaded",
                  "fallback: a fallback order or the preload was not seen");
    end
    if (case_name == "disable") begin
      check_count(preload_past_disabled != 0,
                  "disable: PEs preloaded while a PE the next layer leaves out still ran",
                  "disable: no preload passed a PE the next layer leaves out");
    end
    run_clear_steps(1'(parity));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
