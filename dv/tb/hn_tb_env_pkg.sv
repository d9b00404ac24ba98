// Top-level test environment

package hn_tb_env_pkg;
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_tb_case_pkg::*;
  import hn_mapping_model_pkg::*;

  `include "hn_tb_axil_driver.sv"

  // Open words that one cluster may share in a pixel, or produce for two pixels when pooled
  localparam int TB_OPEN_WORDS = 8;

  // Record expected in the completion queue
  typedef struct {
    hn_record_type_e kind;
    hn_fault_code_e code;
    int job;
    int ring_index;
    int descriptors;
    bit check_detail;
    longint unsigned detail;
    bit check_descriptors;
  } hn_tb_record_expect_t;


  // Legality of a descriptor, written from the validation table of the block specification. The
  // rules of FIELD_ROUTE are the mapping model's own, so the testbench holds one set of them.
  class hn_tb_legality;
    int mesh_dim = 4;
    hn_desc_flags_t flags;
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_placement_t placement[MAX_CLUSTERS];
    hn_feeder_prog_t feeder[MAX_FEEDERS];
    longint unsigned weight_address;
    longint unsigned weight_bytes;
    longint unsigned wait_address;
    longint unsigned signal_address;
    hn_xfer_t xfer[4];

    static function logic [1023:0] get(ref bit [7:0] d[], input int offset, input int count);
      logic [1023:0] value;
      value = '0;
      for (int i = 0; i < count; i++) value[8*i+:8] = d[offset+i];
      return value;
    endfunction

    function void parse(ref bit [7:0] d[]);
      flags = hn_desc_flags_t'(get(d, DESC_OFF_FLAGS, 4));
      layer = hn_layer_t'(get(d, DESC_OFF_LAYER, 64));
      mapping = hn_mapping_t'(get(d, DESC_OFF_MAPPING, 128));
      weight_address = get(d, DESC_OFF_WEIGHT_ADDR, 8);
      weight_bytes = get(d, DESC_OFF_WEIGHT_BYTES, 4);
      wait_address = get(d, DESC_OFF_SEM_WAIT_ADDR, 8);
      signal_address = get(d, DESC_OFF_SEM_SIGNAL_ADDR, 8);
      xfer[0] = hn_xfer_t'(get(d, DESC_OFF_XFER_INPUT, DESC_XFER_BYTES));
      xfer[1] = hn_xfer_t'(get(d, DESC_OFF_XFER_RESIDUAL, DESC_XFER_BYTES));
      xfer[2] = hn_xfer_t'(get(d, DESC_OFF_XFER_PARAM, DESC_XFER_BYTES));
      xfer[3] = hn_xfer_t'(get(d, DESC_OFF_XFER_STORE, DESC_XFER_BYTES));
      for (int i = 0; i < MAX_CLUSTERS; i++) begin
        placement[i] = hn_placement_t'(get(d, DESC_OFF_PLACEMENT + i * DESC_PLACEMENT_BYTES, 4));
      end
      for (int i = 0; i < MAX_FEEDERS; i++)
      feeder[i] =
          hn_feeder_prog_t'(get(d, DESC_OFF_FEEDERS + i * DESC_FEEDER_BYTES, DESC_FEEDER_BYTES));
    endfunction

    function bit region_legal(hn_region_t region);
      int k;
      k = int'(region.bank_log2);
      return int'(region.first_bank) % (1 << k) == 0 && region.row_count >= 1 &&
          int'(region.base_row) + int'(region.row_count) <= GB_ROWS;
    endfunction

    function longint region_words(hn_region_t region);
      return longint'(region.row_count) << region.bank_log2;
    endfunction

    function bit xfer_legal(hn_xfer_t x, bit is_load);
      longint unsigned last;
      longint words;
      longint runs;
      if (x.address % 8 != 0 || x.run_bytes % 8 != 0 || x.run_bytes < 8) return 1'b0;
      if (x.count1 < 1 || x.count2 < 1 || x.count3 < 1) return 1'b0;
      last = x.address + longint'(x.count3 - 1) * x.stride3 + longint'(x.count2 - 1) * x.stride2 +
          longint'(x.count1 - 1) * x.stride1 + x.run_bytes - 1;
      if (last >= (64'h1 << 40)) return 1'b0;
      if (!region_legal(x.region)) return 1'b0;
      if (is_load)
        runs = longint'(x.count3) * (x.count2 + x.pad_before2 + x.pad_after2) *
            (x.count1 + x.pad_before1 + x.pad_after1);
      else runs = longint'(x.count3) * x.count2 * x.count1;
      words = runs * (x.run_bytes / 8);
      return region_words(x.region) >= words;
    endfunction

    function bit shape_legal();
      if (!(layer.kind inside {LAYER_CONV, LAYER_DEPTHWISE})) return 1'b0;
      if (!(layer.act_mode inside {ACT_NONE, ACT_RELU, ACT_RELU6})) return 1'b0;
      if (!(layer.pool_mode inside {POOL_NONE, POOL_MAX, POOL_AVG})) return 1'b0;
      if (layer.filter_rows < 1 || layer.filter_rows > 3) return 1'b0;
      if (layer.filter_cols < 1 || layer.filter_cols > 3) return 1'b0;
      if (!(layer.stride inside {8'd1, 8'd2})) return 1'b0;
      if (layer.int4 > 1) return 1'b0;
      if (layer.kind == LAYER_DEPTHWISE && layer.out_channels != layer.in_channels) return 1'b0;
      return 1'b1;
    endfunction

    function bit regions_legal();
      longint in_groups;
      longint out_groups;
      longint out_pixels;
      in_groups = (layer.in_channels + 7) / 8;
      out_groups = (layer.out_channels + 7) / 8;
      out_pixels = layer.pool_mode != POOL_NONE ?
          longint'(layer.out_height / 2) * (layer.out_width / 2) :
          longint'(layer.out_height) * layer.out_width;
      if (!region_legal(
              layer.input_region
          ) || !region_legal(
              layer.output_region
          ) || !region_legal(
              layer.param_region
          ))
        return 1'b0;
      if (region_words(layer.input_region) < longint'(layer.in_height) * layer.in_width * in_groups)
        return 1'b0;
      if (region_words(layer.output_region) < out_pixels * out_groups) return 1'b0;
      if (region_words(layer.param_region) < 16 * out_groups) return 1'b0;
      if (layer.residual_enable != 0) begin
        if (!region_legal(layer.residual_region)) return 1'b0;
        if (region_words(
                layer.residual_region
            ) < longint'(layer.out_height) * layer.out_width * out_groups)
          return 1'b0;
      end
      return spill_region_legal();
    endfunction

    function bit spill_region_legal();
      int highest;
      bit any;
      highest = -1;
      any = 1'b0;
      for (int i = 0; i < MAX_CLUSTERS; i++) begin
        if (!mapping.cluster_enable[i]) continue;
        if (placement[i].dest == PSUM_DEST_SPILL) highest = i;
        if (placement[i].dest == PSUM_DEST_SPILL || placement[i].reload_in) any = 1'b1;
      end
      if (!any) return 1'b1;
      if (longint'(mapping.spill_words) != pairs_per_pass()) return 1'b0;
      if (highest < 0) return 1'b1;
      return region_legal(
          layer.spill_region
      ) && region_words(
          layer.spill_region
      ) >= longint'(highest + 1) * mapping.spill_words;
    endfunction

    // Channel passes, output passes, psums per fmap and chain-end PEs of the mapping
    function int channel_passes();
      return mapping.channel_passes == 0 ? 1 : int'(mapping.channel_passes);
    endfunction

    function int output_passes();
      return int'(mapping.passes) / channel_passes();
    endfunction

    function int psums_per_fmap();
      if (layer.kind == LAYER_DEPTHWISE)
        return int'(mapping.channels_per_flit) * (1 << (mapping.group_log2 % 16));
      return int'(mapping.filters);
    endfunction

    function int chain_end_pes();
      int count;
      count = 0;
      for (int pr = 0; pr < PE_DIM; pr++) begin
        for (int pc = 0; pc < PE_DIM; pc++) begin
          if (mapping.pe_row_enable[pr] && mapping.pe_col_enable[pc] && mapping.chain_end_rows[pr])
            count++;
        end
      end
      return count;
    endfunction

    function longint pairs_per_pass();
      return longint'(mapping.outputs_per_pass) * chain_end_pes() * mapping.fmaps *
          ((psums_per_fmap() + 1) / 2);
    endfunction

    function bit sends_to_post(int cluster);
      return mapping.cluster_enable[cluster] &&
          placement[cluster].dest inside {PSUM_DEST_POST, PSUM_DEST_SPILL};
    endfunction

    function int q_value();
      return int'(mapping.channels_per_flit);
    endfunction

    function bit scratchpad_legal();
      longint q;
      longint n;
      longint groups;
      longint taps;
      longint padded;
      longint weight_bytes_per_pass;
      longint psums;
      q = mapping.channels_per_flit;
      n = mapping.fmaps;
      taps = layer.filter_cols;
      if (!(q inside {4, 8}) || !(n inside {1, 2, 4}) || mapping.group_log2 > 4) return 1'b0;
      groups = longint'(1) << mapping.group_log2;
      if (layer.int4 == 1) padded = (longint'(mapping.filters) + 3) / 4 * 4;
      else padded = (longint'(mapping.filters) + 1) / 2 * 2;
      if (n * q * groups * taps > PE_ACT_BYTES) return 1'b0;
      if (layer.kind == LAYER_DEPTHWISE) begin
        weight_bytes_per_pass = groups * taps * q;
        psums = q * groups;
      end else begin
        weight_bytes_per_pass = groups * taps * q * padded;
        psums = mapping.filters;
      end
      if (layer.int4 == 1) weight_bytes_per_pass = (weight_bytes_per_pass + 1) / 2;
      return weight_bytes_per_pass <= PE_WEIGHT_BYTES && n * psums <= PE_PSUM_ENTRIES;
    endfunction

    // Channels of one output pass at the chain ends of a cluster
    function void cluster_channels(int cluster, int output_pass, ref bit seen[int]);
      seen.delete();
      for (int pr = 0; pr < PE_DIM; pr++) begin
        if (!mapping.pe_row_enable[pr] || !mapping.chain_end_rows[pr]) continue;
        for (int pc = 0; pc < PE_DIM; pc++) begin
          int base;
          if (!mapping.pe_col_enable[pc]) continue;
          base = int'(formula_eval(mapping.out_ch, 8'(placement[cluster].lrow + pr),
                                   8'(placement[cluster].lcol + pc)));
          base = (base + output_pass * int'(mapping.out_ch_pass_step)) % 65536;
          for (int m = 0; m < psums_per_fmap(); m++) seen[(base+m)%65536] = 1'b1;
        end
      end
    endfunction

    function void block_and_group(output bit block_ok, output bit group_ok);
      bit seen[int];
      block_ok = 1'b1;
      group_ok = 1'b1;
      for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
        if (!sends_to_post(cluster)) continue;
        for (int ko = 0; ko < output_passes() && ko < 64; ko++) begin
          int block;
          block = -1;
          cluster_channels(cluster, ko, seen);
          foreach (seen[channel]) begin
            if (block < 0) block = channel / 16;
            if (channel / 16 != block) block_ok = 1'b0;
            for (int j = channel / 8 * 8; j < channel / 8 * 8 + 8; j++) begin
              if (j < int'(layer.out_channels) && !seen.exists(j)) group_ok = 1'b0;
            end
          end
          if (layer.pool_mode == POOL_NONE && shared_words(cluster, ko) > TB_OPEN_WORDS)
            group_ok = 1'b0;
        end
      end
    endfunction

    // Output words of pixel 0 of a pass that two or more chain-end PEs or fmaps of a cluster
    // share. Every producer moves by the same column from one pixel to the next, so pixel 0
    // stands for every pixel.
    function int shared_words(int cluster, int ko);
      int producer[longint];
      int shared;
      shared = 0;
      for (int pr = 0; pr < PE_DIM; pr++) begin
        if (!mapping.pe_row_enable[pr] || !mapping.chain_end_rows[pr]) continue;
        for (int pc = 0; pc < PE_DIM; pc++) begin
          if (!mapping.pe_col_enable[pc]) continue;
          for (int f = 0; f < int'(mapping.fmaps); f++) begin
            for (int m = 0; m < psums_per_fmap(); m++) begin
              longint row;
              longint col;
              longint channel;
              longint word;
              int source;
              pe_output(cluster, pr, pc, ko, 0, f, m, row, col, channel);
              if (channel >= layer.out_channels) continue;
              word   = ((row % 65536) * 65536 + col % 65536) * 65536 + channel / 8;
              source = (pr * PE_DIM + pc) * 8 + f;
              if (!producer.exists(word)) producer[word] = source;
              else if (producer[word] >= 0 && producer[word] != source) begin
                producer[word] = -1;
                shared++;
              end
            end
          end
        end
      end
      return shared;
    endfunction

    // Output coordinates of one chain-end PE in output pass ko, summed without wrap
    function void pe_output(int cluster, int pr, int pc, int ko, int x, int f, int m,
                            output longint row, output longint col, output longint channel);
      logic [7:0] lr;
      logic [7:0] lc;
      lr = 8'(placement[cluster].lrow + pr);
      lc = 8'(placement[cluster].lcol + pc);
      row = longint'(formula_eval(mapping.out_row, lr, lc)) +
          longint'(ko) * mapping.out_row_pass_step + longint'(f) * mapping.fmap_out_row_step;
      col = longint'(formula_eval(mapping.out_col, lr, lc)) +
          longint'(ko) * mapping.out_col_pass_step + x;
      channel = (longint'(formula_eval(mapping.out_ch, lr, lc)) +
                 longint'(ko) * mapping.out_ch_pass_step + m) % 65536;
    endfunction

    function bit kept(longint row, longint col, longint channel);
      return row < 2 * (longint'(layer.out_height) / 2) && col < 2 * (longint'(layer.out_width) / 2) &&
          channel < longint'(layer.out_channels);
    endfunction

    // Pool window and gather rules of a pooled layer
    function void pool_rules(output bit window_ok, output bit gather_ok);
      int outputs;
      window_ok = 1'b1;
      gather_ok = 1'b1;
      if (layer.pool_mode == POOL_NONE) return;
      outputs = int'(mapping.outputs_per_pass);
      if (output_passes() > 1 && (mapping.out_row_pass_step % 2 != 0 ||
                                  mapping.out_col_pass_step % 2 != 0))
        window_ok = 1'b0;
      for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
        if (!sends_to_post(cluster)) continue;
        for (int ko = 0; ko < output_passes() && ko < 64; ko++) begin
          bit produced[longint];
          bit words[longint];
          longint row;
          longint col;
          longint channel;

          // Collect the values of the pass and check the tile and column rules
          for (int pr = 0; pr < PE_DIM; pr++) begin
            if (!mapping.pe_row_enable[pr] || !mapping.chain_end_rows[pr]) continue;
            for (int pc = 0; pc < PE_DIM; pc++) begin
              if (!mapping.pe_col_enable[pc]) continue;
              pe_output(cluster, pr, pc, ko, 0, 0, 0, row, col, channel);
              if (col % 2 != 0) window_ok = 1'b0;
              if (outputs % 2 == 1) begin
                pe_output(cluster, pr, pc, ko, outputs - 1, 0, 0, row, col, channel);
                if (layer.out_width % 2 == 0 || col != longint'(layer.out_width) - 1)
                  window_ok = 1'b0;
              end
              for (int x = 0; x < outputs; x++) begin
                for (int f = 0; f < int'(mapping.fmaps); f++) begin
                  for (int m = 0; m < psums_per_fmap(); m++) begin
                    pe_output(cluster, pr, pc, ko, x, f, m, row, col, channel);
                    if (row < 0 || row >= layer.out_height || col < 0 || col >= layer.out_width)
                    begin
                      window_ok = 1'b0;
                      return;
                    end
                    produced[((longint'(x)*65536+row)*65536+col)*65536+channel] = 1'b1;
                  end
                end
              end
            end
          end

          // Check the partner row of every kept value and count pooled words per pixel pair
          for (int j = 0; j < (outputs + 1) / 2; j++) begin
            words.delete();
            foreach (produced[key]) begin
              longint x;
              x = key >> 48;
              row = (key >> 32) & 16'hFFFF;
              col = (key >> 16) & 16'hFFFF;
              channel = key & 16'hFFFF;
              if (x / 2 != j || !kept(row, col, channel)) continue;
              if (!produced.exists(((x * 65536 + (row ^ 1)) * 65536 + col) * 65536 + channel))
                window_ok = 1'b0;
              words[((row/2)*65536+col/2)*65536+channel/8] = 1'b1;
            end
            if (words.size() > TB_OPEN_WORDS) gather_ok = 1'b0;
          end
        end
      end
    endfunction

    // Feeder bound of the validation table. Each term of the word index is taken at one end of
    // its range, so passes that read different tile windows can be refused even when every read
    // lies inside the region, as validation does.
    function bit feeder_bound_legal(hn_feeder_prog_t p, longint words);
      longint last_pass;
      longint x_first;
      longint x_last;
      longint y_first;
      longint y_last;
      longint origin;
      longint pass_step;
      longint ends[4][2];
      longint low;
      longint high;
      last_pass = longint'(p.count3) - 1;

      // Find the columns and rows read
      x_first = longint'($signed(p.x_start)) + min_of(0, last_pass * $signed(p.x_pass_step));
      x_first = max_of(0, x_first);
      x_last = longint'($signed(p.x_start)) + longint'(p.count1) - 1 +
          max_of(0, last_pass * $signed(p.x_pass_step));
      x_last = min_of(longint'(layer.in_width) - 1, x_last);
      y_first = longint'($signed(p.y_start)) + min_of(0, last_pass * $signed(p.y_pass_step));
      y_first = max_of(0, y_first);
      y_last = longint'($signed(p.y_start)) + longint'(p.count2) - 1 +
          max_of(0, last_pass * $signed(p.y_pass_step));
      y_last = min_of(longint'(layer.in_height) - 1, y_last);
      if (x_first > x_last || y_first > y_last) return 1'b1;

      // Bound the word index term by term
      origin = longint'($signed(p.base)) - longint'($signed(p.x_start)) * $signed(p.stride1) -
          longint'($signed(p.y_start)) * $signed(p.stride2);
      pass_step = longint'($signed(p.stride3)) - longint'($signed(p.x_pass_step)) *
          $signed(p.stride1) - longint'($signed(p.y_pass_step)) * $signed(p.stride2);
      ends[0] = '{0, (longint'(p.count0) - 1) * $signed(p.stride0)};
      ends[1] = '{x_first * $signed(p.stride1), x_last * $signed(p.stride1)};
      ends[2] = '{y_first * $signed(p.stride2), y_last * $signed(p.stride2)};
      ends[3] = '{0, last_pass * pass_step};
      low = origin;
      high = origin;
      foreach (ends[term]) begin
        low += min_of(ends[term][0], ends[term][1]);
        high += max_of(ends[term][0], ends[term][1]);
      end
      return high - low < 65536 && (low & 64'hFFFF) + high - low < words;
    endfunction

    static function longint min_of(longint left, longint right);
      return left < right ? left : right;
    endfunction

    static function longint max_of(longint left, longint right);
      return left > right ? left : right;
    endfunction

    function bit feeders_legal();
      longint words;
      words = region_words(layer.input_region);
      for (int f = 0; f < MAX_FEEDERS; f++) begin
        hn_feeder_prog_t p;
        p = feeder[f];
        if (!p.enable) continue;
        if ((f % MAX_MESH_DIM) >= mesh_dim) return 1'b0;
        if (p.count0 == 0 || p.count1 == 0 || p.count2 == 0 || p.count3 == 0) return 1'b0;
        if (!feeder_bound_legal(p, words)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Feeder order against the PE look-ahead, in the sufficient form that validation enforces
    function int look_ahead_limit(bit repeating);
      int fmaps;
      int channels;
      int groups;
      int filters;
      int padded;
      int stride;
      int positions;
      fmaps = int'(mapping.fmaps);
      channels = int'(mapping.channels_per_flit);
      groups = 1 << int'(mapping.group_log2);
      filters = (layer.kind == LAYER_DEPTHWISE) ? channels * groups : int'(mapping.filters);
      padded = (layer.int4 != 0) ? (filters + 3) / 4 * 4 : (filters + 1) / 2 * 2;
      stride = int'(layer.stride);
      positions = ((fmaps * padded <= 8) ? 2 * stride : stride) + 16 / (fmaps * channels * groups);
      if (repeating) positions -= int'(layer.filter_cols);
      return (positions < 0) ? 0 : positions * fmaps * groups;
    endfunction

    function bit program_order_legal(hn_feeder_prog_t p);
      int counts[4];
      int tag_loop[2];
      int width[2];
      int base[2];
      bit tag_all[2];
      bit [3:0] tag_select[2];
      int outer;
      int flits;
      bit repeating;
      counts = '{int'(p.count0), int'(p.count1), int'(p.count2), int'(p.count3)};
      tag_all = '{p.row_all, p.col_all};
      tag_select = '{p.tag_row_select[3:0], p.tag_col_select[3:0]};
      width[0] = (mapping.act_row_match_shift > 8) ? 8 : int'(mapping.act_row_match_shift);
      width[1] = (mapping.act_col_match_shift > 8) ? 8 : int'(mapping.act_col_match_shift);
      base = '{int'(p.tag_row_base), int'(p.tag_col_base)};

      // One loop at most drives each tag field; the pass loop selects no PE inside a pass
      outer = -1;
      for (int field = 0; field < 2; field++) begin
        tag_loop[field] = -1;
        if (tag_all[field]) continue;
        for (int loop = 0; loop < 4; loop++) begin
          if (!tag_select[field][loop] || counts[loop] <= 1) continue;
          if (tag_loop[field] >= 0) return 1'b0;
          tag_loop[field] = loop;
        end
        if (tag_loop[field] == 3) tag_loop[field] = -1;
        if (tag_loop[field] > outer) outer = tag_loop[field];
        if (tag_loop[field] >= 0 && counts[tag_loop[field]] > 256) return 1'b0;
      end
      if (outer < 0) return 1'b1;

      // Flits of one PE per iteration of the loops outside the outermost selecting loop
      repeating = 1'b0;
      for (int loop = outer + 1; loop < 3; loop++) if (counts[loop] > 1) repeating = 1'b1;
      flits = 1;
      for (int loop = 0; loop <= outer; loop++) begin
        int shift;
        shift = -1;
        for (int field = 0; field < 2; field++) begin
          if (tag_loop[field] == loop && (shift < 0 || width[field] < shift)) shift = width[field];
        end
        flits *= (shift < 0 || counts[loop] < (1 << shift)) ? counts[loop] : (1 << shift);
      end
      if (flits > look_ahead_limit(repeating)) return 1'b0;
      if (!repeating) return 1'b1;

      // A repeated selection must give every PE whole match windows
      if (tag_loop[0] >= 0 && tag_loop[0] == tag_loop[1] && width[0] > 0 && width[1] > 0)
        return 1'b0;
      for (int field = 0; field < 2; field++) begin
        int loop;
        int window;
        loop = tag_loop[field];
        if (loop < 0 || width[field] == 0) continue;
        window = 1 << width[field];
        if (base[field] % window == 0 && counts[loop] % window == 0) continue;
        if (base[field] / window == (base[field] + counts[loop] - 1) / window) continue;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit order_legal();
      for (int f = 0; f < MAX_FEEDERS; f++) begin
        if (feeder[f].enable && !program_order_legal(feeder[f])) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit unsupported();
      for (int r = 0; r < MAX_MESH_DIM; r++) begin
        for (int c = 0; c < MAX_MESH_DIM; c++) begin
          if ((r >= mesh_dim || c >= mesh_dim) && mapping.cluster_enable[r*4+c]) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Set of field identifiers whose rule the descriptor breaks; bit n stands for field n
    function bit [31:0] broken(ref bit [7:0] d[]);
      hn_mapping_model routes;
      bit [31:0] fields;
      bit block_ok;
      bit group_ok;
      bit window_ok;
      bit gather_ok;
      parse(d);
      routes = new();
      fields = '0;
      if (flags.magic != DESC_MAGIC) fields[FIELD_MAGIC] = 1'b1;
      if (flags.weights && (weight_address % 16 != 0 || weight_bytes == 0 ||
                            weight_bytes % 16 != 0 || weight_address + weight_bytes > (64'h1 << 40)))
        fields[FIELD_WEIGHT_STREAM] = 1'b1;
      if ((flags.sem_wait && (wait_address % 4 != 0 || wait_address + 4 > (64'h1 << 40))) ||
          (flags.sem_signal && (signal_address % 4 != 0 || signal_address + 4 > (64'h1 << 40))))
        fields[FIELD_SEMAPHORE] = 1'b1;
      if (flags.load_input && !xfer_legal(xfer[0], 1'b1)) fields[FIELD_XFER_INPUT] = 1'b1;
      if (flags.load_residual && !xfer_legal(xfer[1], 1'b1)) fields[FIELD_XFER_RESIDUAL] = 1'b1;
      if (flags.load_param && !xfer_legal(xfer[2], 1'b1)) fields[FIELD_XFER_PARAM] = 1'b1;
      if (flags.store && !xfer_legal(xfer[3], 1'b0)) fields[FIELD_XFER_STORE] = 1'b1;
      if (flags.compute) begin
        if (!shape_legal()) fields[FIELD_LAYER_SHAPE] = 1'b1;
        if (!regions_legal()) fields[FIELD_REGION] = 1'b1;
        if (!scratchpad_legal()) fields[FIELD_SCRATCHPAD] = 1'b1;
        fields |= routes.route_rules(d, mesh_dim);
        block_and_group(block_ok, group_ok);
        if (!block_ok) fields[FIELD_CHANNEL_BLOCK] = 1'b1;
        if (!group_ok) fields[FIELD_OUTPUT_GROUP] = 1'b1;
        pool_rules(window_ok, gather_ok);
        if (!window_ok) fields[FIELD_POOL_WINDOW] = 1'b1;
        if (!feeders_legal()) fields[FIELD_FEEDER] = 1'b1;
        if (unsupported()) fields[FIELD_UNSUPPORTED] = 1'b1;
        if (!gather_ok) fields[FIELD_GATHER] = 1'b1;
        if (!order_legal()) fields[FIELD_LOOK_AHEAD] = 1'b1;
      end
      return fields;
    endfunction
  endclass

  class hn_tb_env;
    hn_tb_axil_driver axil;
    hn_tb_memory memory;
    hn_tb_axi_knobs knobs;
    hn_tb_flit_board flits;
    hn_tb_write_order order;
    hn_tb_rng rng;
    longint unsigned seed;
    int mesh_dim;
    string dump_dir;
    bit dump_enable = 1'b1;

    // Ring and completion queue seen by software
    longint unsigned ring_base;
    int ring_size;
    int ring_tail;
    longint unsigned cq_base;
    int cq_size;
    int cq_head;
    int next_job;
    longint unsigned arena;
    longint last_timestamp;

    // Results
    int passed;
    int failed;
    int dumps;

    // Counter registers and testbench counts at the last mark
    bit counters_marked;
    longint counter_base[4];
    longint lanes_base;
    longint stall_base;
    longint access_base;
    longint outside_base;
    longint unfreeze_edge;

    // Stimulus, fault and reset coverage
    int cover_int4;
    int cover_q;
    int cover_stress;
    int cover_fault;
    int cover_field;
    int cover_reset;
    bit job_open;
    longint lanes_at_doorbell;

    covergroup cg_layer;
      coverpoint cover_int4 {bins int8 = {0}; bins int4 = {1};}
      coverpoint cover_q {bins four = {4}; bins eight = {8};}
      coverpoint cover_stress {bins quiet = {0}; bins backpressure = {1}; bins long_latency = {2};}
    endgroup

    // Fault class of every fault record that matched its expected fields
    covergroup cg_fault;
      coverpoint cover_fault {
        bins read_slverr = {FAULT_READ_SLVERR};
        bins read_decerr = {FAULT_READ_DECERR};
        bins write_slverr = {FAULT_WRITE_SLVERR};
        bins write_decerr = {FAULT_WRITE_DECERR};
        bins illegal = {FAULT_ILLEGAL_DESC};
        bins abort = {FAULT_ABORT};
      }
    endgroup

    // Field identifier of an illegal descriptor's record. FIELD_RUN_LIMIT has no bin, because no
    // descriptor that passes the scratchpad rule can break it, so validation never reports it.
    covergroup cg_field;
      coverpoint cover_field {
        bins magic = {FIELD_MAGIC};
        bins weight_stream = {FIELD_WEIGHT_STREAM};
        bins semaphore = {FIELD_SEMAPHORE};
        bins xfer_input = {FIELD_XFER_INPUT};
        bins xfer_residual = {FIELD_XFER_RESIDUAL};
        bins xfer_param = {FIELD_XFER_PARAM};
        bins xfer_store = {FIELD_XFER_STORE};
        bins layer_shape = {FIELD_LAYER_SHAPE};
        bins region = {FIELD_REGION};
        bins scratchpad = {FIELD_SCRATCHPAD};
        bins route = {FIELD_ROUTE};
        bins channel_block = {FIELD_CHANNEL_BLOCK};
        bins output_group = {FIELD_OUTPUT_GROUP};
        bins pool_window = {FIELD_POOL_WINDOW};
        bins feeder = {FIELD_FEEDER};
        bins unsupported = {FIELD_UNSUPPORTED};
        bins gather = {FIELD_GATHER};
        bins look_ahead = {FIELD_LOOK_AHEAD};
      }
    endgroup

    // Reset with no job open, and reset after a job's products have started
    covergroup cg_reset;
      coverpoint cover_reset {bins idle = {0}; bins mid_layer = {1};}
    endgroup

    function new(virtual hn_tb_axil_if vif, longint unsigned seed, int dim);
      axil = new(vif);
      memory = new();
      knobs = new();
      flits = new();
      flits.mesh_dim = dim;
      order = new();
      rng = new(seed);
      this.seed = seed;
      mesh_dim = dim;
      hn_tb_globals::memory = memory;
      hn_tb_globals::knobs = knobs;
      hn_tb_globals::flits = flits;
      hn_tb_globals::write_order = order;
      arena = 64'h00_4000_0000 + (longint'(rng.range(0, 255)) << 24);
      dump_dir = "build/verifier/acc";
      cg_layer = new();
      cg_fault = new();
      cg_field = new();
      cg_reset = new();
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
        $display("PASS: %s", what);
      end else begin
        failed++;
        $display("FAIL: %s", what);
      end
    endfunction

    function void sample_case(hn_tb_conv_case layer_case, int stress);
      cover_int4 = layer_case.int4;
      cover_q = layer_case.q;
      cover_stress = stress;
      cg_layer.sample();
    endfunction

    function void sample_fault(int code);
      cover_fault = code;
      cg_fault.sample();
    endfunction

    function void sample_field(int field);
      cover_field = field;
      cg_field.sample();
    endfunction

    // Called as reset is asserted. A job is in mid-layer once its lanes have started and its
    // interrupt has not been seen.
    function void sample_reset();
      cover_reset = job_open && flits.mac_lanes_total != lanes_at_doorbell;
      cg_reset.sample();
      job_open = 1'b0;
    endfunction

    // Ring and completion queue setup after every reset
    task configure(int ring_entries, int cq_entries);
      ring_size = ring_entries;
      cq_size = cq_entries;
      ring_base = 64'h00_2000_0000 + (longint'(rng.range(0, 1023)) << 10);
      cq_base = 64'h00_3000_0000 + (longint'(rng.range(0, 4095)) << 5);
      ring_tail = 0;
      cq_head = 0;
      next_job = 0;
      last_timestamp = 0;
      memory.poison(cq_base, cq_size * RECORD_BYTES, 8'h00);
      knobs.window_low.delete();
      knobs.window_high.delete();
      knobs.check_windows = 1'b1;
      knobs.add_window(cq_base, cq_base + cq_size * RECORD_BYTES);
      axil.write_ok(REG_RING_BASE_LO, ring_base[31:0]);
      axil.write_ok(REG_RING_BASE_HI, ring_base[63:32]);
      axil.write_ok(REG_RING_SIZE, 32'(ring_size));
      axil.write_ok(REG_CQ_BASE_LO, cq_base[31:0]);
      axil.write_ok(REG_CQ_BASE_HI, cq_base[63:32]);
      axil.write_ok(REG_CQ_SIZE, 32'(cq_size));
      axil.write_ok(REG_CQ_HEAD, 32'd0);
      axil.write_ok(REG_IRQ_ENABLE, 32'hF);
      axil.write_ok(REG_CTRL, 32'd1);
    endtask

    // Place a layer case in memory and in the buffer, and append its descriptor
    function void prepare(hn_tb_conv_case layer_case, int first_row, bit wide);
      prepare_place(layer_case, first_row, wide);
      prepare_finish(layer_case);
    endfunction

    // Weights, buffer regions and memory addresses, before anything is written
    function void prepare_place(hn_tb_conv_case layer_case, int first_row, bit wide);
      layer_case.build_weights(rng);
      layer_case.place_regions(rng, first_row, wide);
      layer_case.place_memory(rng, arena);
    endfunction

    // Memory contents, descriptor and output window of a placed case
    function void prepare_finish(hn_tb_conv_case layer_case);
      bit [7:0] descriptor[];
      layer_case.write_memory(memory);
      layer_case.build_descriptor(descriptor);
      check_mapping(layer_case, descriptor);
      put_descriptor(descriptor);
      knobs.add_window(layer_case.output_address,
                       layer_case.output_address + layer_case.height * layer_case.output_pitch);
      if (dump_enable) begin
        layer_case.dump($sformatf("%s/%s.txt", dump_dir, layer_case.name));
        dumps++;
      end
    endfunction

    // Run the descriptor through the mapping interpreter before the design sees it
    function void check_mapping(hn_tb_conv_case layer_case, ref bit [7:0] descriptor[]);
      hn_mapping_model interpreter;
      int errors;
      interpreter = new();
      interpreter.run(descriptor, layer_case.input_words, layer_case.weight_stream, mesh_dim);
      errors = interpreter.compare(layer_case.model.acc, layer_case.height, layer_case.width,
                                   layer_case.out_channels);
      check(errors == 0, $sformatf(
            "%s: mapping interpreter agrees with the model (%0d errors)", layer_case.name, errors));
    endfunction

    function void put_descriptor(ref bit [7:0] descriptor[]);
      longint unsigned address;
      address = ring_base + longint'(ring_tail % ring_size) * DESC_BYTES;
      memory.write_array(address, descriptor);
      ring_tail = (ring_tail + 1) % 65536;
    endfunction

    task doorbell();
      job_open = 1'b1;
      lanes_at_doorbell = flits.mac_lanes_total;
      axil.write_ok(REG_DOORBELL, 32'(ring_tail));
    endtask

    // Wait for the interrupt line, or give up after a number of cycles
    task wait_irq(int limit, output bit seen);
      seen = 1'b0;
      for (int i = 0; i < limit; i++) begin
        @(negedge axil.vif.clk);
        if (axil.vif.irq) begin
          seen = 1'b1;
          job_open = 1'b0;
          break;
        end
      end
      if (!seen) report_state($sformatf("no interrupt after %0d cycles", limit));
    endtask

    // Print what software can see when a job does not finish
    task report_state(string what);
      bit [31:0] value[8];
      bit [AXIL_ADDR_W-1:0] address[8];
      address = '{
          REG_STATUS,
          REG_RING_HEAD,
          REG_RING_TAIL,
          REG_CQ_TAIL,
          REG_IRQ_STATUS,
          REG_POWER_STATUS,
          REG_MAC_ACTIVE_LO,
          REG_GB_ACCESS_LO
      };
      foreach (address[i]) axil.read_ok(address[i], value[i]);
      $display(
          "%s: STATUS %h RING_HEAD %0d RING_TAIL %0d CQ_TAIL %0d IRQ_STATUS %h POWER_STATUS %h",
          what, value[0], value[1], value[2], value[3], value[4], value[5]);
      $display("%s: MAC_ACTIVE %0d GB_ACCESS %0d, lanes at the PEs %0d, flits pending %0d", what,
               value[6], value[7], flits.mac_lanes_total, flits.pending());
      $display("%s: AXI read bursts %0d beats %0d, write bursts %0d beats %0d", what,
               knobs.read_bursts, knobs.read_beats, knobs.write_bursts, knobs.write_beats);
      hn_tb_globals::report_probes();
    endtask

    // Wait until the producer index reaches a count of records
    task wait_records(int count, int limit, output bit reached);
      bit [31:0] tail;
      int waited;
      reached = 1'b0;
      waited  = 0;
      while (waited < limit) begin
        axil.read_ok(REG_CQ_TAIL, tail);
        if (int'(tail[15:0] - 16'(cq_head)) >= count) begin
          reached = 1'b1;
          break;
        end
        repeat (50) @(posedge axil.vif.clk);
        waited += 60;
      end
    endtask

    function hn_record_t record_at(int index);
      hn_record_t record;
      logic [255:0] bits;
      longint unsigned address;
      address = cq_base + longint'(index % cq_size) * RECORD_BYTES;
      for (int i = 0; i < RECORD_BYTES; i++) bits[8*i+:8] = memory.read8(address + i);
      record = hn_record_t'(bits);
      return record;
    endfunction

    // Consume records and compare them with the expected ones, in order
    task check_records(hn_tb_record_expect_t expected[$], string what);
      bit [31:0] tail;
      int available;
      axil.read_ok(REG_CQ_TAIL, tail);
      available = int'(tail[15:0] - 16'(cq_head));
      check(available == expected.size(), $sformatf(
            "%s: %0d records written, %0d expected", what, available, expected.size()));
      for (int i = 0; i < expected.size() && i < available; i++) begin
        hn_record_t record;
        bit good;
        record = record_at(cq_head + i);
        good = record.kind == expected[i].kind && record.code == expected[i].code
            && int'(record.job) == (expected[i].job % 65536) && int'(record.ring_index) == expected[i].ring_index;
        if (expected[i].kind == RECORD_COMPLETION || expected[i].check_descriptors)
          good &= int'(record.descriptors) == expected[i].descriptors;
        if (expected[i].check_detail)
          good &= {record.detail_hi, record.detail} == 64'(expected[i].detail);
        good &= record.reserved_ring == 0 && record.reserved == 0;
        if (good && record.kind == RECORD_FAULT) begin
          sample_fault(int'(record.code));
          if (record.code == FAULT_ILLEGAL_DESC && expected[i].check_detail)
            sample_field(int'(record.detail));
        end
        check(good, $sformatf(
              "%s: record %0d kind %0d code %0d job %0d ring %0d descriptors %0d detail %h:%h (expected kind %0d code %0d job %0d ring %0d descriptors %0d detail %h)",
              what,
              i,
              record.kind,
              record.code,
              record.job,
              record.ring_index,
              record.descriptors,
              record.detail_hi,
              record.detail,
              expected[i].kind,
              expected[i].code,
              expected[i].job,
              expected[i].ring_index,
              expected[i].descriptors,
              expected[i].detail
              ));
        if (longint'(record.timestamp) < last_timestamp || record.timestamp == 0) begin
          check(1'b0, $sformatf(
                "%s: record %0d timestamp %0d after %0d", what, i, record.timestamp, last_timestamp
                ));
        end
        last_timestamp = longint'(record.timestamp);
      end
      cq_head = (cq_head + available) % 65536;
      axil.write_ok(REG_CQ_HEAD, 32'(cq_head));
    endtask

    // Clear interrupt causes and check the line falls
    task clear_irq(bit [31:0] expected_causes, string what);
      bit [31:0] status;
      axil.read_ok(REG_IRQ_STATUS, status);
      check((status & expected_causes) == expected_causes, $sformatf(
            "%s: IRQ_STATUS %h holds %h", what, status, expected_causes));
      axil.write_ok(REG_IRQ_STATUS, status);
      axil.read_ok(REG_IRQ_STATUS, status);
      repeat (2) @(posedge axil.vif.clk);
      check(status == 0 && axil.vif.irq == 1'b0, $sformatf(
            "%s: IRQ_STATUS %h after clear, irq %0d", what, status, axil.vif.irq));
    endtask

    // Idle status with nothing queued and the head at the tail
    task check_idle(string what);
      bit [31:0] status;
      bit [31:0] head;
      axil.read_ok(REG_STATUS, status);
      axil.read_ok(REG_RING_HEAD, head);
      check(
          status[STATUS_IDLE_BIT] && status[STATUS_JOBS_LSB+:STATUS_JOBS_W] == 0 && head[15:0] == 16'(ring_tail),
          $sformatf("%s: STATUS %h RING_HEAD %0d tail %0d", what, status, head[15:0], ring_tail));
    endtask

    function void check_output(hn_tb_conv_case layer_case);
      int errors;
      errors = layer_case.check_output(memory, 10);
      check(errors == 0, $sformatf("%s: output bit-exact (%0d byte errors)", layer_case.name, errors
            ));
    endfunction

    function void check_flits(string what);
      int pending;
      pending = flits.pending();
      if (pending != 0) flits.report_pending();
      check(flits.errors == 0 && pending == 0, $sformatf(
            "%s: flit scoreboard %0d errors, %0d flits never taken", what, flits.errors, pending));
      flits.errors   = 0;
      flits.reported = 0;
      flits.clear();
    endfunction

    function void check_bus(string what);
      check(knobs.protocol_errors == 0 && knobs.stray_writes == 0, $sformatf(
            "%s: AXI protocol errors %0d, stray writes %0d",
            what,
            knobs.protocol_errors,
            knobs.stray_writes
            ));
      knobs.protocol_errors = 0;
      knobs.stray_writes = 0;
    endfunction

    function hn_tb_record_expect_t completion(int job, int ring_index, int descriptors);
      hn_tb_record_expect_t record;
      record.kind = RECORD_COMPLETION;
      record.code = FAULT_NONE;
      record.job = job;
      record.ring_index = ring_index;
      record.descriptors = descriptors;
      record.check_detail = 1'b0;
      record.detail = 0;
      record.check_descriptors = 1'b1;
      return record;
    endfunction

    function hn_tb_record_expect_t fault(int job, int ring_index, hn_fault_code_e code,
                                         bit check_detail, longint unsigned detail);
      hn_tb_record_expect_t record;
      record.kind = RECORD_FAULT;
      record.code = code;
      record.job = job;
      record.ring_index = ring_index;
      record.descriptors = 0;
      record.check_detail = check_detail;
      record.detail = detail;
      record.check_descriptors = 1'b0;
      return record;
    endfunction

    // Fault record with every field given
    function hn_tb_record_expect_t fault_exact(int job, int ring_index, hn_fault_code_e code,
                                               longint unsigned detail, int descriptors);
      hn_tb_record_expect_t record;
      record = fault(job, ring_index, code, 1'b1, detail);
      record.descriptors = descriptors;
      record.check_descriptors = 1'b1;
      return record;
    endfunction

    task read_counter(bit [AXIL_ADDR_W-1:0] low_address, output longint value);
      bit [31:0] low;
      bit [31:0] high;
      axil.read_ok(low_address, low);
      axil.read_ok(low_address + 4, high);
      value = longint'({high, low});
    endtask

    task read_counters(output longint value[4]);
      read_counter(REG_CYCLES_LO, value[0]);
      read_counter(REG_MAC_ACTIVE_LO, value[1]);
      read_counter(REG_STALL_LO, value[2]);
      read_counter(REG_GB_ACCESS_LO, value[3]);
    endtask

    // Freeze the counters while idle, take both baselines and let them run again
    task mark_counters();
      axil.write_ok(REG_COUNTER_CTRL, 32'h1 << COUNTER_FREEZE_BIT);
      read_counters(counter_base);
      lanes_base   = flits.mac_lanes_total;
      stall_base   = hn_tb_globals::stall_cycles;
      access_base  = hn_tb_globals::gb_accesses;
      outside_base = hn_tb_globals::lanes_outside_layer;
      axil.write_ok(REG_COUNTER_CTRL, 32'h0);
      unfreeze_edge   = axil.write_response_edge;
      counters_marked = 1'b1;
    endtask

    // Compare the counters with the testbench counts since the mark; the block must be idle.
    // Both freeze writes take effect at the same distance from their responses, so the
    // cycles counted equal the distance between the two responses.
    task check_counters(string what);
      longint value[4];
      longint expected[4];
      longint freeze_edge;
      string names[4];
      if (!counters_marked) return;
      names = '{"CYCLES", "MAC_ACTIVE", "STALL", "GB_ACCESS"};
      axil.write_ok(REG_COUNTER_CTRL, 32'h1 << COUNTER_FREEZE_BIT);
      freeze_edge = axil.write_response_edge;
      read_counters(value);
      expected[0] = freeze_edge - unfreeze_edge;
      expected[1] = flits.mac_lanes_total - lanes_base;
      expected[2] = hn_tb_globals::stall_cycles - stall_base;
      expected[3] = hn_tb_globals::gb_accesses - access_base;
      foreach (value[i]) begin
        check(value[i] - counter_base[i] == expected[i], $sformatf(
              "%s: %s counted %0d, testbench count %0d",
              what,
              names[i],
              value[i] - counter_base[i],
              expected[i]
              ));
      end
      check(hn_tb_globals::lanes_outside_layer == outside_base, $sformatf(
            "%s: %0d cycles with an active lane outside a feed or drain phase",
            what,
            hn_tb_globals::lanes_outside_layer - outside_base
            ));
      axil.write_ok(REG_COUNTER_CTRL, 32'h0);
      counters_marked = 1'b0;
    endtask

    // Poll STATUS until the buffer clear after reset has finished
    task wait_gb_clear(int limit, string what, output int waited);
      bit [31:0] status;
      waited = 0;
      axil.read_ok(REG_STATUS, status);
      while (status[STATUS_GB_CLEAR_BIT] && waited < limit) begin
        repeat (16) @(posedge axil.vif.clk);
        waited += 16;
        axil.read_ok(REG_STATUS, status);
      end
      if (status[STATUS_GB_CLEAR_BIT])
        check(1'b0, $sformatf("%s: STATUS.gb_clear still set after %0d cycles", what, waited));
    endtask

    // Wait until every cluster clock is gated and every bank sleeps, then read POWER_STATUS
    task wait_power_down(int limit, string what, output bit reached);
      bit [31:0] power;
      int waited;
      reached = 1'b0;
      for (waited = 0; waited < limit; waited++) begin
        @(posedge axil.vif.clk);
        if (hn_tb_globals::clock_on == 0 && hn_tb_globals::bank_awake == 0) begin
          reached = 1'b1;
          break;
        end
      end
      axil.read_ok(REG_POWER_STATUS, power);
      check(reached && power[23:0] == 0, $sformatf(
            "%s: clusters gated and banks asleep after %0d cycles, POWER_STATUS %h",
            what,
            waited,
            power
            ));
    endtask

    // Run one job of layer cases to completion and check everything it produced
    task run_job(hn_tb_conv_case cases[$], int limit, string what);
      hn_tb_record_expect_t expected[$];
      bit seen;
      int first_index;
      first_index = ring_tail;
      foreach (cases[i]) begin
        prepare(cases[i], 0, 1'b0);
        if (flits.enabled) cases[i].predict_flits(flits);
        $display("%s: %s", what, cases[i].describe());
      end
      mark_counters();
      doorbell();
      wait_irq(limit, seen);
      check(seen, $sformatf("%s: interrupt within %0d cycles", what, limit));
      if (!seen) begin
        flits.report_pending();
        return;
      end
      expected.push_back(completion(next_job, (first_index + cases.size() - 1) % 65536, cases.size()
                         ));
      next_job++;
      check_records(expected, what);
      clear_irq(32'h1 << IRQ_COMPLETION_BIT, what);
      foreach (cases[i]) check_output(cases[i]);
      check_flits(what);
      check_bus(what);
      check_idle(what);
      check_counters(what);
    endtask
  endclass

endpackage
