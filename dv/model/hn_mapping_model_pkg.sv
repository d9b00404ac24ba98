// Mapping interpreter: runs a descriptor's feeders, routes, identifiers and PE loops in software

package hn_mapping_model_pkg;
  import hn_pkg::*;

  typedef struct {
    bit [63:0] data;
    hn_tag_t   tag;
  } hn_map_flit_t;

  class hn_mapping_model;
    bit [7:0] descriptor[];
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_map_flit_t feeder_flits[MAX_FEEDERS][$];
    hn_map_flit_t weight_flits[$];
    int act_source[MAX_CLUSTERS][2];
    bit weight_reaches[MAX_CLUSTERS];
    int errors;

    // Psums leaving the array, by output word position and channel
    longint produced[longint];
    int produced_count[longint];

    function logic [1023:0] field(int offset, int count);
      logic [1023:0] value;
      value = '0;
      for (int i = 0; i < count; i++) value[8*i+:8] = descriptor[offset+i];
      return value;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 10) $display("MAPPING MODEL: %s", text);
    endfunction

    // Feeder walks in loop order, reading the buffer image of the input region
    function void run_feeders(ref bit [7:0] input_words[]);
      for (int f = 0; f < MAX_FEEDERS; f++) begin
        hn_feeder_prog_t feeder;
        int total;
        int emitted;
        feeder =
            hn_feeder_prog_t'(field(DESC_OFF_FEEDERS + f * DESC_FEEDER_BYTES, DESC_FEEDER_BYTES));
        feeder_flits[f].delete();
        if (!feeder.enable) continue;
        total = int'(feeder.count0) * int'(feeder.count1) * int'(feeder.count2) * int'(feeder.count3);
        emitted = 0;
        for (int l3 = 0; l3 < int'(feeder.count3); l3++) begin
          for (int l2 = 0; l2 < int'(feeder.count2); l2++) begin
            for (int l1 = 0; l1 < int'(feeder.count1); l1++) begin
              for (int l0 = 0; l0 < int'(feeder.count0); l0++) begin
                hn_map_flit_t flit;
                int x;
                int y;
                int loops[4];
                int row_sum;
                int col_sum;
                loops = '{l0, l1, l2, l3};
                x = int'($signed(feeder.x_start)) + l1 + l3 * int'($signed(feeder.x_pass_step));
                y = int'($signed(feeder.y_start)) + l2 + l3 * int'($signed(feeder.y_pass_step));
                flit.data = '0;
                if (x >= 0 && x < int'(layer.in_width) && y >= 0 && y < int'(layer.in_height)) begin
                  int word;
                  word = int'(feeder.base) + l0 * int'($signed(feeder.stride0)) +
                      l1 * int'($signed(feeder.stride1)) + l2 * int'($signed(feeder.stride2)) +
                      l3 * int'($signed(feeder.stride3));
                  if (word < 0 || 8 * word + 8 > input_words.size())
                    error($sformatf("feeder %0d reads word %0d outside the tile", f, word));
                  else for (int b = 0; b < 8; b++) flit.data[8*b+:8] = input_words[8*word+b];
                end
                row_sum = int'(feeder.tag_row_base);
                col_sum = int'(feeder.tag_col_base);
                for (int k = 0; k < 4; k++) begin
                  if (feeder.tag_row_select[k]) row_sum += loops[k];
                  if (feeder.tag_col_select[k]) col_sum += loops[k];
                end
                flit.tag = '0;
                flit.tag.row = TAG_ID_W'(row_sum);
                flit.tag.col = TAG_ID_W'(col_sum);
                flit.tag.row_all = feeder.row_all;
                flit.tag.col_all = feeder.col_all;
                flit.tag.pass_parity = l3[0];
                emitted++;
                flit.tag.last = emitted == total;
                feeder_flits[f].push_back(flit);
              end
            end
          end
        end
      end
    endfunction

    // Follow the route tables from the sources to every local port
    function void route(bit weights, int mesh_dim);
      // Source id on each router input: -1 none, feeder index, or 100 for the weight path
      int input_source [MAX_CLUSTERS][ ROUTER_INPUTS];
      int output_source[MAX_CLUSTERS][ROUTER_OUTPUTS];
      int offset;
      offset = weights ? DESC_OFF_WEIGHT_ROUTES : DESC_OFF_ACT_ROUTES;
      foreach (input_source[i, j]) input_source[i][j] = -1;
      foreach (output_source[i, j]) output_source[i][j] = -1;
      for (int r = 0; r < mesh_dim; r++) begin
        if (weights) begin
          if (r == 0) input_source[0][ROUTER_IN_WEST] = 100;
        end else begin
          input_source[r*4][ROUTER_IN_WEST] = r;
          input_source[r*4+mesh_dim-1][ROUTER_IN_EAST] = 4 + r;
        end
      end
      for (int sweep = 0; sweep < 2 * mesh_dim + 2; sweep++) begin
        for (int r = 0; r < mesh_dim; r++) begin
          for (int c = 0; c < mesh_dim; c++) begin
            hn_route_t entry;
            hn_route_sel_e select[ROUTER_OUTPUTS];
            int index;
            index = r * 4 + c;
            entry = hn_route_t'(field(offset + index * DESC_ROUTE_BYTES, DESC_ROUTE_BYTES));
            select = '{
                entry.north,
                entry.south,
                entry.east,
                entry.west,
                entry.local0,
                entry.local1
            };
            for (int o = 0; o < ROUTER_OUTPUTS; o++) begin
              unique case (select[o])
                ROUTE_FROM_WEST: output_source[index][o] = input_source[index][ROUTER_IN_WEST];
                ROUTE_FROM_EAST: output_source[index][o] = input_source[index][ROUTER_IN_EAST];
                ROUTE_FROM_NORTH: output_source[index][o] = input_source[index][ROUTER_IN_NORTH];
                ROUTE_FROM_SOUTH: output_source[index][o] = input_source[index][ROUTER_IN_SOUTH];
                default: output_source[index][o] = -1;
              endcase
            end
            if (weights && entry.local1 != ROUTE_NONE) error("weight route uses local1");
            if (c > 0)
              input_source[index][ROUTER_IN_WEST] = output_source[index-1][ROUTER_OUT_EAST];
            if (c < mesh_dim - 1 && sweep > 0)
              input_source[index][ROUTER_IN_EAST] = output_source[index+1][ROUTER_OUT_WEST];
            if (r > 0)
              input_source[index][ROUTER_IN_NORTH] = output_source[index-4][ROUTER_OUT_SOUTH];
            if (r < mesh_dim - 1 && sweep > 0)
              input_source[index][ROUTER_IN_SOUTH] = output_source[index+4][ROUTER_OUT_NORTH];
          end
        end
      end
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          int index;
          index = r * 4 + c;
          if (weights) weight_reaches[index] = output_source[index][ROUTER_OUT_LOCAL0] == 100;
          else begin
            act_source[index][0] = output_source[index][ROUTER_OUT_LOCAL0];
            act_source[index][1] = output_source[index][ROUTER_OUT_LOCAL1];
          end
        end
      end
    endfunction

    function void parse_weights(ref bit [7:0] stream[]);
      int index;
      int total;
      weight_flits.delete();
      total = stream.size() / 8;
      index = 0;
      while (index < total) begin
        hn_weight_header_t header;
        bit [63:0] word;
        for (int b = 0; b < 8; b++) word[8*b+:8] = stream[8*index+b];
        header = hn_weight_header_t'(word);
        index++;
        for (int w = 0; w < int'(header.words); w++) begin
          hn_map_flit_t flit;
          for (int b = 0; b < 8; b++) flit.data[8*b+:8] = stream[8*(index+w)+b];
          flit.tag = '0;
          flit.tag.row = header.row;
          flit.tag.col = header.col;
          flit.tag.row_all = header.row_all;
          flit.tag.col_all = header.col_all;
          flit.tag.pass_parity = header.pass_parity;
          flit.tag.last = header.last_packet && w == int'(header.words) - 1;
          weight_flits.push_back(flit);
        end
        index += int'(header.words);
      end
    endfunction

    function bit tag_matches(hn_tag_t tag, logic [15:0] row_id, logic [15:0] col_id, int row_shift,
                             int col_shift);
      return (tag.row_all || (tag.row >> row_shift) == row_id[7:0]) && (tag.col_all || (tag.col >> col_shift) == col_id[7:0]);
    endfunction

    // Run the layer through the mapping; conv layers only
    function void run(ref bit [7:0] desc[], ref bit [7:0] input_words[], ref bit [7:0] stream[],
                      input int mesh_dim);
      int q;
      int groups;
      int filters;
      int filters_padded;
      int passes;
      int outputs;
      int stride;
      int taps;
      bit int4;
      longint pe_psum[int][int];
      descriptor = desc;
      errors = 0;
      produced.delete();
      produced_count.delete();
      layer   = hn_layer_t'(field(DESC_OFF_LAYER, 64));
      mapping = hn_mapping_t'(field(DESC_OFF_MAPPING, 128));
      run_feeders(input_words);
      route(1'b0, mesh_dim);
      route(1'b1, mesh_dim);
      parse_weights(stream);
      q = int'(mapping.channels_per_flit);
      groups = 1 << int'(mapping.group_log2);
      filters = int'(mapping.filters);
      int4 = layer.int4[0];
      filters_padded = int4 ? (filters + 3) / 4 * 4 : (filters + 1) / 2 * 2;
      passes = int'(mapping.passes);
      outputs = int'(mapping.outputs_per_pass);
      stride = int'(layer.stride);
      taps = int'(layer.filter_cols);

      for (int k = 0; k < mesh_dim * mesh_dim; k++) begin
        int index;
        hn_placement_t placement;
        longint column_sum[int];
        index = (k / mesh_dim) * 4 + (k % mesh_dim);
        if (!mapping.cluster_enable[index]) continue;
        placement = hn_placement_t
            '(field(DESC_OFF_PLACEMENT + index * DESC_PLACEMENT_BYTES, DESC_PLACEMENT_BYTES));
        pe_psum.delete();
        for (int pr = 0; pr < PE_DIM; pr++) begin
          for (int pc = 0; pc < PE_DIM; pc++) begin
            logic [7:0] lr;
            logic [7:0] lc;
            int port;
            int half;
            hn_map_flit_t acts[$];
            hn_map_flit_t weights[$];
            int weight_words;
            if (!mapping.pe_row_enable[pr] || !mapping.pe_col_enable[pc]) continue;
            lr   = placement.lrow + 8'(pr);
            lc   = placement.lcol + 8'(pc);
            port = int'(formula_eval(mapping.act_port, lr, lc) & 16'd1);
            half = int'(formula_eval(mapping.act_half, lr, lc) & 16'd1);

            // Flits this PE takes
            if (act_source[index][port] >= 0) begin
              foreach (feeder_flits[act_source[index][port]][i]) begin
                hn_map_flit_t flit;
                flit = feeder_flits[act_source[index][port]][i];
                if (tag_matches(
                        flit.tag,
                        formula_eval(
                            mapping.act_row, lr, lc
                        ),
                        formula_eval(
                            mapping.act_col, lr, lc
                        ),
                        int'(mapping.act_row_match_shift),
                        int'(mapping.act_col_match_shift)
                    ))
                  acts.push_back(flit);
              end
            end
            if (weight_reaches[index]) begin
              foreach (weight_flits[i]) begin
                if (tag_matches(
                        weight_flits[i].tag,
                        formula_eval(
                            mapping.w_row, lr, lc
                        ),
                        formula_eval(
                            mapping.w_col, lr, lc
                        ),
                        int'(mapping.w_row_match_shift),
                        int'(mapping.w_col_match_shift)
                    ))
                  weights.push_back(weight_flits[i]);
              end
            end
            weight_words = ((int4 ? groups * q * taps * filters_padded / 2 : groups * q * taps * filters_padded) + 7) / 8;
            if (weights.size() != passes * weight_words) begin
              error($sformatf(
                    "cluster %0d pe %0d,%0d takes %0d weight words, %0d needed",
                    k,
                    pr,
                    pc,
                    weights.size(),
                    passes * weight_words
                    ));
              continue;
            end
            if (acts.size() != passes * ((outputs - 1) * stride + taps) * groups) begin
              error($sformatf(
                    "cluster %0d pe %0d,%0d takes %0d activation flits, %0d needed",
                    k,
                    pr,
                    pc,
                    acts.size(),
                    passes * ((outputs - 1) * stride + taps) * groups
                    ));
              continue;
            end

            // Products of each pass and output pixel
            for (int p = 0; p < passes; p++) begin
              int position_base;
              position_base = p * ((outputs - 1) * stride + taps) * groups;
              for (int x = 0; x < outputs; x++) begin
                for (int f = 0; f < filters; f++) begin
                  longint sum;
                  sum = 0;
                  for (int s = 0; s < taps; s++) begin
                    for (int gi = 0; gi < groups; gi++) begin
                      hn_map_flit_t flit;
                      flit = acts[position_base+(x*stride+s)*groups+gi];
                      if (flit.tag.pass_parity != p[0]) error("activation pass parity");
                      for (int c = 0; c < q; c++) begin
                        int act;
                        int weight;
                        int index_w;
                        bit [7:0] byte_w;
                        act = int'($signed(flit.data[8*(c+(q==4?4*half : 0))+:8]));
                        index_w = ((gi * taps + s) * q + c) * filters_padded + f;
                        if (int4) begin
                          byte_w = weights[p*weight_words+index_w/16].data[8*((index_w/2)%8)+:8];
                          weight = index_w % 2 == 1 ? int'($signed(byte_w[7:4])) :
                              int'($signed(byte_w[3:0]));
                        end else begin
                          byte_w = weights[p*weight_words+index_w/8].data[8*(index_w%8)+:8];
                          weight = int'($signed(byte_w));
                        end
                        sum += act * weight;
                      end
                    end
                  end
                  pe_psum[(pr*4+pc)*4096+p*256+f][x] = sum;
                end
              end
            end
          end
        end

        // Accumulate down each column from a chain start to a chain end, then place the outputs
        for (int pc = 0; pc < PE_DIM; pc++) begin
          if (!mapping.pe_col_enable[pc]) continue;
          for (int p = 0; p < passes; p++) begin
            for (int f = 0; f < filters; f++) begin
              for (int x = 0; x < outputs; x++) begin
                longint running;
                running = 0;
                for (int pr = 0; pr < PE_DIM; pr++) begin
                  if (!mapping.pe_row_enable[pr]) continue;
                  if (mapping.chain_start_rows[pr]) running = 0;
                  running += pe_psum[(pr*4+pc)*4096+p*256+f][x];
                  if (mapping.chain_end_rows[pr]) begin
                    logic [7:0] lr;
                    logic [7:0] lc;
                    longint channel;
                    longint row;
                    longint col;
                    longint key;
                    lr = placement.lrow + 8'(pr);
                    lc = placement.lcol + 8'(pc);
                    channel = longint'(formula_eval(mapping.out_ch, lr, lc)) +
                        p * longint'(mapping.out_ch_pass_step) + f;
                    row = longint'(formula_eval(mapping.out_row, lr, lc)) +
                        p * longint'(mapping.out_row_pass_step);
                    col = longint'(formula_eval(mapping.out_col, lr, lc)) +
                        p * longint'(mapping.out_col_pass_step) + x;
                    key = ((row * longint'(layer.out_width) + col) << 16) + channel;
                    produced[key] = running;
                    produced_count[key] = produced_count.exists(key) ? produced_count[key] + 1 : 1;
                  end
                end
              end
            end
          end
        end
      end
    endfunction

    // Every output must be produced exactly once with the model's accumulator
    function int compare(ref int acc[], input int out_height, input int out_width,
                         input int out_channels);
      for (int pixel = 0; pixel < out_height * out_width; pixel++) begin
        for (int m = 0; m < out_channels; m++) begin
          longint key;
          key = (longint'(pixel) << 16) + m;
          if (!produced.exists(key))
            error($sformatf("pixel %0d channel %0d never produced", pixel, m));
          else begin
            if (produced_count[key] != 1)
              error($sformatf(
                    "pixel %0d channel %0d produced %0d times", pixel, m, produced_count[key]));
            if (int'(produced[key]) != acc[pixel*out_channels+m]) begin
              error($sformatf(
                    "pixel %0d channel %0d: mapping gives %0d, model %0d",
                    pixel,
                    m,
                    produced[key],
                    acc[pixel*out_channels+m]
                    ));
            end
          end
        end
      end
      foreach (produced[key]) begin
        if (key >> 16 >= out_height * out_width)
          error($sformatf("output at pixel %0d outside the tile", key >> 16));
      end
      return errors;
    endfunction
  endclass

endpackage
