// Layer case: mapping, descriptor, weight stream and checks

package hn_tb_case_pkg;
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_ref_model_pkg::*;

  // One legal way of splitting the input channels over a PE chain
  typedef struct {
    int q;
    int chain_rows;
    int group_log2;
  } hn_tb_split_t;

  class hn_tb_conv_case;
    string name;
    int mesh_dim = 4;

    // Layer
    int height;
    int width;
    int in_channels;
    int out_channels;
    bit int4;
    int act_mode;
    int act_max;
    bit residual_enable;

    // Mapping
    int q;
    int group_log2;
    int chain_rows;
    int filters;
    int pe_cols;
    int mesh_cols;
    int mesh_rows;
    int passes;
    int block_rows;
    bit long_row;

    // Derived sizes
    int in_groups;
    int out_groups;
    int groups;
    int block_pixels;
    int filters_padded;
    int weight_bytes_per_pe;
    int pass_step;

    // Descriptor options
    bit load_input = 1'b1;
    bit load_param = 1'b1;
    bit store = 1'b1;
    bit record;
    bit bad_magic;
    bit spill_one_pass;
    int input_xfer_variant;
    int output_xfer_variant;

    // Tensors and reference
    hn_ref_layer model;
    bit [7:0] input_words[];
    bit [7:0] weight_stream[];

    // Memory placement
    longint unsigned input_address;
    longint unsigned input_pitch;
    longint unsigned weight_address;
    longint unsigned param_address;
    longint unsigned residual_address;
    longint unsigned residual_pitch;
    longint unsigned output_address;
    longint unsigned output_pitch;

    // Buffer placement
    hn_region_t input_region;
    hn_region_t output_region;
    hn_region_t param_region;
    hn_region_t residual_region;

    function new(string case_name);
      name = case_name;
    endfunction

    // Sizes that follow from the shape and mapping
    function void derive();
      in_groups = (in_channels + 7) / 8;
      out_groups = (out_channels + 7) / 8;
      groups = 1 << group_log2;
      block_pixels = long_row ? width / mesh_rows : block_rows * width;
      if (int4) filters_padded = (filters + 3) / 4 * 4;
      else filters_padded = (filters + 1) / 2 * 2;
      weight_bytes_per_pe = int4 ? groups * q * filters_padded / 2 : groups * q * filters_padded;
      pass_step = mesh_cols * pe_cols * filters;
    endfunction

    // Check the mapping rules that the generator relies on
    function string illegal();
      derive();
      if (q == 8 && chain_rows * groups != in_groups) return "channel split";
      if (q == 4 && (chain_rows % 2 != 0 || chain_rows / 2 * groups != in_groups))
        return "half split";
      if (q * groups > PE_ACT_BYTES) return "activation scratchpad";
      if (weight_bytes_per_pe > PE_WEIGHT_BYTES) return "weight scratchpad";
      if (filters > PE_PSUM_ENTRIES) return "psum scratchpad";
      if (passes * pass_step < out_channels || passes * pass_step - out_channels >= 8)
        return "filter cover";
      if (!long_row && height != mesh_rows * block_rows) return "pixel blocks";
      if (long_row && (height != 1 || width != mesh_rows * block_pixels)) return "long row blocks";
      if (block_pixels > 255) return "block size";
      if (mesh_cols > mesh_dim || mesh_rows > mesh_dim) return "mesh size";
      return "";
    endfunction

    // Directed 1x1 layer across all clusters
    function void set_directed(int dim);
      mesh_dim = dim;
      height = 8;
      width = 8;
      in_channels = 64;
      out_channels = 64;
      int4 = 1'b0;
      act_mode = ACT_MODE_RELU;
      act_max = 0;
      residual_enable = 1'b0;
      q = 8;
      chain_rows = 4;
      group_log2 = 1;
      filters = 4;
      pe_cols = 4;
      mesh_cols = dim;
      mesh_rows = dim;
      passes = 64 / (dim * 16);
      block_rows = 8 / dim;
      input_xfer_variant = 0;
      output_xfer_variant = 0;
    endfunction

    // Smallest layer: one pixel, eight channels, one PE
    function void set_tiny();
      mesh_dim = 4;
      height = 1;
      width = 1;
      in_channels = 8;
      out_channels = 8;
      int4 = 1'b0;
      act_mode = ACT_MODE_NONE;
      act_max = 0;
      residual_enable = 1'b0;
      q = 8;
      chain_rows = 1;
      group_log2 = 0;
      filters = 8;
      pe_cols = 1;
      mesh_cols = 1;
      mesh_rows = 1;
      passes = 1;
      block_rows = 1;
      input_xfer_variant = 0;
      output_xfer_variant = 0;
    endfunction

    // Pointwise layer for the MAC-active figure: one row tile of a 28x28, 64 to 128 layer
    function void set_pointwise_tile(int rows);
      mesh_dim = 4;
      height = 1;
      width = rows * 28;
      in_channels = 64;
      out_channels = 128;
      int4 = 1'b0;
      act_mode = ACT_MODE_RELU;
      act_max = 0;
      residual_enable = 1'b0;
      q = 8;
      chain_rows = 4;
      group_log2 = 1;
      filters = 2;
      pe_cols = 4;
      mesh_cols = 4;
      mesh_rows = 4;
      passes = 4;
      block_rows = 1;
      long_row = 1'b1;
      input_xfer_variant = 1;
      output_xfer_variant = 1;
    endfunction

    // Random legal 1x1 mapping
    function void choose(hn_tb_rng rng, int dim, int pixel_budget);
      hn_tb_split_t splits[$];
      int cover_choices[5][2];
      int pick;
      mesh_dim = dim;
      do begin
        splits.delete();
        in_groups = rng.range(1, 8);
        if (in_groups == 5 || in_groups == 7) in_groups++;
        for (int rows = 1; rows <= 4; rows++) begin
          for (int log2 = 0; log2 <= 2; log2++) begin
            hn_tb_split_t split;
            if ((1 << log2) * rows == in_groups && 8 * (1 << log2) <= PE_ACT_BYTES) begin
              split.q = 8;
              split.chain_rows = rows;
              split.group_log2 = log2;
              splits.push_back(split);
            end
            if (rows % 2 == 0 && (1 << log2) * rows / 2 == in_groups && 4 * (1 << log2) <= PE_ACT_BYTES) begin
              split.q = 4;
              split.chain_rows = rows;
              split.group_log2 = log2;
              splits.push_back(split);
            end
          end
        end
        pick = rng.range(0, splits.size() - 1);
        q = splits[pick].q;
        chain_rows = splits[pick].chain_rows;
        group_log2 = splits[pick].group_log2;
        in_channels = in_groups * 8 - rng.range(0, 7);

        // Filters per PE and PE columns, eight or sixteen channels per cluster
        cover_choices = '{'{8, 1}, '{4, 2}, '{8, 2}, '{2, 4}, '{4, 4}};
        pick = rng.range(0, 4);
        filters = cover_choices[pick][0];
        pe_cols = cover_choices[pick][1];
        int4 = rng.chance(35);
        mesh_cols = rng.range(1, dim);
        passes = rng.range(1, 3);
        derive();
        out_channels = passes * pass_step - rng.range(0, 7);

        // Pixels, split into equal row blocks over the mesh rows
        mesh_rows = rng.range(1, dim);
        long_row = rng.chance(25);
        if (long_row) begin
          block_rows = 1;
          height = 1;
          width = mesh_rows * rng.range(1, 24);
          while (width * passes * in_groups > pixel_budget && width > mesh_rows) width -= mesh_rows;
        end else begin
          block_rows = rng.range(1, 3);
          height = mesh_rows * block_rows;
          width = rng.range(1, 12);
          while (height * width * passes * in_groups > pixel_budget && width > 1) width--;
        end
        derive();
      end while (illegal() != "");

      act_mode = rng.range(0, 2);
      act_max = rng.range(1, 127);
      residual_enable = rng.chance(30);
      input_xfer_variant = rng.range(0, 3);
      output_xfer_variant = rng.range(0, 3);
    endfunction

    // Random tensors and parameters
    virtual function void fill(hn_tb_rng rng);
      derive();
      model = new();
      model.in_height = height;
      model.in_width = width;
      model.in_channels = in_channels;
      model.out_channels = out_channels;
      model.out_height = height;
      model.out_width = width;
      model.kind = KIND_CONV;
      model.filter_rows = 1;
      model.filter_cols = 1;
      model.stride = 1;
      model.pad_top = 0;
      model.pad_left = 0;
      model.act_mode = act_mode;
      model.act_max = act_max;
      model.pool_mode = POOL_MODE_NONE;
      model.residual_enable = residual_enable;
      model.activation = new[height * width * in_channels];
      foreach (model.activation[i])
      model.activation[i] = rng.chance(15) ? 8'sd0 : byte'(rng.range(-128, 127));
      model.weight = new[out_channels * in_channels];
      foreach (model.weight[i]) begin
        if (int4) model.weight[i] = byte'(rng.range(-8, 7));
        else model.weight[i] = byte'(rng.range(-128, 127));
      end
      model.bias  = new[out_channels];
      model.scale = new[out_channels];
      model.shift = new[out_channels];
      foreach (model.bias[m]) begin
        model.bias[m]  = rng.chance(10) ? int'(rng.next32()) : rng.range(-65536, 65535);
        model.scale[m] = rng.chance(10) ? int'(rng.next32()) : rng.range(1, 32767);
        if (rng.chance(15)) model.scale[m] = -model.scale[m];
        model.shift[m] = rng.chance(5) ?
            0 : (rng.chance(5) ? 63 : rng.range(int4 ? 10 : 14, int4 ? 22 : 26));
      end
      model.residual = new[height * width * out_channels];
      foreach (model.residual[i]) model.residual[i] = byte'(rng.range(-128, 127));
      model.run();

      // Buffer image of the input tile, channels padded with zero
      input_words = new[height * width * in_groups * 8];
      foreach (input_words[i]) input_words[i] = 8'h00;
      for (int p = 0; p < height * width; p++) begin
        for (int c = 0; c < in_channels; c++) begin
          input_words[p*in_groups*8+c] = model.activation[p*in_channels+c];
        end
      end
    endfunction

    function bit [63:0] input_word(int pixel, int group);
      bit [63:0] word;
      for (int i = 0; i < 8; i++) word[8*i+:8] = input_words[(pixel*in_groups+group)*8+i];
      return word;
    endfunction

    // Input channel of PE row, channel group and slot
    function int pe_channel(int pe_row, int group_index, int slot);
      if (q == 8) return (pe_row * groups + group_index) * 8 + slot;
      return ((pe_row / 2) * groups + group_index) * 8 + (pe_row % 2) * 4 + slot;
    endfunction

    // Filter of logical column, pass and filter slot
    function int pe_filter(int logical_col, int pass, int slot);
      return logical_col * filters + pass * pass_step + slot;
    endfunction

    // Weight bytes of one PE for one pass, in scratchpad order
    function void pe_weights(int pe_row, int logical_col, int pass, ref bit [7:0] bytes[]);
      int values[];
      values = new[groups * q * filters_padded];
      foreach (values[i]) values[i] = 0;
      for (int gi = 0; gi < groups; gi++) begin
        for (int c = 0; c < q; c++) begin
          for (int f = 0; f < filters_padded; f++) begin
            int channel;
            int filter;
            channel = pe_channel(pe_row, gi, c);
            filter  = pe_filter(logical_col, pass, f);
            if (f < filters && channel < in_channels && filter < out_channels) begin
              values[(gi*q+c)*filters_padded+f] = int'(model.weight[filter*in_channels+channel]);
            end
          end
        end
      end
      bytes = new[weight_bytes_per_pe];
      if (int4) begin
        foreach (bytes[i]) bytes[i] = {values[2*i+1][3:0], values[2*i][3:0]};
      end else begin
        foreach (bytes[i]) bytes[i] = values[i][7:0];
      end
    endfunction

    // Weight packets in a random order per pass; one packet is split in two when the
    // word count is odd, because a PE fills its half in arrival order either way
    virtual function void build_weights(hn_tb_rng rng);
      bit [63:0] words[$];
      int packet_row[$];
      int packet_col[$];
      int order[$];
      int total_words;
      int split_done;
      hn_weight_header_t header;
      total_words = 0;
      for (int p = 0; p < passes; p++) begin
        for (int r = 0; r < chain_rows; r++) begin
          for (int lc = 0; lc < mesh_cols * pe_cols; lc++) begin
            total_words += 1 + weight_bytes_per_pe / 8;
          end
        end
      end
      split_done = (total_words % 2 == 0) ? 1 : 0;
      for (int p = 0; p < passes; p++) begin
        order.delete();
        for (int i = 0; i < chain_rows * mesh_cols * pe_cols; i++) order.push_back(i);
        for (int i = order.size() - 1; i > 0; i--) begin
          int j;
          int swap;
          j = rng.range(0, i);
          swap = order[i];
          order[i] = order[j];
          order[j] = swap;
        end
        foreach (order[n]) begin
          bit [7:0] bytes[];
          int pe_row;
          int logical_col;
          int payload;
          bit final_packet;
          pe_row = order[n] / (mesh_cols * pe_cols);
          logical_col = order[n] % (mesh_cols * pe_cols);
          pe_weights(pe_row, logical_col, p, bytes);
          payload = weight_bytes_per_pe / 8;
          final_packet = (p == passes - 1) && (n == order.size() - 1);
          for (int part = 0; part < 2; part++) begin
            int first;
            int count;
            if (part == 0 && split_done == 0 && payload >= 2) begin
              first = 0;
              count = 1;
            end else if (part == 0) begin
              first = 0;
              count = payload;
            end else if (split_done == 0 && payload >= 2) begin
              first = 1;
              count = payload - 1;
              split_done = 1;
            end else begin
              count = 0;
              first = 0;
            end
            if (count > 0) begin
              header = '0;
              header.words = 16'(count);
              header.row = TAG_ID_W'(pe_row);
              header.col = TAG_ID_W'(logical_col);
              header.pass_parity = p[0];
              header.last_packet = final_packet && (first + count == payload);
              words.push_back(64'(header));
              for (int w = first; w < first + count; w++) begin
                bit [63:0] word;
                for (int b = 0; b < 8; b++) word[8*b+:8] = bytes[8*w+b];
                words.push_back(word);
              end
            end
          end
        end
      end
      if (words.size() % 2 != 0) $error("%s: weight stream has an odd word count", name);
      weight_stream = new[words.size() * 8];
      foreach (words[w]) for (int b = 0; b < 8; b++) weight_stream[8*w+b] = words[w][8*b+:8];
    endfunction

    // Regions placed in consecutive row ranges of random bank sets
    function hn_region_t make_region(hn_tb_rng rng, int words, ref int row_cursor,
                                     input int force_k);
      hn_region_t region;
      int k;
      int rows;
      k = force_k >= 0 ? force_k : rng.range(0, 3);
      rows = (words + (1 << k) - 1) >> k;
      if (row_cursor + rows > GB_ROWS) begin
        k = 3;
        rows = (words + 7) >> 3;
      end
      region = '0;
      region.bank_log2 = 2'(k);
      region.first_bank = GB_BANK_W'(rng.range(0, (8 >> k) - 1) << k);
      region.base_row = GB_ROW_W'(row_cursor);
      region.row_count = 12'(rows);
      row_cursor += rows;
      return region;
    endfunction

    virtual function void place_regions(hn_tb_rng rng, int first_row, bit wide);
      int cursor;
      cursor = first_row;
      input_region = make_region(rng, height * width * in_groups, cursor, wide ? 3 : -1);
      output_region = make_region(rng, height * width * out_groups, cursor, wide ? 3 : -1);
      param_region = make_region(rng, out_groups * 16, cursor, wide ? 3 : -1);
      residual_region = residual_enable ?
          make_region(rng, height * width * out_groups, cursor, wide ? 3 : -1) : '0;
      if (cursor > GB_ROWS) $error("%s: regions do not fit in the buffer", name);
    endfunction

    // Memory placement from a running arena pointer
    virtual function void place_memory(hn_tb_rng rng, ref longint unsigned arena);
      arena = (arena + 4095) & ~64'(4095);
      input_pitch = width * in_groups * 8 + (rng.chance(40) ? 8 * rng.range(1, 4) : 0);
      input_address = arena + 8 * rng.range(0, 63);
      arena = input_address + height * input_pitch + 64;
      weight_address = (arena + 15) & ~64'(15);
      arena = weight_address + weight_stream.size() + 64;
      param_address = arena + 8 * rng.range(0, 8);
      arena = param_address + out_groups * 128 + 64;
      residual_pitch = width * out_groups * 8 + (rng.chance(40) ? 8 * rng.range(1, 4) : 0);
      residual_address = arena + 8 * rng.range(0, 8);
      arena = residual_address + height * residual_pitch + 64;
      output_pitch = width * out_groups * 8 + (rng.chance(40) ? 8 * rng.range(1, 4) : 0);
      output_address = arena + 8 * rng.range(0, 63);
      arena = output_address + height * output_pitch + 64;
    endfunction

    // Tile transfer of the case's height x width tile with words_per_pixel words per pixel
    function hn_xfer_t make_xfer(longint unsigned address, longint unsigned pitch,
                                 int words_per_pixel, hn_region_t region, int variant);
      return tile_xfer(address, pitch, words_per_pixel, region, variant, height, width);
    endfunction

    // Tile transfer of rows x cols pixels of words_per_pixel words
    function hn_xfer_t tile_xfer(longint unsigned address, longint unsigned pitch,
                                 int words_per_pixel, hn_region_t region, int variant, int rows,
                                 int cols);
      hn_xfer_t xfer;
      int pixel_bytes;
      pixel_bytes = words_per_pixel * 8;
      xfer = '0;
      xfer.address = address;
      xfer.region = region;
      xfer.count3 = 1;
      unique case (variant)
        1: begin
          xfer.run_bytes = 16'(pixel_bytes * cols);
          xfer.count1 = 1;
          xfer.count2 = 16'(rows);
          xfer.stride2 = 32'(pitch);
        end
        2: begin
          xfer.run_bytes = 16'(pixel_bytes);
          xfer.count1 = 16'(cols);
          xfer.stride1 = 32'(pixel_bytes);
          xfer.count2 = 1;
          xfer.count3 = 16'(rows);
          xfer.stride3 = 32'(pitch);
        end
        3: begin
          if (pitch == pixel_bytes * cols && pixel_bytes * cols * rows < 65536) begin
            xfer.run_bytes = 16'(pixel_bytes * cols * rows);
            xfer.count1 = 1;
            xfer.count2 = 1;
          end else begin
            xfer.run_bytes = 16'(pixel_bytes * cols);
            xfer.count1 = 1;
            xfer.count2 = 16'(rows);
            xfer.stride2 = 32'(pitch);
          end
        end
        default: begin
          xfer.run_bytes = 16'(pixel_bytes);
          xfer.count1 = 16'(cols);
          xfer.stride1 = 32'(pixel_bytes);
          xfer.count2 = 16'(rows);
          xfer.stride2 = 32'(pitch);
        end
      endcase
      return xfer;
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

    virtual function hn_mapping_t make_mapping();
      hn_mapping_t mapping;
      mapping = '0;
      mapping.filters = 8'(filters);
      mapping.channels_per_flit = 8'(q);
      mapping.group_log2 = 8'(group_log2);
      mapping.fmaps = 8'd1;
      mapping.outputs_per_pass = 16'(block_pixels);
      mapping.passes = 16'(passes);
      mapping.chain_start_rows = 8'd1;
      mapping.chain_end_rows = 8'(1 << (chain_rows - 1));
      for (int r = 0; r < mesh_rows; r++) begin
        for (int c = 0; c < mesh_cols; c++) mapping.cluster_enable[r*4+c] = 1'b1;
      end
      mapping.pe_row_enable = 8'((1 << chain_rows) - 1);
      mapping.pe_col_enable = 8'((1 << pe_cols) - 1);

      // Size the spill of cluster 0 exactly, so only its single channel pass is illegal
      if (spill_one_pass) mapping.spill_words = 16'(block_pixels * pe_cols * ((filters + 1) / 2));

      // PE identifiers from LR = 4 * mesh row + pe row and LC = mesh col * pe_cols + pe col
      if (q == 8) begin
        mapping.act_row  = formula(0, 3, 1, 0, 0, 0, 0);
        mapping.act_half = '0;
      end else begin
        mapping.act_row  = formula(1, 1, 1, 0, 0, 0, 0);
        mapping.act_half = formula(0, 1, 1, 0, 0, 0, 0);
      end
      mapping.act_col = '0;
      mapping.act_port = '0;
      mapping.act_row_match_shift = 8'(group_log2);
      mapping.act_col_match_shift = 8'd0;
      mapping.w_row = formula(0, 3, 1, 0, 0, 0, 0);
      mapping.w_col = formula(0, 0, 0, 0, 255, 1, 0);
      mapping.w_row_match_shift = 8'd0;
      mapping.w_col_match_shift = 8'd0;
      mapping.out_ch = formula(0, 0, 0, 0, 255, filters, 0);
      mapping.out_row = '0;
      mapping.out_col = formula(2, 255, block_pixels, 0, 0, 0, 0);
      mapping.out_ch_pass_step = 16'(pass_step);
      mapping.out_row_pass_step = 16'd0;
      mapping.out_col_pass_step = 16'd0;
      return mapping;
    endfunction

    virtual function hn_layer_t make_layer();
      hn_layer_t layer;
      layer = '0;
      layer.in_height = 16'(height);
      layer.in_width = 16'(width);
      layer.in_channels = 16'(in_channels);
      layer.out_channels = 16'(out_channels);
      layer.out_height = 16'(height);
      layer.out_width = 16'(width);
      layer.kind = LAYER_CONV;
      layer.filter_rows = 8'd1;
      layer.filter_cols = 8'd1;
      layer.stride = 8'd1;
      layer.int4 = 8'(int4);
      layer.act_mode = hn_act_mode_e'(act_mode);
      layer.act_max = 8'(act_max);
      layer.pool_mode = POOL_NONE;
      layer.residual_enable = 8'(residual_enable);
      layer.input_region = input_region;
      layer.output_region = output_region;
      layer.residual_region = residual_region;
      layer.param_region = param_region;
      if (spill_one_pass) begin
        layer.spill_region.bank_log2 = 2'd3;
        layer.spill_region.row_count = 12'((block_pixels * pe_cols * ((filters + 1) / 2) + 7) / 8);
        layer.spill_region.base_row  = GB_ROW_W'(GB_ROWS - int'(layer.spill_region.row_count));
      end
      return layer;
    endfunction

    // The 1 KiB descriptor
    virtual function void build_descriptor(ref bit [7:0] d[]);
      hn_desc_flags_t flags;
      hn_placement_t placement;
      hn_feeder_prog_t feeder;
      hn_route_t route;
      d = new[DESC_BYTES];
      foreach (d[i]) d[i] = 8'h00;

      flags = '0;
      flags.magic = bad_magic ? 8'h5A : DESC_MAGIC;
      flags.record = record;
      flags.load_input = load_input;
      flags.load_residual = residual_enable;
      flags.load_param = load_param;
      flags.store = store;
      flags.compute = 1'b1;
      flags.weights = 1'b1;
      hn_tb_put(d, DESC_OFF_WEIGHT_ADDR, 1024'(weight_address), 8);
      hn_tb_put(d, DESC_OFF_WEIGHT_BYTES, 1024'(weight_stream.size()), 4);
      hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);

      if (load_input) begin
        hn_tb_put(d, DESC_OFF_XFER_INPUT, 1024'(make_xfer(
                  input_address, input_pitch, in_groups, input_region, input_xfer_variant)),
                  DESC_XFER_BYTES);
      end
      if (residual_enable) begin
        hn_tb_put(d, DESC_OFF_XFER_RESIDUAL, 1024'(make_xfer(
                  residual_address, residual_pitch, out_groups, residual_region, 0)),
                  DESC_XFER_BYTES);
      end
      if (load_param) begin
        hn_xfer_t xfer;
        xfer = '0;
        xfer.address = param_address;
        xfer.region = param_region;
        xfer.run_bytes = 16'(out_groups * 128);
        xfer.count1 = 1;
        xfer.count2 = 1;
        xfer.count3 = 1;
        hn_tb_put(d, DESC_OFF_XFER_PARAM, 1024'(xfer), DESC_XFER_BYTES);
      end
      if (store) begin
        hn_tb_put(d, DESC_OFF_XFER_STORE, 1024'(make_xfer(
                  output_address, output_pitch, out_groups, output_region, output_xfer_variant)),
                  DESC_XFER_BYTES);
      end
      hn_tb_put(d, DESC_OFF_LAYER, 1024'(make_layer()), 64);
      hn_tb_put(d, DESC_OFF_MAPPING, 1024'(make_mapping()), 128);

      // Placements of the enabled clusters
      for (int r = 0; r < mesh_rows; r++) begin
        for (int c = 0; c < mesh_cols; c++) begin
          placement = '0;
          placement.lrow = 8'(4 * r);
          placement.lcol = 8'(c * pe_cols);
          placement.dest = (spill_one_pass && r == 0 && c == 0) ? PSUM_DEST_SPILL : PSUM_DEST_POST;
          hn_tb_put(d, DESC_OFF_PLACEMENT + (r * 4 + c) * DESC_PLACEMENT_BYTES, 1024'(placement),
                    4);
        end
      end

      // West feeder of each used mesh row walks its row block, replayed once per pass
      for (int r = 0; r < mesh_rows; r++) begin
        feeder = '0;
        feeder.enable = 1'b1;
        feeder.col_all = 1'b1;
        feeder.base = 16'(r * block_pixels * in_groups);
        feeder.count0 = 16'(in_groups);
        feeder.count1 = 16'(long_row ? block_pixels : width);
        feeder.count2 = 16'(long_row ? 1 : block_rows);
        feeder.count3 = 16'(passes);
        feeder.stride0 = 16'd1;
        feeder.stride1 = 16'(in_groups);
        feeder.stride2 = 16'(width * in_groups);
        feeder.stride3 = 16'd0;
        feeder.x_start = 16'(long_row ? r * block_pixels : 0);
        feeder.y_start = 16'(long_row ? 0 : r * block_rows);
        feeder.tag_row_select = 8'b0001;
        hn_tb_put(d, DESC_OFF_FEEDERS + r * DESC_FEEDER_BYTES, 1024'(feeder), DESC_FEEDER_BYTES);
      end

      // Activation routes run east along each used mesh row
      for (int r = 0; r < mesh_rows; r++) begin
        for (int c = 0; c < mesh_cols; c++) begin
          route = '0;
          route.local0 = ROUTE_FROM_WEST;
          if (c < mesh_cols - 1) route.east = ROUTE_FROM_WEST;
          hn_tb_put(d, DESC_OFF_ACT_ROUTES + (r * 4 + c) * DESC_ROUTE_BYTES, 1024'(route), 4);
        end
      end

      // Weight routes run east along row 0, then south down each used column
      for (int r = 0; r < mesh_rows; r++) begin
        for (int c = 0; c < mesh_cols; c++) begin
          route = '0;
          if (r == 0) begin
            route.local0 = ROUTE_FROM_WEST;
            if (c < mesh_cols - 1) route.east = ROUTE_FROM_WEST;
            if (mesh_rows > 1) route.south = ROUTE_FROM_WEST;
          end else begin
            route.local0 = ROUTE_FROM_NORTH;
            if (r < mesh_rows - 1) route.south = ROUTE_FROM_NORTH;
          end
          hn_tb_put(d, DESC_OFF_WEIGHT_ROUTES + (r * 4 + c) * DESC_ROUTE_BYTES, 1024'(route), 4);
        end
      end
    endfunction

    // Inputs, parameters and residual in memory; the output area is poisoned
    virtual function void write_memory(hn_tb_memory memory);
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          for (int b = 0; b < in_groups * 8; b++) begin
            memory.write8(input_address + y * input_pitch + x * in_groups * 8 + b,
                          input_words[(y*width+x)*in_groups*8+b]);
          end
        end
      end
      memory.write_array(weight_address, weight_stream);
      for (int g = 0; g < out_groups; g++) begin
        bit [7:0] shifts[8];
        for (int j = 0; j < 8; j++) begin
          int m;
          m = 8 * g + j;
          memory.write32(param_address + g * 128 + j * 8, m < out_channels ? model.bias[m] : 0);
          memory.write32(param_address + g * 128 + j * 8 + 4,
                         m < out_channels ? model.scale[m] : 0);
          shifts[j] = m < out_channels ? 8'(model.shift[m]) : 8'h00;
        end
        for (int j = 0; j < 8; j++) memory.write8(param_address + g * 128 + 64 + j, shifts[j]);
        for (int j = 72; j < 128; j++) memory.write8(param_address + g * 128 + j, 8'h00);
      end
      if (residual_enable) begin
        for (int y = 0; y < height; y++) begin
          for (int x = 0; x < width; x++) begin
            for (int m = 0; m < out_groups * 8; m++) begin
              memory.write8(residual_address + y * residual_pitch + x * out_groups * 8 + m,
                            m < out_channels ? model.residual[(y*width+x)*out_channels+m] : 8'h00);
            end
          end
        end
      end
      memory.poison(output_address - 8, int'(height * output_pitch) + 16, 8'hEE);
    endfunction

    // Flits each PE must take, in order
    virtual function void predict_flits(hn_tb_flit_board board);
      for (int r = 0; r < mesh_rows; r++) begin
        for (int c = 0; c < mesh_cols; c++) begin
          for (int pr = 0; pr < chain_rows; pr++) begin
            for (int pc = 0; pc < pe_cols; pc++) begin
              int cluster;
              int pe;
              cluster = r * mesh_dim + c;
              pe = pr * PE_DIM + pc;

              // Activations: every pixel of the row block, once per pass
              for (int p = 0; p < passes; p++) begin
                for (int pixel = 0; pixel < block_pixels; pixel++) begin
                  for (int gi = 0; gi < groups; gi++) begin
                    hn_tag_t tag;
                    int group;
                    group = (q == 8 ? pr * groups : (pr / 2) * groups) + gi;
                    tag = '0;
                    tag.row = TAG_ID_W'(group);
                    tag.col_all = 1'b1;
                    tag.pass_parity = p[0];
                    tag.last = (p == passes - 1) && (pixel == block_pixels - 1) && (group == in_groups - 1);
                    board.expect_act(cluster, pe, input_word(r * block_pixels + pixel, group), tag);
                  end
                end
              end
            end
          end
        end
      end
      predict_weight_flits(board);
    endfunction

    // Weight flits from the stream, delivered to every PE whose identifiers match
    function void predict_weight_flits(hn_tb_flit_board board);
      int word_index;
      int total;
      total = weight_stream.size() / 8;
      word_index = 0;
      while (word_index < total) begin
        hn_weight_header_t header;
        bit [63:0] word;
        for (int b = 0; b < 8; b++) word[8*b+:8] = weight_stream[8*word_index+b];
        header = hn_weight_header_t'(word);
        word_index++;
        for (int w = 0; w < header.words; w++) begin
          hn_tag_t tag;
          for (int b = 0; b < 8; b++) word[8*b+:8] = weight_stream[8*(word_index+w)+b];
          tag = '0;
          tag.row = header.row;
          tag.col = header.col;
          tag.pass_parity = header.pass_parity;
          tag.last = header.last_packet && (w == header.words - 1);
          for (int r = 0; r < mesh_rows; r++) begin
            for (int c = 0; c < mesh_cols; c++) begin
              for (int pr = 0; pr < chain_rows; pr++) begin
                for (int pc = 0; pc < pe_cols; pc++) begin
                  if (pr == int'(header.row) && c * pe_cols + pc == int'(header.col)) begin
                    board.expect_weight(r * mesh_dim + c, pr * PE_DIM + pc, word, tag);
                  end
                end
              end
            end
          end
        end
        word_index += header.words;
      end
    endfunction

    // Compare the stored output with the model; pitch gaps must keep their poison
    virtual function int check_output(hn_tb_memory memory, int max_report);
      int errors;
      errors = 0;
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          for (int m = 0; m < out_groups * 8; m++) begin
            bit [7:0] expected;
            bit [7:0] seen;
            expected = m < out_channels ? model.result[(y*width+x)*out_channels+m] : 8'h00;
            seen = memory.read8(output_address + y * output_pitch + x * out_groups * 8 + m);
            if (seen !== expected) begin
              if (errors < max_report) begin
                $display("OUTPUT ERROR %s: y %0d x %0d channel %0d expected %0d seen %0d (acc %0d)",
                         name, y, x, m, $signed(expected), $signed(seen),
                         m < out_channels ? model.acc[(y*width+x)*out_channels+m] : 0);
              end
              errors++;
            end
          end
        end
        for (longint unsigned b = width * out_groups * 8; b < output_pitch; b++) begin
          if (memory.read8(output_address + y * output_pitch + b) != 8'hEE) begin
            if (errors < max_report)
              $display("OUTPUT ERROR %s: pitch gap byte written at row %0d", name, y);
            errors++;
          end
        end
      end
      return errors;
    endfunction

    virtual function string describe();
      return $sformatf(
          "%s: %0dx%0d %0d->%0d %s q%0d G%0d rows%0d P%0d cols%0d mesh %0dx%0d passes%0d act%0d res%0d",
          name,
          height,
          width,
          in_channels,
          out_channels,
          int4 ? "int4" : "int8",
          q,
          groups,
          chain_rows,
          filters,
          pe_cols,
          mesh_rows,
          mesh_cols,
          passes,
          act_mode,
          residual_enable
      );
    endfunction

    virtual function void dump(string path);
      model.dump(path);
    endfunction
  endclass

endpackage
