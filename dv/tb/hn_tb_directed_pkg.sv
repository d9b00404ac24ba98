// Directed layer plans

package hn_tb_directed_pkg;
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_ref_model_pkg::*;
  import hn_mapping_model_pkg::*;

  // Row buffer of a feeder, as the specification states it
  localparam int FEEDER_ROW_WORDS = 128;
  localparam int FEEDER_REUSE_MAX = 3;

  // Accesses accepted at the buffer's requester ports
  class hn_tb_buffer_counts;
    bit enabled;
    int ports;
    longint reads[];
    longint writes[];
    longint first_cycle[];
    longint last_cycle[];
    longint total;
    bit record;
    longint times[int][$];

    // Bank, feeder and output-stage cycles of the counted span
    longint span;
    longint bank_busy[GB_BANKS];
    longint bank_conflict[GB_BANKS];
    longint feeder_busy[$];
    longint feeder_buffer_wait[$];
    longint feeder_credit_wait[$];
    longint feeder_mesh_wait[$];
    longint feeder_row_wait[$];
    longint out_valid[$];
    longint out_pairs[$];
    longint out_wait[$];

    function new(int port_count);
      ports = port_count;
      reads = new[port_count];
      writes = new[port_count];
      first_cycle = new[port_count];
      last_cycle = new[port_count];
      clear();
    endfunction

    function void clear();
      foreach (reads[p]) begin
        reads[p] = 0;
        writes[p] = 0;
        first_cycle[p] = -1;
        last_cycle[p] = -1;
      end
      total = 0;
      times.delete();
      span = 0;
      foreach (bank_busy[b]) begin
        bank_busy[b] = 0;
        bank_conflict[b] = 0;
      end
      foreach (feeder_busy[f]) begin
        feeder_busy[f] = 0;
        feeder_buffer_wait[f] = 0;
        feeder_credit_wait[f] = 0;
        feeder_mesh_wait[f] = 0;
        feeder_row_wait[f] = 0;
      end
      foreach (out_valid[c]) begin
        out_valid[c] = 0;
        out_pairs[c] = 0;
        out_wait[c] = 0;
      end
    endfunction

    // Give each feeder and output-stage monitor its own counter slot
    function int add_feeder();
      feeder_busy.push_back(0);
      feeder_buffer_wait.push_back(0);
      feeder_credit_wait.push_back(0);
      feeder_mesh_wait.push_back(0);
      feeder_row_wait.push_back(0);
      return feeder_busy.size() - 1;
    endfunction

    function int add_output();
      out_valid.push_back(0);
      out_pairs.push_back(0);
      out_wait.push_back(0);
      return out_valid.size() - 1;
    endfunction

    function longint total_of(ref longint values[$]);
      longint value;
      value = 0;
      foreach (values[i]) value += values[i];
      return value;
    endfunction

    function longint max_of(ref longint values[$]);
      longint value;
      value = 0;
      foreach (values[i]) if (values[i] > value) value = values[i];
      return value;
    endfunction

    // Print the bank, feeder and output-stage figures of the counted span
    function void report(string what);
      string line;
      longint outputs;
      $display("%s: bank cycles over %0d counted cycles (busy / both requested)", what, span);
      line = "";
      foreach (bank_busy[b]) line = {line, $sformatf(" b%0d %0d/%0d", b, bank_busy[b], bank_conflict[b])};
      $display("%s:%s", what, line);
      $display(
          "%s: feeder cycles summed over %0d feeders: busy %0d, buffer wait %0d, output queue full %0d, mesh wait %0d, row buffer wait %0d",
          what, feeder_busy.size(), total_of(feeder_busy), total_of(feeder_buffer_wait),
          total_of(feeder_credit_wait), total_of(feeder_mesh_wait), total_of(feeder_row_wait));
      $display("%s: busiest feeder %0d busy cycles, longest buffer wait %0d cycles", what,
               max_of(feeder_busy), max_of(feeder_buffer_wait));
      outputs = 0;
      foreach (out_valid[c]) if (out_pairs[c] != 0) outputs++;
      $display(
          "%s: output stages sending %0d: %0d pairs in %0d valid cycles, %0d of them waiting, busiest stage valid %0d cycles",
          what, outputs, total_of(out_pairs), total_of(out_valid), total_of(out_wait),
          max_of(out_valid));
    endfunction

    function void count(int port, bit write, longint cycle);
      if (!enabled || port >= ports) return;
      if (write) writes[port]++;
      else reads[port]++;
      if (first_cycle[port] < 0) first_cycle[port] = cycle;
      last_cycle[port] = cycle;
      total++;
      if (record) times[port].push_back(cycle);
    endfunction

    // Earliest first and latest last access over a range of ports
    function longint first_of(int low, int high);
      longint value;
      value = -1;
      for (int p = low; p <= high && p < ports; p++) begin
        if (first_cycle[p] >= 0 && (value < 0 || first_cycle[p] < value)) value = first_cycle[p];
      end
      return value;
    endfunction

    function longint last_of(int low, int high);
      longint value;
      value = -1;
      for (int p = low; p <= high && p < ports; p++) begin
        if (last_cycle[p] > value) value = last_cycle[p];
      end
      return value;
    endfunction

    function longint sum_of(int low, int high);
      longint value;
      value = 0;
      for (int p = low; p <= high && p < ports; p++) value += reads[p] + writes[p];
      return value;
    endfunction
  endclass

  // Sorted access cycles of a range of ports
  function automatic void hn_tb_access_times(hn_tb_buffer_counts counts, int low, int high,
                                              ref longint merged[$]);
    merged.delete();
    for (int p = low; p <= high; p++) begin
      if (counts.times.exists(p)) foreach (counts.times[p][i]) merged.push_back(counts.times[p][i]);
    end
    merged.sort();
  endfunction

  class hn_tb_directed_globals;
    static hn_tb_buffer_counts buffer;
  endclass

  // Chain-end value of one output coordinate in one pass
  typedef struct {
    longint key;
    longint value;
  } hn_tb_psum_t;

  // A layer written out field by field, with its own mapping check
  class hn_tb_plan;
    string name;
    int mesh_dim = 4;

    // Reference layer and the descriptor's view of it
    hn_ref_layer model;
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_placement_t placement[MAX_CLUSTERS];
    hn_feeder_prog_t feeder[MAX_FEEDERS];
    hn_route_t act_route[MAX_CLUSTERS];
    hn_route_t weight_route[MAX_CLUSTERS];
    bit [63:0] stream_words[$];
    int last_header;
    int addressed_packets;
    int broadcast_packets;

    // Buffer image of the input region and the weight stream
    bit [7:0] input_words[];
    bit [7:0] weight_stream[];

    // Descriptor sections
    bit load_input;
    bit load_param;
    bit store;
    bit compute = 1'b1;
    bit record;
    hn_xfer_t input_xfer;
    hn_xfer_t param_xfer;
    hn_xfer_t store_xfer;

    // Memory placement
    longint unsigned input_address;
    longint unsigned input_pitch;
    longint unsigned weight_address;
    longint unsigned param_address;
    longint unsigned output_address;
    longint unsigned output_pitch;

    // Results of the mapping check
    int errors;
    longint produced[longint];
    int produced_count[longint];
    hn_map_flit_t pe_acts[int][$];
    hn_map_flit_t pe_weights[int][$];
    longint products;

    function new(string plan_name, int dim);
      name = plan_name;
      mesh_dim = dim;
      layer = '0;
      mapping = '0;
      foreach (placement[i]) placement[i] = '0;
      foreach (feeder[i]) feeder[i] = '0;
      foreach (act_route[i]) act_route[i] = '0;
      foreach (weight_route[i]) weight_route[i] = '0;
      input_xfer = '0;
      param_xfer = '0;
      store_xfer = '0;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 10) $display("PLAN %s: %s", name, text);
    endfunction

    function int out_groups();
      return (model.out_channels + 7) / 8;
    endfunction

    function int in_groups();
      return (model.in_channels + 7) / 8;
    endfunction

    // Random tensors and post-processing parameters for the reference layer
    function void fill(hn_tb_rng rng, bit int4, int shift_low, int shift_high);
      int weight_count;
      model.activation = new[model.in_height * model.in_width * model.in_channels];
      foreach (model.activation[i])
      model.activation[i] = rng.chance(12) ? 8'sd0 : byte'(rng.range(-128, 127));
      weight_count = model.out_channels * model.filter_rows * model.filter_cols;
      if (model.kind == KIND_CONV) weight_count *= model.in_channels;
      model.weight = new[weight_count];
      foreach (model.weight[i]) model.weight[i] = int4 ? byte'(rng.range(-8, 7)) : byte'(rng.range(-128, 127));
      model.bias  = new[model.out_channels];
      model.scale = new[model.out_channels];
      model.shift = new[model.out_channels];
      foreach (model.bias[m]) begin
        model.bias[m]  = rng.range(-4096, 4095);
        model.scale[m] = rng.range(1, 32767);
        if (rng.chance(15)) model.scale[m] = -model.scale[m];
        model.shift[m] = rng.range(shift_low, shift_high);
      end
      model.residual = new[model.out_height * model.out_width * model.out_channels];
      foreach (model.residual[i]) model.residual[i] = byte'(rng.range(-128, 127));
    endfunction

    // Buffer image of a dense tile with zero rows above and below and zero columns at the left
    function void image_input(int top, int bottom, int left);
      int width;
      int groups;
      width = model.in_width + left;
      groups = in_groups();
      input_words = new[(model.in_height + top + bottom) * width * groups * 8];
      foreach (input_words[i]) input_words[i] = 8'h00;
      for (int y = 0; y < model.in_height; y++) begin
        for (int x = 0; x < model.in_width; x++) begin
          for (int c = 0; c < model.in_channels; c++) begin
            input_words[(((y+top)*width+x+left)*groups)*8+c] =
                model.activation[(y*model.in_width+x)*model.in_channels+c];
          end
        end
      end
    endfunction

    // Append one weight packet; a broadcast packet sets row_all and col_all
    function void add_packet(int row, int col, bit row_all, bit col_all, int pass,
                             ref bit [7:0] bytes[]);
      hn_weight_header_t header;
      int words;
      words = (bytes.size() + 7) / 8;
      header = '0;
      header.words = 16'(words);
      header.row = TAG_ID_W'(row);
      header.col = TAG_ID_W'(col);
      header.row_all = row_all;
      header.col_all = col_all;
      header.pass_parity = pass[0];
      last_header = stream_words.size();
      stream_words.push_back(64'(header));
      for (int w = 0; w < words; w++) begin
        bit [63:0] word;
        word = '0;
        for (int b = 0; b < 8; b++) if (8 * w + b < bytes.size()) word[8*b+:8] = bytes[8*w+b];
        stream_words.push_back(word);
      end
      if (row_all && col_all) broadcast_packets++;
      else addressed_packets++;
    endfunction

    // Serialize the packets; the last one carries last_packet and the word count must be even
    function void build_stream();
      hn_weight_header_t header;
      header = hn_weight_header_t'(stream_words[last_header]);
      header.last_packet = 1'b1;
      stream_words[last_header] = 64'(header);
      if (stream_words.size() % 2 != 0) error("weight stream has an odd word count");
      weight_stream = new[stream_words.size() * 8];
      foreach (stream_words[w]) for (int b = 0; b < 8; b++) weight_stream[8*w+b] = stream_words[w][8*b+:8];
    endfunction

    // Layer section of a tile whose border rows and left columns the DMA already wrote
    function void layer_from_model(int top, int bottom, int left);
      layer.in_height = 16'(model.in_height + top + bottom);
      layer.in_width = 16'(model.in_width + left);
      layer.in_channels = 16'(model.in_channels);
      layer.out_channels = 16'(model.out_channels);
      layer.out_height = 16'(model.out_height);
      layer.out_width = 16'(model.out_width);
      layer.kind = model.kind == KIND_DEPTHWISE ? LAYER_DEPTHWISE : LAYER_CONV;
      layer.filter_rows = 8'(model.filter_rows);
      layer.filter_cols = 8'(model.filter_cols);
      layer.stride = 8'(model.stride);
      layer.pad_top = 8'(model.pad_top - top);
      layer.pad_left = 8'(model.pad_left - left);
      layer.act_mode = hn_act_mode_e'(model.act_mode);
      layer.act_max = 8'(model.act_max);
      layer.pool_mode = hn_pool_mode_e'(model.pool_mode);
      layer.residual_enable = 8'(model.residual_enable);
    endfunction

    function hn_xfer_t param_transfer();
      hn_xfer_t xfer;
      xfer = '0;
      xfer.address = param_address;
      xfer.region = layer.param_region;
      xfer.run_bytes = 16'(out_groups() * 128);
      xfer.count1 = 1;
      xfer.count2 = 1;
      xfer.count3 = 1;
      return xfer;
    endfunction

    // Dense store of the result tile, one pixel run per word group
    function hn_xfer_t store_transfer();
      hn_xfer_t xfer;
      xfer = '0;
      xfer.address = output_address;
      xfer.region = layer.output_region;
      xfer.run_bytes = 16'(model.result_width * out_groups() * 8);
      xfer.count1 = 1;
      xfer.count2 = 16'(model.result_height);
      xfer.stride2 = 32'(output_pitch);
      xfer.count3 = 1;
      return xfer;
    endfunction

    // Input load from a dense tile in memory, the DMA adding zero rows and left columns
    function hn_xfer_t input_transfer(int top, int bottom, int left);
      hn_xfer_t xfer;
      xfer = '0;
      xfer.address = input_address;
      xfer.region = layer.input_region;
      xfer.run_bytes = 16'(in_groups() * 8);
      xfer.count1 = 16'(model.in_width);
      xfer.stride1 = 32'(in_groups() * 8);
      xfer.count2 = 16'(model.in_height);
      xfer.stride2 = 32'(input_pitch);
      xfer.count3 = 1;
      xfer.pad_before1 = 8'(left);
      xfer.pad_before2 = 8'(top);
      xfer.pad_after2 = 8'(bottom);
      return xfer;
    endfunction

    // Regions in consecutive rows of all eight banks
    function hn_region_t wide_region(int words, ref int row_cursor);
      hn_region_t region;
      region = '0;
      region.bank_log2 = 2'd3;
      region.base_row = GB_ROW_W'(row_cursor);
      region.row_count = 12'((words + 7) / 8);
      row_cursor += (words + 7) / 8;
      if (row_cursor > GB_ROWS) error("regions do not fit in the buffer");
      return region;
    endfunction

    function void place_regions(ref int row_cursor);
      layer.input_region = wide_region(input_words.size() / 8, row_cursor);
      layer.output_region =
          wide_region(model.result_height * model.result_width * out_groups(), row_cursor);
      layer.param_region = wide_region(out_groups() * 16, row_cursor);
    endfunction

    // Region on the four banks from first_bank, starting at a row of its own cursor
    function hn_region_t half_region(int words, int first_bank, ref int row_cursor);
      hn_region_t region;
      region = '0;
      region.first_bank = GB_BANK_W'(first_bank);
      region.bank_log2 = 2'd2;
      region.base_row = GB_ROW_W'(row_cursor);
      region.row_count = 12'((words + 3) / 4);
      row_cursor += (words + 3) / 4;
      if (row_cursor > GB_ROWS) error("regions do not fit in the buffer");
      return region;
    endfunction

    // Keep feeder reads and packer writes on separate banks, the input on banks 0 to 3 and the
    // output on banks 4 to 7, with the parameters on either side
    function void place_split_regions(ref int input_cursor, ref int output_cursor,
                                      input bit param_with_input);
      layer.input_region = half_region(input_words.size() / 8, 0, input_cursor);
      layer.output_region =
          half_region(model.result_height * model.result_width * out_groups(), 4, output_cursor);
      if (param_with_input) layer.param_region = half_region(out_groups() * 16, 0, input_cursor);
      else layer.param_region = half_region(out_groups() * 16, 4, output_cursor);
    endfunction

    // Depthwise 3x3 on rows: filter rows on PE rows 0 to 2, output rows and channel halves on PE
    // columns, input rows reused diagonally. Feeder unit u (west or east of mesh row u / 2) feeds
    // cluster_run clusters with channel group u mod G and row blocks u / G + pass * (units / G).
    // The DMA writes the zero rows and left columns, the feeders pad the right edge.
    function void build_depthwise(hn_tb_rng rng, int mesh_rows, int cluster_run, bit int4);
      int groups;
      int units;
      int share;
      int block_rows;
      int blocks;
      int passes;
      int stride;
      int window_rows;
      int positions;
      int top;
      int bottom;
      int left;
      int width;
      int row_words;
      stride = model.stride;
      groups = in_groups();
      units = 2 * mesh_rows;
      share = units / groups;
      block_rows = 2 * cluster_run;
      blocks = model.out_height / block_rows;
      passes = blocks / share;
      if (share * groups != units || blocks * block_rows != model.out_height || passes * share != blocks)
        error("depthwise plan does not tile the layer");
      window_rows = (block_rows - 1) * stride + 3;
      positions = (model.out_width - 1) * stride + 3;
      top = model.pad_top;
      left = model.pad_left;
      bottom = (model.out_height - 1) * stride + 3 - model.in_height - top;
      if (bottom < 0) bottom = 0;
      width = model.in_width + left;
      row_words = width * groups;
      image_input(top, bottom, left);
      layer_from_model(top, bottom, left);
      layer.int4 = 8'(int4);

      // Mapping
      mapping.filters = 8'd4;
      mapping.channels_per_flit = 8'd4;
      mapping.group_log2 = 8'd0;
      mapping.fmaps = 8'd1;
      mapping.outputs_per_pass = 16'(model.out_width);
      mapping.passes = 16'(passes);
      mapping.chain_start_rows = 8'b0001;
      mapping.chain_end_rows = 8'b0100;
      mapping.pe_row_enable = 8'b0111;
      mapping.pe_col_enable = 8'b1111;
      mapping.act_row = formula(0, 3, 1, 1, block_rows - 1, stride, 0);
      mapping.act_col = '0;
      mapping.act_half = formula(0, 0, 0, 0, 1, 1, 0);
      mapping.act_port = formula(0, 0, 0, 3, 1, 1, 0);
      mapping.w_row = formula(0, 31, 1, 0, 0, 0, 0);
      mapping.w_col = formula(0, 0, 0, 0, 1, 1, 0);
      mapping.out_ch = formula(2, 7, 8, 0, 1, 4, 0);
      mapping.out_row = formula(5, 7, block_rows, 1, block_rows - 1, 1, 0);
      mapping.out_col = '0;
      mapping.out_row_pass_step = 16'(share * block_rows);

      // Units, their clusters, feeders and routes
      for (int u = 0; u < units; u++) begin
        int r;
        int side;
        int group;
        int first_block;
        int feeder_index;
        r = u / 2;
        side = u % 2;
        group = u % groups;
        first_block = u / groups;
        feeder_index = side == 0 ? r : 4 + r;
        for (int ci = 0; ci < cluster_run; ci++) begin
          int c;
          int index;
          c = side == 0 ? ci : mesh_dim - cluster_run + ci;
          index = r * 4 + c;
          mapping.cluster_enable[index] = 1'b1;
          placement[index].lrow = 8'(4 * group + 32 * first_block);
          placement[index].lcol = 8'(8 * side + 4 * ci);
          placement[index].dest = PSUM_DEST_POST;
          if (side == 0) begin
            act_route[index].local0 = ROUTE_FROM_WEST;
            if (ci < cluster_run - 1) act_route[index].east = ROUTE_FROM_WEST;
          end else begin
            act_route[index].local1 = ROUTE_FROM_EAST;
            if (ci > 0) act_route[index].west = ROUTE_FROM_EAST;
          end
        end
        feeder[feeder_index].enable = 1'b1;
        feeder[feeder_index].col_all = 1'b1;
        feeder[feeder_index].base = 16'(group + first_block * block_rows * stride * row_words);
        feeder[feeder_index].count0 = 16'(window_rows);
        feeder[feeder_index].stride0 = 16'(row_words);
        feeder[feeder_index].count1 = 16'(positions);
        feeder[feeder_index].stride1 = 16'(groups);
        feeder[feeder_index].count2 = 16'd1;
        feeder[feeder_index].count3 = 16'(passes);
        feeder[feeder_index].stride3 = 16'(share * block_rows * stride * row_words);
        feeder[feeder_index].tag_row_select = 8'b0001;
      end
      broadcast_weight_routes();

      // Weights: the same three rows of taps for every pass, in a new random order each pass
      for (int p = 0; p < passes; p++) begin
        int order[$];
        for (int i = 0; i < groups * 6; i++) order.push_back(i);
        shuffle(rng, order);
        foreach (order[n]) begin
          bit [7:0] bytes[];
          int group;
          int row;
          int half;
          group = order[n] / 6;
          row = (order[n] % 6) / 2;
          half = order[n] % 2;
          bytes = new[int4 ? 6 : 12];
          foreach (bytes[i]) bytes[i] = 8'h00;
          for (int s = 0; s < 3; s++) begin
            for (int c = 0; c < 4; c++) begin
              int channel;
              int value;
              channel = 8 * group + 4 * half + c;
              value = channel < model.in_channels ?
                  int'(model.weight[(channel*model.filter_rows+row)*model.filter_cols+s]) : 0;
              if (int4) begin
                if ((s * 4 + c) % 2 == 0) bytes[(s*4+c)/2][3:0] = value[3:0];
                else bytes[(s*4+c)/2][7:4] = value[3:0];
              end else bytes[s*4+c] = value[7:0];
            end
          end
          add_packet(4 * group + row, half, 1'b0, 1'b0, p, bytes);
        end
      end
      build_stream();
    endfunction

    // Weight bytes of a 1x1 PE image: q = 8, one channel group, P filters from first_filter
    function void pointwise_bytes(int group, int first_filter, int filters, ref bit [7:0] bytes[]);
      int padded;
      padded = (filters + 1) / 2 * 2;
      bytes = new[8 * padded];
      foreach (bytes[i]) bytes[i] = 8'h00;
      for (int c = 0; c < 8; c++) begin
        for (int f = 0; f < filters; f++) begin
          int channel;
          int filter;
          channel = 8 * group + c;
          filter = first_filter + f;
          if (channel < model.in_channels && filter < model.out_channels)
            bytes[c*padded+f] = model.weight[filter*model.in_channels+channel];
        end
      end
    endfunction

    // Common part of the 1x1 long-row plans
    function void pointwise_common(int filters, int outputs, int chain_rows);
      image_input(0, 0, 0);
      layer_from_model(0, 0, 0);
      mapping.filters = 8'(filters);
      mapping.channels_per_flit = 8'd8;
      mapping.group_log2 = 8'd0;
      mapping.fmaps = 8'd1;
      mapping.outputs_per_pass = 16'(outputs);
      mapping.passes = 16'd1;
      mapping.chain_start_rows = 8'b0001;
      mapping.chain_end_rows = 8'(1 << (chain_rows - 1));
      mapping.pe_row_enable = 8'((1 << chain_rows) - 1);
      mapping.pe_col_enable = 8'b1111;
      mapping.act_row = formula(0, 3, 1, 0, 0, 0, 0);
      mapping.w_row = formula(0, 3, 1, 0, 0, 0, 0);
    endfunction

    // Grouped multicast on both networks: each feeder feeds its own mesh row, mesh rows take
    // pixel blocks, mesh columns filter blocks, and a weight packet reaches one PE position in
    // every mesh row
    function void build_grouped(hn_tb_rng rng, int outputs);
      int chain_rows;
      int order[$];
      chain_rows = in_groups();
      pointwise_common(4, outputs, chain_rows);
      mapping.w_col = formula(0, 0, 0, 0, 255, 1, 0);
      mapping.out_ch = formula(0, 0, 0, 0, 255, 4, 0);
      mapping.out_col = formula(2, 255, outputs, 0, 0, 0, 0);
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          mapping.cluster_enable[r*4+c] = 1'b1;
          placement[r*4+c].lrow = 8'(4 * r);
          placement[r*4+c].lcol = 8'(4 * c);
          placement[r*4+c].dest = PSUM_DEST_POST;
          act_route[r*4+c].local0 = ROUTE_FROM_WEST;
          if (c < mesh_dim - 1) act_route[r*4+c].east = ROUTE_FROM_WEST;
        end
        feeder[r].enable = 1'b1;
        feeder[r].col_all = 1'b1;
        feeder[r].base = 16'(r * outputs * chain_rows);
        feeder[r].count0 = 16'(chain_rows);
        feeder[r].stride0 = 16'd1;
        feeder[r].count1 = 16'(outputs);
        feeder[r].stride1 = 16'(chain_rows);
        feeder[r].count2 = 16'd1;
        feeder[r].count3 = 16'd1;
        feeder[r].x_start = 16'(r * outputs);
        feeder[r].tag_row_select = 8'b0001;
      end
      broadcast_weight_routes();
      for (int i = 0; i < chain_rows * 4 * mesh_dim; i++) order.push_back(i);
      shuffle(rng, order);
      foreach (order[n]) begin
        bit [7:0] bytes[];
        int row;
        int column;
        row = order[n] / (4 * mesh_dim);
        column = order[n] % (4 * mesh_dim);
        pointwise_bytes(row, 4 * column, 4, bytes);
        add_packet(row, column, 1'b0, 1'b0, 0, bytes);
      end
      build_stream();
    endfunction

    // High reuse activations and unicast weights: one feeder reaches every cluster, clusters
    // split the filters, and each weight packet matches exactly one PE of the array
    function void build_broadcast(hn_tb_rng rng, int filters);
      int chain_rows;
      int order[$];
      chain_rows = in_groups();
      pointwise_common(filters, model.out_width, chain_rows);
      mapping.w_col = formula(0, 0, 0, 0, 255, 1, 0);
      mapping.out_ch = formula(0, 0, 0, 0, 255, filters, 0);
      mapping.out_col = '0;
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          int index;
          index = r * 4 + c;
          mapping.cluster_enable[index] = 1'b1;
          placement[index].lrow = 8'd0;
          placement[index].lcol = 8'(4 * (r * mesh_dim + c));
          placement[index].dest = PSUM_DEST_POST;
          if (r == 0) begin
            act_route[index].local0 = ROUTE_FROM_WEST;
            if (c < mesh_dim - 1) act_route[index].east = ROUTE_FROM_WEST;
            if (mesh_dim > 1) act_route[index].south = ROUTE_FROM_WEST;
          end else begin
            act_route[index].local0 = ROUTE_FROM_NORTH;
            if (r < mesh_dim - 1) act_route[index].south = ROUTE_FROM_NORTH;
          end
        end
      end
      feeder[0].enable = 1'b1;
      feeder[0].col_all = 1'b1;
      feeder[0].count0 = 16'(chain_rows);
      feeder[0].stride0 = 16'd1;
      feeder[0].count1 = 16'(model.out_width);
      feeder[0].stride1 = 16'(chain_rows);
      feeder[0].count2 = 16'd1;
      feeder[0].count3 = 16'd1;
      feeder[0].tag_row_select = 8'b0001;
      broadcast_weight_routes();
      for (int i = 0; i < chain_rows * 4 * mesh_dim * mesh_dim; i++) order.push_back(i);
      shuffle(rng, order);
      foreach (order[n]) begin
        bit [7:0] bytes[];
        int row;
        int column;
        row = order[n] / (4 * mesh_dim * mesh_dim);
        column = order[n] % (4 * mesh_dim * mesh_dim);
        pointwise_bytes(row, filters * column, filters, bytes);
        add_packet(row, column, 1'b0, 1'b0, 0, bytes);
      end
      build_stream();
    endfunction

    // High bandwidth activations and broadcast weights: every used cluster has a feeder of its
    // own, PE columns split the pixels, and every PE holds the same eight filters. The feeder
    // walks the PE columns in l0 inside the pixels in l1, because the output stage takes pixel x
    // of every PE before pixel x + 1 and a PE holds only a few pixels ahead of the others.
    function void build_unicast(hn_tb_rng rng, int outputs);
      bit [7:0] bytes[];
      bit [7:0] part[];
      pointwise_common(8, outputs, 1);
      mapping.act_col = formula(0, 0, 0, 0, 3, 1, 0);
      mapping.act_col_match_shift = 8'd0;
      mapping.act_port = formula(0, 0, 0, 2, 1, 1, 0);
      mapping.w_col = '0;
      mapping.out_ch = '0;
      mapping.out_col = formula(2, 3, 8 * outputs, 0, 7, outputs, 0);
      for (int r = 0; r < mesh_dim; r++) begin
        for (int side = 0; side < 2; side++) begin
          int c;
          int index;
          int unit;
          int feeder_index;
          c = side == 0 ? 0 : mesh_dim - 1;
          index = r * 4 + c;
          unit = 2 * r + side;
          feeder_index = side == 0 ? r : 4 + r;
          mapping.cluster_enable[index] = 1'b1;
          placement[index].lrow = 8'(4 * r);
          placement[index].lcol = 8'(4 * side);
          placement[index].dest = PSUM_DEST_POST;
          if (side == 0) act_route[index].local0 = ROUTE_FROM_WEST;
          else act_route[index].local1 = ROUTE_FROM_EAST;
          feeder[feeder_index].enable = 1'b1;
          feeder[feeder_index].base = 16'(unit * 4 * outputs);
          feeder[feeder_index].count0 = 16'd4;
          feeder[feeder_index].stride0 = 16'(outputs);
          feeder[feeder_index].count1 = 16'(outputs);
          feeder[feeder_index].stride1 = 16'd1;
          feeder[feeder_index].count2 = 16'd1;
          feeder[feeder_index].count3 = 16'd1;
          feeder[feeder_index].x_start = 16'(unit * 4 * outputs);
          feeder[feeder_index].tag_col_select = 8'b0001;
        end
      end
      broadcast_weight_routes();
      pointwise_bytes(0, 0, 8, bytes);
      for (int half = 0; half < 2; half++) begin
        part = new[bytes.size() / 2];
        foreach (part[i]) part[i] = bytes[half*part.size()+i];
        add_packet(0, 0, 1'b1, 1'b1, 0, part);
      end
      build_stream();
    endfunction

    // Enable every cluster and feed it along its mesh row from the west. Feeder r walks its
    // pixel blocks in l0, and column pair c / 2 adds pair_lrow to the logical row.
    function void west_row_feeds(int blocks, int outputs, int pair_lrow);
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          int index;
          index = r * 4 + c;
          mapping.cluster_enable[index] = 1'b1;
          placement[index].lrow = 8'(4 * r + pair_lrow * (c / 2));
          placement[index].lcol = 8'(4 * c);
          placement[index].dest = PSUM_DEST_POST;
          act_route[index].local0 = ROUTE_FROM_WEST;
          if (c < mesh_dim - 1) act_route[index].east = ROUTE_FROM_WEST;
        end
        feeder[r].enable = 1'b1;
        feeder[r].row_all = 1'b1;
        feeder[r].base = 16'(r * blocks * outputs);
        feeder[r].count0 = 16'(blocks);
        feeder[r].stride0 = 16'(outputs);
        feeder[r].count1 = 16'(outputs);
        feeder[r].stride1 = 16'd1;
        feeder[r].count2 = 16'd1;
        feeder[r].count3 = 16'd1;
        feeder[r].x_start = 16'(r * blocks * outputs);
        feeder[r].tag_col_select = 8'b0001;
      end
    endfunction

    // Interleaved multicast activations and grouped weights: each feeder alternates the pixels
    // of two blocks, even clusters of the row take one and odd clusters the other
    function void build_interleaved(hn_tb_rng rng, int outputs);
      int order[$];
      int filter_blocks;
      filter_blocks = mesh_dim / 2;
      pointwise_common(4, outputs, 1);
      mapping.act_col = formula(0, 0, 0, 2, 1, 1, 0);
      mapping.w_col = formula(0, 0, 0, 0, 11, 1, 0);
      mapping.out_ch = formula(6, 1, 16, 0, 3, 4, 0);
      mapping.out_col = formula(2, 3, 2 * outputs, 2, 1, outputs, 0);
      west_row_feeds(2, outputs, 64);
      broadcast_weight_routes();
      for (int i = 0; i < filter_blocks * 4; i++) order.push_back(i);
      shuffle(rng, order);
      foreach (order[n]) begin
        bit [7:0] bytes[];
        int block;
        int column;
        block = order[n] / 4;
        column = order[n] % 4;
        pointwise_bytes(0, 16 * block + 4 * column, 4, bytes);
        add_packet(0, 8 * block + column, 1'b0, 1'b0, 0, bytes);
      end
      build_stream();
    endfunction

    // Grouped activations and interleaved weights: the clusters of each column pair take one
    // pixel block, and a weight packet reaches every second mesh column, even columns holding
    // filters 0 to 15 and odd columns filters 16 to 31
    function void build_interleaved_weights(hn_tb_rng rng, int outputs);
      int order[$];
      int blocks;
      blocks = mesh_dim / 2;
      pointwise_common(4, outputs, 1);
      mapping.act_col = formula(0, 0, 0, 3, 1, 1, 0);
      mapping.w_col = formula(0, 0, 0, 0, 7, 1, 0);
      mapping.out_ch = formula(0, 0, 0, 0, 7, 4, 0);
      mapping.out_col = formula(2, 3, blocks * outputs, 3, 1, outputs, 0);
      west_row_feeds(blocks, outputs, 0);
      broadcast_weight_routes();
      for (int i = 0; i < 8; i++) order.push_back(i);
      shuffle(rng, order);
      foreach (order[n]) begin
        bit [7:0] bytes[];
        pointwise_bytes(0, 4 * order[n], 4, bytes);
        add_packet(0, order[n], 1'b0, 1'b0, 0, bytes);
      end
      build_stream();
    endfunction

    // Pooled 1x1 layer with eight channels: PE (pr, pc) of cluster c takes row block pr + c, so
    // its fmaps rows from row fmaps * (pr + c), and the outputs columns from outputs * pc. Every
    // PE row is a chain of its own and every PE holds the same eight filters.
    function void build_pooled(int pe_rows, int pe_cols, int fmaps, int outputs, int clusters);
      bit [7:0] bytes[];
      bit [7:0] part[];
      int words;
      words = model.in_width * in_groups();
      image_input(0, 0, 0);
      layer_from_model(0, 0, 0);
      mapping.filters = 8'd8;
      mapping.channels_per_flit = 8'd8;
      mapping.group_log2 = 8'd0;
      mapping.fmaps = 8'(fmaps);
      mapping.outputs_per_pass = 16'(outputs);
      mapping.passes = 16'd1;
      mapping.chain_start_rows = 8'((1 << pe_rows) - 1);
      mapping.chain_end_rows = 8'((1 << pe_rows) - 1);
      mapping.pe_row_enable = 8'((1 << pe_rows) - 1);
      mapping.pe_col_enable = 8'((1 << pe_cols) - 1);
      mapping.act_row = formula(0, 3, 1, 2, 3, 1, 0);
      mapping.act_col = formula(0, 0, 0, 0, 3, 1, 0);
      mapping.act_col_match_shift = 8'($clog2(outputs));
      mapping.w_row = '0;
      mapping.w_col = '0;
      mapping.out_ch = '0;
      mapping.out_row = formula(0, 3, fmaps, 2, 3, fmaps, 0);
      mapping.fmap_out_row_step = 16'd1;
      mapping.out_col = formula(0, 0, 0, 0, 3, outputs, 0);

      // Clusters along mesh row 0, fed from the west
      for (int c = 0; c < clusters; c++) begin
        mapping.cluster_enable[c] = 1'b1;
        placement[c].lrow = 8'd0;
        placement[c].lcol = 8'(4 * c);
        placement[c].dest = PSUM_DEST_POST;
        act_route[c].local0 = ROUTE_FROM_WEST;
        if (c < clusters - 1) act_route[c].east = ROUTE_FROM_WEST;
      end

      // Fmap rows in l0, columns in l1, row blocks in l2
      feeder[0].enable = 1'b1;
      feeder[0].count0 = 16'(fmaps);
      feeder[0].stride0 = 16'(words);
      feeder[0].count1 = 16'(pe_cols * outputs);
      feeder[0].stride1 = 16'(in_groups());
      feeder[0].count2 = 16'(pe_rows * clusters);
      feeder[0].stride2 = 16'(fmaps * words);
      feeder[0].count3 = 16'd1;
      feeder[0].tag_row_select = 8'b0100;
      feeder[0].tag_col_select = 8'b0010;

      // Two broadcast packets, so that the stream has an even word count
      broadcast_weight_routes();
      pointwise_bytes(0, 0, 8, bytes);
      for (int half = 0; half < 2; half++) begin
        part = new[bytes.size() / 2];
        foreach (part[i]) part[i] = bytes[half*part.size()+i];
        add_packet(0, 0, 1'b1, 1'b1, 0, part);
      end
      build_stream();
    endfunction

    // Buffer image with channel groups outside the columns: word (y * G + g) * width + x,
    // with a zero border of one pixel all round
    function void image_group_rows();
      int width;
      int groups;
      width = model.in_width + 2;
      groups = in_groups();
      input_words = new[(model.in_height + 2) * groups * width * 8];
      foreach (input_words[i]) input_words[i] = 8'h00;
      for (int y = 0; y < model.in_height; y++) begin
        for (int x = 0; x < model.in_width; x++) begin
          for (int c = 0; c < model.in_channels; c++) begin
            input_words[(((y+1)*groups+c/8)*width+x+1)*8+c%8] =
                model.activation[(y*model.in_width+x)*model.in_channels+c];
          end
        end
      end
    endfunction

    // Conv 3x3 weight image of one PE: q = 4, one group, P filters, filter row r
    function void conv_bytes(int row, int channel_block, int first_filter, int filters,
                             ref bit [7:0] bytes[]);
      int padded;
      padded = (filters + 1) / 2 * 2;
      bytes = new[3 * 4 * padded];
      foreach (bytes[i]) bytes[i] = 8'h00;
      for (int s = 0; s < 3; s++) begin
        for (int c = 0; c < 4; c++) begin
          for (int f = 0; f < filters; f++) begin
            int channel;
            int filter;
            channel = 4 * channel_block + c;
            filter = first_filter + f;
            if (channel < model.in_channels && filter < model.out_channels)
              bytes[(s*4+c)*padded+f] =
                  model.weight[((filter*3+row)*3+s)*model.in_channels+channel];
          end
        end
      end
    endfunction

    // 3x3 convolution folded over channel passes. Pass k = ko * 4 + kc computes output row ko
    // from channel blocks 4 * kc + mesh row. PE rows hold filter rows, the chain runs down each
    // mesh column, the last cluster spills in kc < 3 and reloads in kc > 0, and PE columns
    // hold four filters each. Channel groups sit outside the columns in the buffer, so that
    // the feeder address of pass k is linear in k.
    function void build_conv_passes(hn_tb_rng rng);
      int groups;
      int width;
      int passes;
      int channel_passes;
      groups = in_groups();
      width = model.in_width + 2;
      channel_passes = groups / 2;
      passes = model.out_height * channel_passes;
      image_group_rows();
      layer_from_model(1, 1, 1);
      layer.in_width = 16'(width);
      mapping.filters = 8'd4;
      mapping.channels_per_flit = 8'd4;
      mapping.group_log2 = 8'd0;
      mapping.fmaps = 8'd1;
      mapping.outputs_per_pass = 16'(model.out_width);
      mapping.passes = 16'(passes);
      mapping.channel_passes = 16'(channel_passes);
      mapping.chain_start_rows = 8'b0001;
      mapping.chain_end_rows = 8'b0100;
      mapping.pe_row_enable = 8'b0111;
      mapping.pe_col_enable = 8'b1111;
      mapping.act_row = formula(0, 3, 1, 0, 0, 0, 0);
      mapping.act_half = formula(2, 1, 1, 0, 0, 0, 0);
      mapping.w_row = formula(0, 255, 1, 0, 0, 0, 0);
      mapping.w_col = formula(0, 0, 0, 0, 255, 1, 0);
      mapping.out_ch = formula(0, 0, 0, 0, 255, 4, 0);
      mapping.out_row_pass_step = 16'd1;
      mapping.spill_words = 16'(4 * model.out_width * 2);
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          int index;
          index = r * 4 + c;
          mapping.cluster_enable[index] = 1'b1;
          placement[index].lrow = 8'(4 * r);
          placement[index].lcol = 8'(4 * c);
          placement[index].dest = r < mesh_dim - 1 ? PSUM_DEST_CHAIN : PSUM_DEST_SPILL;
          placement[index].chain_in = r > 0;
          placement[index].reload_in = r == mesh_dim - 1;
          act_route[index].local0 = ROUTE_FROM_WEST;
          if (c < mesh_dim - 1) act_route[index].east = ROUTE_FROM_WEST;
        end
        feeder[r].enable = 1'b1;
        feeder[r].col_all = 1'b1;
        feeder[r].base = 16'(width * (r / 2));
        feeder[r].count0 = 16'd3;
        feeder[r].stride0 = 16'(groups * width);
        feeder[r].count1 = 16'(width);
        feeder[r].stride1 = 16'd1;
        feeder[r].count2 = 16'd1;
        feeder[r].count3 = 16'(passes);
        feeder[r].stride3 = 16'(2 * width);
        feeder[r].tag_row_select = 8'b0001;
      end
      broadcast_weight_routes();
      for (int p = 0; p < passes; p++) begin
        int order[$];
        for (int i = 0; i < 3 * 4 * mesh_dim * mesh_dim; i++) order.push_back(i);
        shuffle(rng, order);
        foreach (order[n]) begin
          bit [7:0] bytes[];
          int mesh_row;
          int pe_row;
          int column;
          mesh_row = order[n] / (3 * 4 * mesh_dim);
          pe_row = (order[n] / (4 * mesh_dim)) % 3;
          column = order[n] % (4 * mesh_dim);
          conv_bytes(pe_row, 4 * (p % channel_passes) + mesh_row, 4 * column, 4, bytes);
          add_packet(4 * mesh_row + pe_row, column, 1'b0, 1'b0, p, bytes);
        end
      end
      build_stream();
    endfunction

    // Row-stationary 3x3 convolution of at most four input channels: PE rows hold filter rows,
    // PE columns output rows, each cluster eight filters, and input rows reach the PEs
    // diagonally. Feeder r feeds the first cluster_run clusters of mesh row r with row block r.
    function void build_conv_rows(hn_tb_rng rng, int mesh_rows, int cluster_run);
      int groups;
      int width;
      int top;
      int bottom;
      int left;
      int stride;
      int positions;
      int window_rows;
      stride = model.stride;
      groups = in_groups();
      top = model.pad_top;
      left = model.pad_left;
      bottom = (model.out_height - 1) * stride + 3 - model.in_height - top;
      if (bottom < 0) bottom = 0;
      width = model.in_width + left;
      positions = (model.out_width - 1) * stride + 3;
      window_rows = 3 * stride + 3;
      if (model.out_height != 4 * mesh_rows || model.out_channels > 8 * cluster_run ||
          model.in_channels > 4)
        error("row plan does not tile the layer");
      image_input(top, bottom, left);
      layer_from_model(top, bottom, left);
      mapping.filters = 8'd8;
      mapping.channels_per_flit = 8'd4;
      mapping.group_log2 = 8'd0;
      mapping.fmaps = 8'd1;
      mapping.outputs_per_pass = 16'(model.out_width);
      mapping.passes = 16'd1;
      mapping.chain_start_rows = 8'b0001;
      mapping.chain_end_rows = 8'b0100;
      mapping.pe_row_enable = 8'b0111;
      mapping.pe_col_enable = 8'b1111;
      mapping.act_row = formula(0, 3, 1, 0, 3, stride, 0);
      mapping.w_row = formula(0, 3, 1, 0, 0, 0, 0);
      mapping.w_col = formula(0, 0, 0, 2, 3, 1, 0);
      mapping.out_ch = formula(0, 0, 0, 2, 3, 8, 0);
      mapping.out_row = formula(2, 7, 4, 0, 3, 1, 0);
      for (int r = 0; r < mesh_rows; r++) begin
        for (int c = 0; c < cluster_run; c++) begin
          int index;
          index = r * 4 + c;
          mapping.cluster_enable[index] = 1'b1;
          placement[index].lrow = 8'(4 * r);
          placement[index].lcol = 8'(4 * c);
          placement[index].dest = PSUM_DEST_POST;
          act_route[index].local0 = ROUTE_FROM_WEST;
          if (c < cluster_run - 1) act_route[index].east = ROUTE_FROM_WEST;
        end
        feeder[r].enable = 1'b1;
        feeder[r].col_all = 1'b1;
        feeder[r].base = 16'(4 * r * stride * width * groups);
        feeder[r].count0 = 16'(window_rows);
        feeder[r].stride0 = 16'(width * groups);
        feeder[r].count1 = 16'(positions);
        feeder[r].stride1 = 16'(groups);
        feeder[r].count2 = 16'd1;
        feeder[r].count3 = 16'd1;
        feeder[r].tag_row_select = 8'b0001;
      end
      broadcast_weight_routes();
      for (int row = 0; row < 3; row++) begin
        for (int c = 0; c < cluster_run; c++) begin
          bit [7:0] bytes[];
          conv_bytes(row, 0, 8 * c, 8, bytes);
          add_packet(row, c, 1'b0, 1'b0, 0, bytes);
        end
      end
      build_stream();
    endfunction

    // 1x1 layer on one pixel position per PE column with q = 8 and two groups, so each psum
    // takes 16 products in a PE and 64 in a cluster. chain_clusters clusters of a mesh column
    // form one chain, and channel_passes folds the channels through spill and reload.
    // With separate_rows set, mesh rows 0 to separate_rows - 1 each hold a chain of one cluster
    // over the same channels and their own filters.
    function void build_long_run(hn_tb_rng rng, int chain_clusters, int channel_passes,
                                 int mesh_cols, int outputs, int separate_rows);
      int groups;
      int passes;
      int chain_groups;
      int used_rows;
      int column_count;
      groups = in_groups();
      chain_groups = 8 * chain_clusters;
      used_rows = separate_rows > 0 ? separate_rows : chain_clusters;
      column_count = separate_rows > 0 ? 4 * mesh_cols * separate_rows : 4 * mesh_cols;
      passes = channel_passes;
      if (groups != chain_groups * channel_passes) error("long run plan does not tile the channels");
      image_input(0, 0, 0);
      layer_from_model(0, 0, 0);
      mapping.filters = 8'd2;
      mapping.channels_per_flit = 8'd8;
      mapping.group_log2 = 8'd1;
      mapping.fmaps = 8'd1;
      mapping.outputs_per_pass = 16'(outputs);
      mapping.passes = 16'(passes);
      mapping.channel_passes = 16'(channel_passes > 1 ? channel_passes : 0);
      mapping.chain_start_rows = 8'b0001;
      mapping.chain_end_rows = 8'b1000;
      mapping.pe_row_enable = 8'b1111;
      mapping.pe_col_enable = 8'b1111;
      mapping.act_row = formula(0, 3, 1, 0, 0, 0, 0);
      mapping.act_row_match_shift = 8'd1;
      mapping.w_row = formula(0, separate_rows > 0 ? 3 : 15, 1, 0, 0, 0, 0);
      mapping.w_col = formula(0, 0, 0, 0, 255, 1, 0);
      mapping.out_ch = formula(0, 0, 0, 0, 255, 2, 0);
      mapping.spill_words = 16'(4 * outputs);
      for (int r = 0; r < used_rows; r++) begin
        for (int c = 0; c < mesh_cols; c++) begin
          int index;
          bit chain_end;
          index = r * 4 + c;
          chain_end = separate_rows > 0 || r == chain_clusters - 1;
          mapping.cluster_enable[index] = 1'b1;
          placement[index].lrow = 8'(4 * r);
          placement[index].lcol = 8'(separate_rows > 0 ? 4 * (r * mesh_cols + c) : 4 * c);
          if (!chain_end) placement[index].dest = PSUM_DEST_CHAIN;
          else placement[index].dest = channel_passes > 1 ? PSUM_DEST_SPILL : PSUM_DEST_POST;
          placement[index].chain_in = separate_rows == 0 && r > 0;
          placement[index].reload_in = channel_passes > 1 && chain_end;
          act_route[index].local0 = ROUTE_FROM_WEST;
          if (c < mesh_cols - 1) act_route[index].east = ROUTE_FROM_WEST;
        end
        feeder[r].enable = 1'b1;
        feeder[r].col_all = 1'b1;
        feeder[r].base = 16'(separate_rows > 0 ? 0 : 8 * r);
        feeder[r].count0 = 16'd8;
        feeder[r].stride0 = 16'd1;
        feeder[r].count1 = 16'(outputs);
        feeder[r].stride1 = 16'(groups);
        feeder[r].count2 = 16'd1;
        feeder[r].count3 = 16'(passes);
        feeder[r].stride3 = 16'(chain_groups);
        feeder[r].tag_row_select = 8'b0001;
      end
      broadcast_weight_routes();
      for (int p = 0; p < passes; p++) begin
        int order[$];
        for (int i = 0; i < 4 * chain_clusters * column_count; i++) order.push_back(i);
        shuffle(rng, order);
        foreach (order[n]) begin
          bit [7:0] bytes[];
          int row;
          int column;
          row = order[n] / column_count;
          column = order[n] % column_count;
          bytes = new[32];
          foreach (bytes[i]) bytes[i] = 8'h00;
          for (int gi = 0; gi < 2; gi++) begin
            for (int c = 0; c < 8; c++) begin
              for (int f = 0; f < 2; f++) begin
                int channel;
                int filter;
                int value;
                int index_w;
                channel = 8 * (p * chain_groups + 2 * row + gi) + c;
                filter = 2 * column + f;
                index_w = (gi * 8 + c) * (layer.int4 != 0 ? 4 : 2) + f;
                value = channel < model.in_channels && filter < model.out_channels ?
                    int'(model.weight[filter*model.in_channels+channel]) : 0;
                if (layer.int4 != 0) begin
                  if (index_w % 2 == 0) bytes[index_w/2][3:0] = value[3:0];
                  else bytes[index_w/2][7:4] = value[3:0];
                end else bytes[index_w] = value[7:0];
              end
            end
          end
          add_packet(row, column, 1'b0, 1'b0, p, bytes);
        end
      end
      build_stream();
    endfunction

    // Weight routes east along mesh row 0 and south down every column of enabled clusters
    function void broadcast_weight_routes();
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          weight_route[r*4+c] = '0;
        end
      end
      for (int c = 0; c < mesh_dim; c++) begin
        int lowest;
        int rightmost;
        lowest = -1;
        for (int r = 0; r < mesh_dim; r++) if (mapping.cluster_enable[r*4+c]) lowest = r;
        rightmost = -1;
        for (int cc = 0; cc < mesh_dim; cc++) begin
          for (int r = 0; r < mesh_dim; r++) if (mapping.cluster_enable[r*4+cc]) rightmost = cc;
        end
        if (c > rightmost) continue;
        weight_route[c] = '0;
        if (c < rightmost) weight_route[c].east = ROUTE_FROM_WEST;
        if (mapping.cluster_enable[c]) weight_route[c].local0 = ROUTE_FROM_WEST;
        if (lowest > 0) weight_route[c].south = ROUTE_FROM_WEST;
        for (int r = 1; r <= lowest; r++) begin
          if (mapping.cluster_enable[r*4+c]) weight_route[r*4+c].local0 = ROUTE_FROM_NORTH;
          if (r < lowest) weight_route[r*4+c].south = ROUTE_FROM_NORTH;
        end
      end
    endfunction

    // Memory addresses from the arena, each area page aligned
    function void place_memory(ref longint unsigned arena);
      arena = (arena + 4095) & ~64'(4095);
      input_address = arena;
      input_pitch = model.in_width * in_groups() * 8;
      arena += model.in_height * input_pitch + 4096;
      arena = (arena + 4095) & ~64'(4095);
      weight_address = arena;
      arena += weight_stream.size() + 4096;
      arena = (arena + 4095) & ~64'(4095);
      param_address = arena;
      arena += out_groups() * 128 + 4096;
      arena = (arena + 4095) & ~64'(4095);
      output_address = arena + 64;
      output_pitch = model.out_width * out_groups() * 8;
      arena += model.out_height * output_pitch + 4096;
    endfunction

    function void write_memory(hn_tb_memory memory);
      for (int y = 0; y < model.in_height; y++) begin
        for (int x = 0; x < model.in_width; x++) begin
          for (int b = 0; b < in_groups() * 8; b++) begin
            memory.write8(input_address + y * input_pitch + x * in_groups() * 8 + b,
                          b < model.in_channels ?
                              model.activation[(y*model.in_width+x)*model.in_channels+b] : 8'h00);
          end
        end
      end
      memory.write_array(weight_address, weight_stream);
      for (int g = 0; g < out_groups(); g++) begin
        for (int j = 0; j < 8; j++) begin
          int m;
          m = 8 * g + j;
          memory.write32(param_address + g * 128 + j * 8, m < model.out_channels ? model.bias[m] : 0);
          memory.write32(param_address + g * 128 + j * 8 + 4,
                         m < model.out_channels ? model.scale[m] : 0);
          memory.write8(param_address + g * 128 + 64 + j,
                        m < model.out_channels ? 8'(model.shift[m]) : 8'h00);
        end
        for (int j = 72; j < 128; j++) memory.write8(param_address + g * 128 + j, 8'h00);
      end
      memory.poison(output_address - 64, int'(model.result_height * output_pitch) + 128, 8'hEE);
    endfunction

    // The 1 KiB descriptor
    function void build_descriptor(ref bit [7:0] d[]);
      hn_desc_flags_t flags;
      d = new[DESC_BYTES];
      foreach (d[i]) d[i] = 8'h00;
      flags = '0;
      flags.magic = DESC_MAGIC;
      flags.record = record;
      flags.load_input = load_input;
      flags.load_param = load_param;
      flags.store = store;
      flags.compute = compute;
      flags.weights = compute;
      hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
      if (load_input) hn_tb_put(d, DESC_OFF_XFER_INPUT, 1024'(input_xfer), DESC_XFER_BYTES);
      if (load_param) hn_tb_put(d, DESC_OFF_XFER_PARAM, 1024'(param_xfer), DESC_XFER_BYTES);
      if (store) hn_tb_put(d, DESC_OFF_XFER_STORE, 1024'(store_xfer), DESC_XFER_BYTES);
      if (!compute) return;
      hn_tb_put(d, DESC_OFF_WEIGHT_ADDR, 1024'(weight_address), 8);
      hn_tb_put(d, DESC_OFF_WEIGHT_BYTES, 1024'(weight_stream.size()), 4);
      hn_tb_put(d, DESC_OFF_LAYER, 1024'(layer), 64);
      hn_tb_put(d, DESC_OFF_MAPPING, 1024'(mapping), 128);
      for (int i = 0; i < MAX_CLUSTERS; i++) begin
        hn_tb_put(d, DESC_OFF_PLACEMENT + i * DESC_PLACEMENT_BYTES, 1024'(placement[i]),
                  DESC_PLACEMENT_BYTES);
        hn_tb_put(d, DESC_OFF_ACT_ROUTES + i * DESC_ROUTE_BYTES, 1024'(act_route[i]),
                  DESC_ROUTE_BYTES);
        hn_tb_put(d, DESC_OFF_WEIGHT_ROUTES + i * DESC_ROUTE_BYTES, 1024'(weight_route[i]),
                  DESC_ROUTE_BYTES);
      end
      for (int f = 0; f < MAX_FEEDERS; f++) begin
        hn_tb_put(d, DESC_OFF_FEEDERS + f * DESC_FEEDER_BYTES, 1024'(feeder[f]), DESC_FEEDER_BYTES);
      end
    endfunction

    // Fisher-Yates on the testbench's own generator
    function void shuffle(hn_tb_rng rng, ref int order[$]);
      for (int i = order.size() - 1; i > 0; i--) begin
        int j;
        int swap;
        j = rng.range(0, i);
        swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
    endfunction

    function hn_formula_t formula(int row_shift, int row_mask, int row_mult, int col_shift,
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

    // Weight byte or nibble of one PE's pass image
    function int weight_value(ref hn_map_flit_t words[$], input int first, input int index,
                              input bit int4);
      bit [7:0] byte_w;
      if (int4) begin
        if (first + index / 16 >= words.size()) return 0;
        byte_w = words[first+index/16].data[8*((index/2)%8)+:8];
        return index % 2 == 1 ? int'($signed(byte_w[7:4])) : int'($signed(byte_w[3:0]));
      end
      if (first + index / 8 >= words.size()) return 0;
      byte_w = words[first+index/8].data[8*(index%8)+:8];
      return int'($signed(byte_w));
    endfunction

    // Run the descriptor through feeders, routes, identifiers, PEs, chains, spill and reload
    function void interpret();
      hn_mapping_model network;
      bit [7:0] d[];
      int q;
      int groups;
      int filters;
      int filters_padded;
      int passes;
      int channel_passes;
      int outputs;
      int fmaps;
      int stride;
      int taps;
      int weight_words;
      bit int4;
      bit depthwise;
      longint chain_value[int][longint];
      longint spill_value[int][longint];
      longint pass_values[longint];
      errors = 0;
      products = 0;
      produced.delete();
      produced_count.delete();
      pe_acts.delete();
      pe_weights.delete();
      build_descriptor(d);
      network = new();
      network.descriptor = d;
      network.layer = layer;
      network.mapping = mapping;
      network.run_feeders(input_words);
      network.route(1'b0, mesh_dim);
      network.route(1'b1, mesh_dim);
      network.parse_weights(weight_stream);
      errors += network.errors;

      q = int'(mapping.channels_per_flit);
      groups = 1 << int'(mapping.group_log2);
      depthwise = layer.kind == LAYER_DEPTHWISE;
      int4 = layer.int4[0];
      filters = depthwise ? q * groups : int'(mapping.filters);
      filters_padded = int4 ? (filters + 3) / 4 * 4 : (filters + 1) / 2 * 2;
      passes = int'(mapping.passes);
      channel_passes = mapping.channel_passes > 1 ? int'(mapping.channel_passes) : 1;
      outputs = int'(mapping.outputs_per_pass);
      fmaps = mapping.fmaps > 1 ? int'(mapping.fmaps) : 1;
      stride = int'(layer.stride);
      taps = int'(layer.filter_cols);
      if (depthwise) weight_words = int4 ? (groups * taps * q + 15) / 16 : (groups * taps * q + 7) / 8;
      else weight_words = int4 ? (groups * taps * q * filters_padded + 15) / 16 :
          (groups * taps * q * filters_padded + 7) / 8;

      // Chain-end values of every cluster, pass and output coordinate
      for (int k = 0; k < mesh_dim * mesh_dim; k++) begin
        int index;
        hn_placement_t place;
        longint pe_psum[int][int];
        index = (k / mesh_dim) * 4 + (k % mesh_dim);
        if (!mapping.cluster_enable[index]) continue;
        place = placement[index];
        for (int pr = 0; pr < PE_DIM; pr++) begin
          for (int pc = 0; pc < PE_DIM; pc++) begin
            logic [7:0] lr;
            logic [7:0] lc;
            int port;
            int half;
            int key;
            int positions;
            hn_map_flit_t own_weights[$];
            if (!mapping.pe_row_enable[pr] || !mapping.pe_col_enable[pc]) continue;
            lr = place.lrow + 8'(pr);
            lc = place.lcol + 8'(pc);
            port = int'(formula_eval(mapping.act_port, lr, lc) & 16'd1);
            half = int'(formula_eval(mapping.act_half, lr, lc) & 16'd1);
            key = k * PES_PER_CLUSTER + pr * PE_DIM + pc;
            pe_acts[key] = {};
            pe_weights[key] = {};

            // Flits this PE takes, in arrival order
            if (network.act_source[index][port] >= 0) begin
              foreach (network.feeder_flits[network.act_source[index][port]][i]) begin
                hn_map_flit_t flit;
                flit = network.feeder_flits[network.act_source[index][port]][i];
                if (network.tag_matches(
                        flit.tag,
                        formula_eval(mapping.act_row, lr, lc),
                        formula_eval(mapping.act_col, lr, lc),
                        int'(mapping.act_row_match_shift),
                        int'(mapping.act_col_match_shift)
                    ))
                  pe_acts[key].push_back(flit);
              end
            end
            if (network.weight_reaches[index]) begin
              foreach (network.weight_flits[i]) begin
                if (network.tag_matches(
                        network.weight_flits[i].tag,
                        formula_eval(mapping.w_row, lr, lc),
                        formula_eval(mapping.w_col, lr, lc),
                        int'(mapping.w_row_match_shift),
                        int'(mapping.w_col_match_shift)
                    ))
                  pe_weights[key].push_back(network.weight_flits[i]);
              end
            end
            positions = (outputs - 1) * stride + taps;
            if (pe_weights[key].size() != passes * weight_words) begin
              error($sformatf("cluster %0d pe %0d,%0d takes %0d weight words, %0d needed", k, pr,
                              pc, pe_weights[key].size(), passes * weight_words));
              continue;
            end
            if (pe_acts[key].size() != passes * fmaps * positions * groups) begin
              error($sformatf("cluster %0d pe %0d,%0d takes %0d activation flits, %0d needed", k,
                              pr, pc, pe_acts[key].size(), passes * fmaps * positions * groups));
              continue;
            end

            // Products of each pass and output pixel
            own_weights = pe_weights[key];
            for (int p = 0; p < passes; p++) begin
              int base;
              base = p * fmaps * positions * groups;
              for (int fm = 0; fm < fmaps; fm++) begin
                for (int x = 0; x < outputs; x++) begin
                  for (int f = 0; f < filters; f++) begin
                    longint sum;
                    sum = 0;
                    for (int s = 0; s < taps; s++) begin
                      for (int gi = 0; gi < groups; gi++) begin
                        hn_map_flit_t flit;
                        flit = pe_acts[key][base+((x*stride+s)*fmaps+fm)*groups+gi];
                        if (flit.tag.pass_parity != p[0]) error("activation pass parity");
                        for (int c = 0; c < q; c++) begin
                          int act;
                          int weight;
                          if (depthwise && gi * q + c != f) continue;
                          act = int'($signed(flit.data[8*(c+(q==4 ? 4*half : 0))+:8]));
                          if (depthwise)
                            weight = weight_value(own_weights, p * weight_words,
                                                  (gi * taps + s) * q + c, int4);
                          else
                            weight = weight_value(own_weights, p * weight_words,
                                                  ((gi * taps + s) * q + c) * filters_padded + f,
                                                  int4);
                          sum += act * weight;
                          products++;
                        end
                      end
                    end
                    pe_psum[(pr*4+pc)*16777216+p*256+fm*16+f][x] = sum;
                  end
                end
              end
            end
          end
        end

        // Accumulate down each PE column and key the chain ends by output coordinate
        for (int pc = 0; pc < PE_DIM; pc++) begin
          if (!mapping.pe_col_enable[pc]) continue;
          for (int p = 0; p < passes; p++) begin
            int ko;
            ko = p / channel_passes;
            for (int fm = 0; fm < fmaps; fm++) begin
            for (int f = 0; f < filters; f++) begin
              for (int x = 0; x < outputs; x++) begin
                longint running;
                running = 0;
                for (int pr = 0; pr < PE_DIM; pr++) begin
                  if (!mapping.pe_row_enable[pr]) continue;
                  if (mapping.chain_start_rows[pr]) running = 0;
                  if (pe_psum.exists((pr * 4 + pc) * 16777216 + p * 256 + fm * 16 + f))
                    running += pe_psum[(pr*4+pc)*16777216+p*256+fm*16+f][x];
                  if (mapping.chain_end_rows[pr]) begin
                    logic [7:0] lr;
                    logic [7:0] lc;
                    longint channel;
                    longint row;
                    longint col;
                    longint out_key;
                    lr = place.lrow + 8'(pr);
                    lc = place.lcol + 8'(pc);
                    channel = longint'(formula_eval(mapping.out_ch, lr, lc)) +
                        ko * longint'(mapping.out_ch_pass_step) + f;
                    row = longint'(formula_eval(mapping.out_row, lr, lc)) +
                        ko * longint'(mapping.out_row_pass_step) +
                        fm * longint'(mapping.fmap_out_row_step);
                    col = longint'(formula_eval(mapping.out_col, lr, lc)) +
                        ko * longint'(mapping.out_col_pass_step) + x;
                    out_key = ((row * longint'(layer.out_width) + col) << 16) + channel;
                    if (chain_value.exists(index * 4096 + p) && chain_value[index*4096+p].exists(out_key))
                      error($sformatf("cluster %0d produces one coordinate twice in pass %0d", k, p));
                    chain_value[index*4096+p][out_key] = running;
                  end
                end
              end
            end
            end
          end
        end
      end

      // Chain, reload and destination in pass order, each mesh column top to bottom
      for (int p = 0; p < passes; p++) begin
        int kc;
        kc = p % channel_passes;
        for (int c = 0; c < mesh_dim; c++) begin
          for (int r = 0; r < mesh_dim; r++) begin
            int index;
            hn_placement_t place;
            index = r * 4 + c;
            if (!mapping.cluster_enable[index]) continue;
            place = placement[index];
            if (!chain_value.exists(index * 4096 + p)) continue;
            pass_values = chain_value[index*4096+p];
            foreach (pass_values[coordinate]) begin
              longint total;
              total = pass_values[coordinate];
              if (place.chain_in) begin
                int above;
                above = (index - 4) * 4096 + p;
                if (r == 0 || placement[index-4].dest != PSUM_DEST_CHAIN || !chain_value.exists(above)
                    || !chain_value[above].exists(coordinate))
                  error($sformatf("cluster %0d pass %0d: no chain pair from above", index, p));
                else total += chain_value[above][coordinate];
              end
              if (place.reload_in && kc > 0) begin
                int source;
                source = -1;
                for (int below = r; below < mesh_dim && source < 0; below++) begin
                  if (mapping.cluster_enable[below*4+c] && placement[below*4+c].dest == PSUM_DEST_SPILL)
                    source = below * 4 + c;
                end
                if (source < 0 || !spill_value.exists(source * 4096 + p - 1) ||
                    !spill_value[source*4096+p-1].exists(coordinate))
                  error($sformatf("cluster %0d pass %0d: nothing to reload", index, p));
                else total += spill_value[source*4096+p-1][coordinate];
              end
              chain_value[index*4096+p][coordinate] = total;
              if (place.dest == PSUM_DEST_SPILL && kc < channel_passes - 1) begin
                spill_value[index*4096+p][coordinate] = total;
              end else if (place.dest == PSUM_DEST_POST || place.dest == PSUM_DEST_SPILL) begin
                produced[coordinate] = produced.exists(coordinate) ? produced[coordinate] + total : total;
                produced_count[coordinate] =
                    produced_count.exists(coordinate) ? produced_count[coordinate] + 1 : 1;
              end
            end
          end
        end
      end
    endfunction

    // Every output is produced exactly once and agrees with the reference accumulator
    function int compare();
      for (int pixel = 0; pixel < model.out_height * model.out_width; pixel++) begin
        for (int m = 0; m < model.out_channels; m++) begin
          longint key;
          key = (longint'(pixel) << 16) + m;
          if (!produced.exists(key)) error($sformatf("pixel %0d channel %0d never produced", pixel, m));
          else begin
            if (produced_count[key] != 1)
              error($sformatf("pixel %0d channel %0d produced %0d times", pixel, m,
                              produced_count[key]));
            if (int'(produced[key]) != model.acc[pixel*model.out_channels+m])
              error($sformatf("pixel %0d channel %0d: mapping gives %0d, model %0d", pixel, m,
                              produced[key], model.acc[pixel*model.out_channels+m]));
          end
        end
      end
      foreach (produced[key]) begin
        if ((key >> 16) >= model.out_height * model.out_width || (key & 16'hFFFF) >= model.out_channels)
          error($sformatf("output at pixel %0d channel %0d outside the tile", key >> 16,
                          key & 16'hFFFF));
      end
      return errors;
    endfunction

    // Buffer reads the feeders make, one for each flit inside the tile
    // Window rows that a feeder takes from its row buffer in every pass after the first
    function int reuse_rows(hn_feeder_prog_t prog);
      for (int rows = FEEDER_REUSE_MAX; rows >= 1; rows--) begin
        if (prog.count3 >= 16'd2 && prog.x_pass_step == 16'd0 && prog.y_pass_step == 16'd0
            && rows <= int'(prog.count0) - 1
            && prog.stride3 == 16'((longint'(prog.count0) - longint'(rows)) * longint'(prog.stride0))
            && longint'(rows) * longint'(prog.count1) * longint'(prog.count2) <= longint'(FEEDER_ROW_WORDS))
          return rows;
      end
      return 0;
    endfunction

    function int feeder_reads();
      int reads;
      reads = 0;
      foreach (feeder[f]) begin
        int reuse;
        if (!feeder[f].enable) continue;
        reuse = reuse_rows(feeder[f]);
        for (int l3 = 0; l3 < int'(feeder[f].count3); l3++) begin
          for (int l2 = 0; l2 < int'(feeder[f].count2); l2++) begin
            for (int l1 = 0; l1 < int'(feeder[f].count1); l1++) begin
              int x;
              int y;
              x = int'($signed(feeder[f].x_start)) + l1 + l3 * int'($signed(feeder[f].x_pass_step));
              y = int'($signed(feeder[f].y_start)) + l2 + l3 * int'($signed(feeder[f].y_pass_step));
              if (x >= 0 && x < int'(layer.in_width) && y >= 0 && y < int'(layer.in_height))
                reads += int'(feeder[f].count0) - (l3 != 0 ? reuse : 0);
            end
          end
        end
      end
      return reads;
    endfunction

    function int output_words();
      return model.result_height * model.result_width * out_groups();
    endfunction

    // Every flit each enabled PE must take, in order
    function void predict_flits(hn_tb_flit_board board);
      foreach (pe_acts[key]) begin
        int k;
        int pe;
        k  = key / PES_PER_CLUSTER;
        pe = key % PES_PER_CLUSTER;
        foreach (pe_acts[key][i]) board.expect_act(k, pe, pe_acts[key][i].data, pe_acts[key][i].tag);
        foreach (pe_weights[key][i])
        board.expect_weight(k, pe, pe_weights[key][i].data, pe_weights[key][i].tag);
      end
    endfunction

    // Stored result against the model; the bytes around each row keep their poison
    function int check_output(hn_tb_memory memory, int max_report);
      int errors_seen;
      int groups;
      groups = out_groups();
      errors_seen = 0;
      for (int y = 0; y < model.result_height; y++) begin
        for (int x = 0; x < model.result_width; x++) begin
          for (int m = 0; m < groups * 8; m++) begin
            bit [7:0] expected;
            bit [7:0] seen;
            expected = m < model.out_channels ?
                model.result[(y*model.result_width+x)*model.out_channels+m] : 8'h00;
            seen = memory.read8(output_address + y * output_pitch + x * groups * 8 + m);
            if (seen !== expected) begin
              if (errors_seen < max_report)
                $display("OUTPUT ERROR %s: y %0d x %0d channel %0d expected %0d seen %0d", name, y,
                         x, m, $signed(expected), $signed(seen));
              errors_seen++;
            end
          end
        end
      end
      for (int b = 1; b <= 64; b++) begin
        if (memory.read8(output_address - b) != 8'hEE ||
            memory.read8(output_address + model.result_height * output_pitch + b - 1) != 8'hEE) begin
          if (errors_seen < max_report) $display("OUTPUT ERROR %s: write outside the tile", name);
          errors_seen++;
          break;
        end
      end
      return errors_seen;
    endfunction

    function void dump(string path);
      model.dump(path);
    endfunction
  endclass

endpackage
