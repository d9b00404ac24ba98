// Mapping interpreter

package hn_mapping_model_pkg;
  import hn_pkg::*;

  typedef struct {
    bit [63:0] data;
    hn_tag_t   tag;
  } hn_map_flit_t;

  // One psum pair leaving a cluster output stage
  typedef struct {
    longint value[2];
    bit valid[2];
    longint channel;
    longint row;
    longint col;
  } hn_map_pair_t;

  class hn_mapping_model;
    bit [7:0] descriptor[];
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_placement_t placements[MAX_CLUSTERS];
    hn_map_flit_t feeder_flits[MAX_FEEDERS][$];
    hn_map_flit_t weight_flits[$];
    int act_source[MAX_CLUSTERS][2];
    bit weight_reaches[MAX_CLUSTERS];
    int errors;

    // Fields that validation must refuse the descriptor with; bit n stands for field n
    bit [31:0] refused;

    // Flits each PE takes, by 4x4 cluster index * 16 + PE index
    hn_map_flit_t pe_acts[int][$];
    hn_map_flit_t pe_weights[int][$];

    // Pair streams of each cluster and pass, after its chain and reload inputs
    hn_map_pair_t cluster_out[int][$];

    // Spilled pairs by spill word, of the previous channel pass
    hn_map_pair_t spill_memory[longint];

    // Psums leaving the array, by output word position and channel
    longint produced[longint];
    int produced_count[longint];

    // Folds the mapping uses
    int chain_links;
    int spill_pairs;
    int reload_pairs;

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

    // A broken rule also counts as an error, so that a generator's descriptor that validation
    // would refuse never passes as a result
    function void refuse(hn_fault_field_e field, string text);
      refused[field] = 1'b1;
      error($sformatf("refused with %s: %s", field.name(), text));
    endfunction

    // Walk each feeder in loop order over the buffer image of the input region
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
                  word = (int'(feeder.base) + l0 * int'($signed(feeder.stride0)) +
                          l1 * int'($signed(feeder.stride1)) + l2 * int'($signed(feeder.stride2)) +
                          l3 * int'($signed(feeder.stride3))) & 32'hFFFF;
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
      // Source on each router input: -1 none, a feeder index, or 100 for the weight path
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
      // Sweep until no router input or output changes, because a stream running west or north
      // advances only one hop for every two sweeps
      for (int sweep = 0; sweep < 64; sweep++) begin
        bit changed;
        changed = 1'b0;
        for (int r = 0; r < mesh_dim; r++) begin
          for (int c = 0; c < mesh_dim; c++) begin
            hn_route_t entry;
            hn_route_sel_e select[ROUTER_OUTPUTS];
            int next[ROUTER_INPUTS];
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
              int source;
              unique case (select[o])
                ROUTE_FROM_WEST: source = input_source[index][ROUTER_IN_WEST];
                ROUTE_FROM_EAST: source = input_source[index][ROUTER_IN_EAST];
                ROUTE_FROM_NORTH: source = input_source[index][ROUTER_IN_NORTH];
                ROUTE_FROM_SOUTH: source = input_source[index][ROUTER_IN_SOUTH];
                default: source = -1;
              endcase
              if (output_source[index][o] != source) changed = 1'b1;
              output_source[index][o] = source;
            end
            next = input_source[index];
            if (c > 0) next[ROUTER_IN_WEST] = output_source[index-1][ROUTER_OUT_EAST];
            if (c < mesh_dim - 1) next[ROUTER_IN_EAST] = output_source[index+1][ROUTER_OUT_WEST];
            if (r > 0) next[ROUTER_IN_NORTH] = output_source[index-4][ROUTER_OUT_SOUTH];
            if (r < mesh_dim - 1) next[ROUTER_IN_SOUTH] = output_source[index+4][ROUTER_OUT_NORTH];
            if (next != input_source[index]) changed = 1'b1;
            input_source[index] = next;
          end
        end
        if (!changed) break;
        if (sweep == 63) error("route tables do not settle");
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

    // A local port gets a route exactly when an enabled PE of an enabled cluster listens on it
    function void check_listeners(int mesh_dim);
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          int index;
          bit act_listens[2];
          bit weight_listens;
          hn_route_t act_entry;
          hn_route_t weight_entry;
          index = r * 4 + c;
          act_listens = '{1'b0, 1'b0};
          weight_listens = 1'b0;
          if (mapping.cluster_enable[index]) begin
            for (int pr = 0; pr < PE_DIM; pr++) begin
              for (int pc = 0; pc < PE_DIM; pc++) begin
                logic [7:0] lr;
                logic [7:0] lc;
                if (!mapping.pe_row_enable[pr] || !mapping.pe_col_enable[pc]) continue;
                lr = placements[index].lrow + 8'(pr);
                lc = placements[index].lcol + 8'(pc);
                act_listens[formula_eval(mapping.act_port, lr, lc)&16'd1] = 1'b1;
                weight_listens = 1'b1;
              end
            end
          end
          act_entry =
              hn_route_t'(field(DESC_OFF_ACT_ROUTES + index * DESC_ROUTE_BYTES, DESC_ROUTE_BYTES));
          weight_entry = hn_route_t
              '(field(DESC_OFF_WEIGHT_ROUTES + index * DESC_ROUTE_BYTES, DESC_ROUTE_BYTES));
          if ((act_entry.local0 != ROUTE_NONE) != act_listens[0])
            refuse(FIELD_ROUTE, $sformatf(
                   "router %0d: activation local0 routed %0b, listeners %0b",
                   index,
                   act_entry.local0 != ROUTE_NONE,
                   act_listens[0]
                   ));
          if ((act_entry.local1 != ROUTE_NONE) != act_listens[1])
            refuse(FIELD_ROUTE, $sformatf(
                   "router %0d: activation local1 routed %0b, listeners %0b",
                   index,
                   act_entry.local1 != ROUTE_NONE,
                   act_listens[1]
                   ));
          if ((weight_entry.local0 != ROUTE_NONE) != weight_listens)
            refuse(FIELD_ROUTE, $sformatf(
                   "router %0d: weight local0 routed %0b, listeners %0b",
                   index,
                   weight_entry.local0 != ROUTE_NONE,
                   weight_listens
                   ));
          if (act_listens[0] && act_source[index][0] < 0)
            refuse(FIELD_ROUTE, $sformatf("router %0d: activation local0 has no feeder", index));
          if (act_listens[1] && act_source[index][1] < 0)
            refuse(FIELD_ROUTE, $sformatf("router %0d: activation local1 has no feeder", index));
          if (weight_listens && !weight_reaches[index])
            refuse(FIELD_ROUTE, $sformatf("router %0d: weight stream does not reach local0", index
                   ));
        end
      end
    endfunction

    function hn_route_t route_entry(bit weights, int r, int c);
      int offset;
      offset = weights ? DESC_OFF_WEIGHT_ROUTES : DESC_OFF_ACT_ROUTES;
      return hn_route_t'(field(offset + (r * 4 + c) * DESC_ROUTE_BYTES, DESC_ROUTE_BYTES));
    endfunction

    // Inputs that a router selects for at least one output, as west, east, north, south
    function bit [3:0] inputs_read(hn_route_t entry);
      hn_route_sel_e select[ROUTER_OUTPUTS];
      bit [3:0] reads;
      select = '{entry.north, entry.south, entry.east, entry.west, entry.local0, entry.local1};
      reads  = '0;
      foreach (select[o]) begin
        if (select[o] == ROUTE_FROM_WEST) reads[0] = 1'b1;
        if (select[o] == ROUTE_FROM_EAST) reads[1] = 1'b1;
        if (select[o] == ROUTE_FROM_NORTH) reads[2] = 1'b1;
        if (select[o] == ROUTE_FROM_SOUTH) reads[3] = 1'b1;
      end
      return reads;
    endfunction

    // Selector, edge, source, link and feeder edge rules of one network's route tables
    function void check_route_rules(bit weights, int mesh_dim);
      string network;
      network = weights ? "weight" : "activation";

      // Check that the routers outside the build have empty entries
      for (int r = 0; r < MAX_MESH_DIM; r++) begin
        for (int c = 0; c < MAX_MESH_DIM; c++) begin
          if ((r >= mesh_dim || c >= mesh_dim) && route_entry(weights, r, c) != '0)
            refuse(FIELD_ROUTE, $sformatf(
                   "%s router (%0d, %0d) lies outside the build and has an entry", network, r, c));
        end
      end
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          hn_route_t entry;
          hn_route_sel_e select[ROUTER_OUTPUTS];
          bit [3:0] reads;
          bit [3:0] east_reads;
          bit [3:0] west_reads;
          bit [3:0] north_reads;
          bit [3:0] south_reads;
          bit sourced[4];
          bit west_feeder;
          bit east_feeder;
          string where;
          entry  = route_entry(weights, r, c);
          select = '{entry.north, entry.south, entry.east, entry.west, entry.local0, entry.local1};
          reads  = inputs_read(entry);
          where  = $sformatf("%s router (%0d, %0d)", network, r, c);

          // Check each selector value and the inputs each link output may take
          foreach (select[o]) begin
            if (int'(select[o]) > int'(ROUTE_FROM_SOUTH))
              refuse(FIELD_ROUTE, $sformatf("%s: output %0d selects %0d", where, o, select[o]));
          end
          if (entry.east != ROUTE_NONE && entry.east != ROUTE_FROM_WEST)
            refuse(FIELD_ROUTE, $sformatf("%s: east output takes %s", where, entry.east.name()));
          if (entry.west != ROUTE_NONE && entry.west != ROUTE_FROM_EAST)
            refuse(FIELD_ROUTE, $sformatf("%s: west output takes %s", where, entry.west.name()));
          if (weights && entry.local1 != ROUTE_NONE)
            refuse(FIELD_ROUTE, $sformatf("%s: local1 is used", where));
          if (entry.north == ROUTE_FROM_NORTH)
            refuse(FIELD_ROUTE, $sformatf("%s: north output takes the north input", where));
          if (entry.south == ROUTE_FROM_SOUTH)
            refuse(FIELD_ROUTE, $sformatf("%s: south output takes the south input", where));

          // Check the outputs that would leave the mesh
          if ((r == 0 && entry.north != ROUTE_NONE) ||
              (r == mesh_dim - 1 && entry.south != ROUTE_NONE) ||
              (c == 0 && entry.west != ROUTE_NONE) ||
              (c == mesh_dim - 1 && entry.east != ROUTE_NONE))
            refuse(FIELD_ROUTE, $sformatf("%s: an output leaves the mesh", where));

          // Check that every selected input has a source
          sourced[0] = c > 0 || !weights || r == 0;
          sourced[1] = c < mesh_dim - 1 || !weights;
          sourced[2] = r > 0;
          sourced[3] = r < mesh_dim - 1;
          for (int i = 0; i < 4; i++) begin
            if (reads[i] && !sourced[i])
              refuse(FIELD_ROUTE, $sformatf("%s: selects input %0d, which has no source", where, i
                     ));
          end

          // Check both ends of each link inside the build
          east_reads  = c < mesh_dim - 1 ? inputs_read(route_entry(weights, r, c + 1)) : '0;
          west_reads  = c > 0 ? inputs_read(route_entry(weights, r, c - 1)) : '0;
          north_reads = r > 0 ? inputs_read(route_entry(weights, r - 1, c)) : '0;
          south_reads = r < mesh_dim - 1 ? inputs_read(route_entry(weights, r + 1, c)) : '0;
          if (c < mesh_dim - 1 && (entry.east != ROUTE_NONE) != east_reads[0])
            refuse(FIELD_ROUTE, $sformatf("%s: east link ends disagree", where));
          if (c > 0 && (entry.west != ROUTE_NONE) != west_reads[1])
            refuse(FIELD_ROUTE, $sformatf("%s: west link ends disagree", where));
          if (r > 0 && (entry.north != ROUTE_NONE) != north_reads[3])
            refuse(FIELD_ROUTE, $sformatf("%s: north link ends disagree", where));
          if (r < mesh_dim - 1 && (entry.south != ROUTE_NONE) != south_reads[2])
            refuse(FIELD_ROUTE, $sformatf("%s: south link ends disagree", where));

          // Check the edge inputs against the feeder programs
          west_feeder = feeder_enabled(r);
          east_feeder = feeder_enabled(4 + r);
          if (!weights && c == 0 && reads[0] != west_feeder)
            refuse(FIELD_ROUTE, $sformatf(
                   "%s: west input selected %0b, feeder %0d enabled %0b",
                   where,
                   reads[0],
                   r,
                   west_feeder
                   ));
          if (!weights && c == mesh_dim - 1 && reads[1] != east_feeder)
            refuse(FIELD_ROUTE, $sformatf(
                   "%s: east input selected %0b, feeder %0d enabled %0b",
                   where,
                   reads[1],
                   4 + r,
                   east_feeder
                   ));
        end
      end
    endfunction

    function bit feeder_enabled(int index);
      hn_feeder_prog_t feeder;
      feeder =
          hn_feeder_prog_t'(field(DESC_OFF_FEEDERS + index * DESC_FEEDER_BYTES, DESC_FEEDER_BYTES));
      return feeder.enable;
    endfunction

    function void parse_descriptor();
      layer   = hn_layer_t'(field(DESC_OFF_LAYER, 64));
      mapping = hn_mapping_t'(field(DESC_OFF_MAPPING, 128));
      foreach (placements[i]) begin
        placements[i] = hn_placement_t
            '(field(DESC_OFF_PLACEMENT + i * DESC_PLACEMENT_BYTES, DESC_PLACEMENT_BYTES));
      end
    endfunction

    // Every rule of FIELD_ROUTE: both route tables, the listeners, the placements and the passes
    function void check_route_field(int mesh_dim);
      int channel_passes;
      route(1'b0, mesh_dim);
      route(1'b1, mesh_dim);
      check_listeners(mesh_dim);
      check_route_rules(1'b0, mesh_dim);
      check_route_rules(1'b1, mesh_dim);
      channel_passes = mapping.channel_passes > 1 ? int'(mapping.channel_passes) : 1;
      if (int'(mapping.passes) % channel_passes != 0)
        refuse(FIELD_ROUTE, $sformatf(
               "passes %0d not a multiple of channel passes %0d", mapping.passes, channel_passes));
      check_placements(channel_passes, mesh_dim);
    endfunction

    // Rules of FIELD_ROUTE for a descriptor alone, without a layer run; returns the fields refused
    function bit [31:0] route_rules(ref bit [7:0] desc[], input int mesh_dim);
      descriptor = desc;
      errors = 0;
      refused = '0;
      parse_descriptor();
      check_route_field(mesh_dim);
      return refused;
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

    // Weight value of a PE for one pass from its scratchpad bytes, in the layout of the specification
    function int weight_value(ref hn_map_flit_t weights[$], input int first_word, input int index,
                              input bit int4);
      bit [7:0] byte_w;
      if (int4) begin
        byte_w = weights[first_word+index/16].data[8*((index/2)%8)+:8];
        return index % 2 == 1 ? int'($signed(byte_w[7:4])) : int'($signed(byte_w[3:0]));
      end
      byte_w = weights[first_word+index/8].data[8*(index%8)+:8];
      return int'($signed(byte_w));
    endfunction

    function bit enabled(int r, int c, int mesh_dim);
      return r >= 0 && r < mesh_dim && c >= 0 && c < mesh_dim && mapping.cluster_enable[r*4+c];
    endfunction

    // End of the chain through (r, c): the first cluster at or below it whose destination is not
    // the chain, or -1 when the walk meets a disabled cluster first
    function int chain_end(int r, int c, int mesh_dim);
      for (int row = r; row < mesh_dim; row++) begin
        if (!enabled(row, c, mesh_dim)) return -1;
        if (placements[row*4+c].dest != PSUM_DEST_CHAIN) return row * 4 + c;
      end
      return -1;
    endfunction

    // Output identifiers of every chain-end PE of a chained cluster and of the PE at its position in
    // the cluster below
    function bit chain_outputs_match(int upper, int lower);
      hn_formula_t output_id[3];
      output_id = '{mapping.out_ch, mapping.out_row, mapping.out_col};
      for (int pr = 0; pr < PE_DIM; pr++) begin
        for (int pc = 0; pc < PE_DIM; pc++) begin
          if (!mapping.pe_row_enable[pr] || !mapping.pe_col_enable[pc]) continue;
          if (!mapping.chain_end_rows[pr]) continue;
          foreach (output_id[i]) begin
            if (formula_eval(
                    output_id[i], placements[upper].lrow + 8'(pr), placements[upper].lcol + 8'(pc)
                ) != formula_eval(
                    output_id[i], placements[lower].lrow + 8'(pr), placements[lower].lcol + 8'(pc)
                ))
              return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // Chain, spill and reload rules of the placements
    function void check_placements(int channel_passes, int mesh_dim);
      for (int r = 0; r < mesh_dim; r++) begin
        for (int c = 0; c < mesh_dim; c++) begin
          hn_placement_t placement;
          int index;
          bit below_takes;
          bit above_chains;
          index = r * 4 + c;
          if (!enabled(r, c, mesh_dim)) continue;
          placement = placements[index];

          // Check both ends of each chain link
          below_takes = enabled(r + 1, c, mesh_dim) && placements[index+4].chain_in;
          above_chains = enabled(r - 1, c, mesh_dim) && placements[index-4].dest == PSUM_DEST_CHAIN;
          if (placement.dest == PSUM_DEST_CHAIN && !below_takes)
            refuse(FIELD_ROUTE, $sformatf(
                   "cluster %0d chains to a cluster that does not take it", index));
          if (placement.dest == PSUM_DEST_CHAIN && below_takes && !chain_outputs_match(
                  index, index + 4
              ))
            refuse(FIELD_ROUTE, $sformatf(
                   "cluster %0d chains other outputs than the cluster below", index));
          if (placement.chain_in && !above_chains)
            refuse(FIELD_ROUTE, $sformatf(
                   "cluster %0d has chain_in without a chaining cluster above", index));

          // Check that spill and reload have a second channel pass
          if ((placement.dest == PSUM_DEST_SPILL || placement.reload_in) && channel_passes < 2)
            refuse(FIELD_ROUTE, $sformatf("cluster %0d spills or reloads in one channel pass", index
                   ));

          // Check that a reload comes from the spilling end of its own chain
          if (placement.reload_in) begin
            int source;
            source = chain_end(r, c, mesh_dim);
            if (source < 0 || placements[source].dest != PSUM_DEST_SPILL)
              refuse(FIELD_ROUTE, $sformatf(
                     "cluster %0d reloads from a chain that does not spill", index));
          end

          // Count the reloading clusters of a spilling chain, from its end upward
          if (placement.dest == PSUM_DEST_SPILL) begin
            int reloaders;
            reloaders = int'(placement.reload_in);
            for (int above = r - 1; above >= 0; above--) begin
              if (!enabled(above, c, mesh_dim) || placements[above*4+c].dest != PSUM_DEST_CHAIN)
                break;
              if (placements[above*4+c].reload_in) reloaders++;
            end
            if (reloaders != 1)
              refuse(FIELD_ROUTE, $sformatf(
                     "spilling chain ending at cluster %0d has %0d reloading clusters",
                     index,
                     reloaders
                     ));
          end
        end
      end
    endfunction

    // Run the layer through the mapping
    function void run(ref bit [7:0] desc[], ref bit [7:0] input_words[], ref bit [7:0] stream[],
                      input int mesh_dim);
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
      int positions;
      int weight_words;
      int weight_slots;
      int outer_passes;
      bit int4;
      bit depthwise;
      longint pe_psum[int][int];
      hn_map_flit_t weight_list[$];

      descriptor = desc;
      errors = 0;
      refused = '0;
      produced.delete();
      produced_count.delete();
      pe_acts.delete();
      pe_weights.delete();
      cluster_out.delete();
      spill_memory.delete();
      chain_links  = 0;
      spill_pairs  = 0;
      reload_pairs = 0;
      parse_descriptor();
      run_feeders(input_words);
      check_route_field(mesh_dim);
      parse_weights(stream);

      // Loop sizes of the PE
      q = int'(mapping.channels_per_flit);
      groups = 1 << int'(mapping.group_log2);
      depthwise = layer.kind == LAYER_DEPTHWISE;
      int4 = layer.int4[0];
      filters = depthwise ? q * groups : int'(mapping.filters);
      filters_padded = int4 ? (filters + 3) / 4 * 4 : (filters + 1) / 2 * 2;
      passes = int'(mapping.passes);
      channel_passes = mapping.channel_passes > 1 ? int'(mapping.channel_passes) : 1;
      outer_passes = passes / channel_passes;

      // Stop at a refused descriptor, because validation keeps it from the array
      if (refused != 0) return;
      outputs = int'(mapping.outputs_per_pass);
      fmaps = mapping.fmaps > 1 ? int'(mapping.fmaps) : 1;
      stride = int'(layer.stride);
      taps = int'(layer.filter_cols);
      positions = (outputs - 1) * stride + taps;
      weight_slots = depthwise ? groups * q * taps : groups * q * taps * filters_padded;
      weight_words = ((int4 ? weight_slots / 2 : weight_slots) + 7) / 8;

      // Products of every PE, summed down the chains of its cluster
      for (int k = 0; k < mesh_dim * mesh_dim; k++) begin
        int index;
        hn_placement_t placement;
        index = (k / mesh_dim) * 4 + (k % mesh_dim);
        if (!mapping.cluster_enable[index]) continue;
        placement = placements[index];
        pe_psum.delete();
        for (int pr = 0; pr < PE_DIM; pr++) begin
          for (int pc = 0; pc < PE_DIM; pc++) begin
            logic [7:0] lr;
            logic [7:0] lc;
            int port;
            int half;
            int key;
            if (!mapping.pe_row_enable[pr] || !mapping.pe_col_enable[pc]) continue;
            lr = placement.lrow + 8'(pr);
            lc = placement.lcol + 8'(pc);
            port = int'(formula_eval(mapping.act_port, lr, lc) & 16'd1);
            half = int'(formula_eval(mapping.act_half, lr, lc) & 16'd1);
            key = index * PES_PER_CLUSTER + pr * PE_DIM + pc;
            pe_acts[key] = {};
            pe_weights[key] = {};

            // Collect the flits this PE takes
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
                  pe_acts[key].push_back(flit);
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
                  pe_weights[key].push_back(weight_flits[i]);
              end
            end
            if (pe_weights[key].size() != passes * weight_words) begin
              error($sformatf(
                    "cluster %0d pe %0d,%0d takes %0d weight words, %0d needed",
                    index,
                    pr,
                    pc,
                    pe_weights[key].size(),
                    passes * weight_words
                    ));
              continue;
            end
            if (pe_acts[key].size() != passes * fmaps * positions * groups) begin
              error($sformatf(
                    "cluster %0d pe %0d,%0d takes %0d activation flits, %0d needed",
                    index,
                    pr,
                    pc,
                    pe_acts[key].size(),
                    passes * fmaps * positions * groups
                    ));
              continue;
            end

            // Products of each pass, fmap, output pixel and filter
            weight_list = pe_weights[key];
            for (int p = 0; p < passes; p++) begin
              int position_base;
              position_base = p * fmaps * positions * groups;
              for (int fm = 0; fm < fmaps; fm++) begin
                for (int x = 0; x < outputs; x++) begin
                  for (int f = 0; f < filters; f++) begin
                    longint sum;
                    sum = 0;
                    for (int s = 0; s < taps; s++) begin
                      for (int gi = 0; gi < groups; gi++) begin
                        hn_map_flit_t flit;
                        flit = pe_acts[key][position_base+((x*stride+s)*fmaps+fm)*groups+gi];
                        if (flit.tag.pass_parity != p[0]) error("activation pass parity");
                        if (depthwise) begin
                          if (gi == f / q) begin
                            int c;
                            c = f % q;
                            sum += longint'($signed(
                                flit.data[8*(c+(q==4?4*half : 0))+:8]
                            )) * weight_value(
                                weight_list, p * weight_words, (gi * taps + s) * q + c, int4
                            );
                          end
                        end else begin
                          for (int c = 0; c < q; c++) begin
                            sum += longint'($signed(
                                flit.data[8*(c+(q==4?4*half : 0))+:8]
                            )) * weight_value(
                                weight_list,
                                p * weight_words,
                                ((gi * taps + s) * q + c) * filters_padded + f,
                                int4
                            );
                          end
                        end
                      end
                    end
                    pe_psum[((pr*4+pc)*4096+p)*64+fm*16+f][x] = sum;
                  end
                end
              end
            end
          end
        end

        // Pair stream of each pass: for each pixel, each chain-end PE in (pr, pc) order, its pairs
        for (int p = 0; p < passes; p++) begin
          int outer;
          outer = p / channel_passes;
          cluster_out[index*4096+p] = {};
          for (int x = 0; x < outputs; x++) begin
            for (int pr = 0; pr < PE_DIM; pr++) begin
              for (int pc = 0; pc < PE_DIM; pc++) begin
                logic [7:0] lr;
                logic [7:0] lc;
                if (!mapping.pe_row_enable[pr] || !mapping.pe_col_enable[pc]) continue;
                if (!mapping.chain_end_rows[pr]) continue;
                lr = placement.lrow + 8'(pr);
                lc = placement.lcol + 8'(pc);
                for (int fm = 0; fm < fmaps; fm++) begin
                  for (int f = 0; f < filters; f += 2) begin
                    hn_map_pair_t pair;
                    for (int lane = 0; lane < 2; lane++) begin
                      longint running;
                      int start;
                      pair.valid[lane] = f + lane < filters;
                      running = 0;
                      start = 0;
                      for (int row = 0; row <= pr; row++) begin
                        if (mapping.pe_row_enable[row] && mapping.chain_start_rows[row])
                          start = row;
                      end
                      if (pair.valid[lane]) begin
                        for (int row = start; row <= pr; row++) begin
                          if (mapping.pe_row_enable[row])
                            running += pe_psum[((row*4+pc)*4096+p)*64+fm*16+f+lane][x];
                        end
                      end
                      pair.value[lane] = running;
                    end
                    pair.channel = longint'(formula_eval(mapping.out_ch, lr, lc)) +
                        outer * longint'(mapping.out_ch_pass_step) + f;
                    pair.row = longint'(formula_eval(mapping.out_row, lr, lc)) + outer * longint
                        '(mapping.out_row_pass_step) + fm * longint'(mapping.fmap_out_row_step);
                    pair.col = longint'(formula_eval(mapping.out_col, lr, lc)) +
                        outer * longint'(mapping.out_col_pass_step) + x;
                    cluster_out[index*4096+p].push_back(pair);
                  end
                end
              end
            end
          end
        end
      end

      // Combine the streams down each mesh column, pass by pass
      for (int p = 0; p < passes; p++) begin
        int inner;
        hn_map_pair_t spilled[longint];
        inner = p % channel_passes;
        for (int c = 0; c < mesh_dim; c++) begin
          for (int r = 0; r < mesh_dim; r++) begin
            int index;
            hn_placement_t placement;
            index = r * 4 + c;
            if (!mapping.cluster_enable[index]) continue;
            placement = placements[index];

            // Chain input from the cluster above
            if (placement.chain_in) begin
              add_stream(index, p, index - 4, "chain");
              chain_links++;
            end

            // Reload input from the spilling end of the chain
            if (placement.reload_in && inner > 0) begin
              int source;
              source = chain_end(r, c, mesh_dim);
              foreach (cluster_out[index*4096+p][j]) begin
                longint word;
                word = longint'(source) * longint'(mapping.spill_words) + j;
                if (j >= int'(mapping.spill_words) || !spill_memory.exists(word)) begin
                  error($sformatf("cluster %0d reloads word %0d that no pass wrote", index, word));
                end else begin
                  add_pair(cluster_out[index*4096+p][j], spill_memory[word], index, "reload");
                  reload_pairs++;
                end
              end
            end

            // Send the stream to the spill writer or post-processing; a chained stream was
            // taken by the cluster below
            if (placement.dest == PSUM_DEST_SPILL && inner < channel_passes - 1) begin
              if (cluster_out[index*4096+p].size() > int'(mapping.spill_words))
                error($sformatf(
                      "cluster %0d spills %0d pairs into %0d words",
                      index,
                      cluster_out[index*4096+p].size(),
                      mapping.spill_words
                      ));
              foreach (cluster_out[index*4096+p][j]) begin
                spilled[longint'(index)*longint'(mapping.spill_words)+j] = cluster_out[index*4096+p][j];
                spill_pairs++;
              end
            end else if (placement.dest == PSUM_DEST_POST || placement.dest == PSUM_DEST_SPILL) begin
              if (channel_passes > 1 && inner < channel_passes - 1 &&
                  placement.dest == PSUM_DEST_POST)
                error($sformatf("cluster %0d sends a partial channel pass to post-processing", index
                      ));
              foreach (cluster_out[index*4096+p][j]) place(cluster_out[index*4096+p][j]);
            end
          end
        end
        spill_memory = spilled;
      end
    endfunction

    // Add the pair stream of another cluster lane by lane; coordinates must agree
    function void add_stream(int index, int pass, int other, string what);
      if (cluster_out[index*4096+pass].size() != cluster_out[other*4096+pass].size()) begin
        error($sformatf(
              "cluster %0d pass %0d: %s stream of %0d pairs against %0d",
              index,
              pass,
              what,
              cluster_out[other*4096+pass].size(),
              cluster_out[index*4096+pass].size()
              ));
        return;
      end
      foreach (cluster_out[index*4096+pass][j]) begin
        add_pair(cluster_out[index*4096+pass][j], cluster_out[other*4096+pass][j], index, what);
      end
    endfunction

    function void add_pair(ref hn_map_pair_t pair, input hn_map_pair_t other, input int index,
                           input string what);
      if (pair.channel != other.channel || pair.row != other.row || pair.col != other.col ||
          pair.valid != other.valid) begin
        error($sformatf(
              "cluster %0d %s pair at channel %0d row %0d col %0d meets channel %0d row %0d col %0d",
              index,
              what,
              pair.channel,
              pair.row,
              pair.col,
              other.channel,
              other.row,
              other.col
              ));
      end
      for (int lane = 0; lane < 2; lane++) pair.value[lane] += other.value[lane];
    endfunction

    // Place a finished pair at its output positions
    function void place(hn_map_pair_t pair);
      for (int lane = 0; lane < 2; lane++) begin
        longint key;
        if (!pair.valid[lane]) continue;
        if (pair.row < 0 || pair.col < 0) begin
          error($sformatf("output at row %0d col %0d outside the tile", pair.row, pair.col));
          continue;
        end
        key = ((pair.row * longint'(layer.out_width) + pair.col) << 16) + pair.channel + lane;
        produced[key] = pair.value[lane];
        produced_count[key] = produced_count.exists(key) ? produced_count[key] + 1 : 1;
      end
    endfunction

    // Every output must be produced exactly once with the model's accumulator
    function int compare(ref int acc[], input int out_height, input int out_width,
                         input int out_channels);
      int height;
      int width;
      if (refused != 0) return errors;
      height = int'(layer.out_height);
      width  = int'(layer.out_width);
      for (int pixel = 0; pixel < height * width; pixel++) begin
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
        if (key >> 16 >= height * width)
          error($sformatf("output at pixel %0d outside the tile", key >> 16));
        else if ((key & 16'hFFFF) >= (out_channels + 7) / 8 * 8)
          error($sformatf("output channel %0d outside the output groups", key & 16'hFFFF));
      end
      return errors;
    endfunction
  endclass

endpackage
