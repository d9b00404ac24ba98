// Command processor validation rules testbench

module tb_hn_cmd_rules;

  import hn_pkg::*;
  import hn_cmd_pkg::*;

  localparam int MeshDim = 4;
  localparam int Clusters = MeshDim * MeshDim;
  localparam int RandomCases = 400;
  localparam int VerdictLimit = 700;
  localparam int FieldGather = 18;
  localparam int GatherWords = 8;
  localparam int RunProductsMax = 64;

  // Features this build still refuses with FIELD_UNSUPPORTED
  localparam bit RefuseChain = 0;
  localparam bit RefuseSpill = 0;
  localparam bit RefuseReload = 0;
  localparam bit RefuseFmaps = 0;
  localparam bit RefusePool = 0;

  typedef logic [DESC_BYTES*8-1:0] desc_bits_t;

  logic clk;
  logic rst_n;

  // Decoder ports
  logic [SLOTS-1:0] slot_fetching;
  hn_desc_flags_t [SLOTS-1:0] head_flags;
  logic [SLOTS-1:0][DESC_BEATS-1:0] beat_arrived;
  logic early_clusters;
  logic [SB_REGIONS-1:0] early_regions;
  logic config_free;
  logic read_valid;
  logic [DESC_RAM_ADDR_W-1:0] read_addr;
  logic [AXI_DATA_W-1:0] ram_data;
  logic capture_valid;
  logic [DESC_BEAT_W-1:0] capture_beat;
  logic [AXI_DATA_W-1:0] capture_data;
  hn_layer_t layer;
  hn_mapping_t mapping;
  hn_placement_t [MAX_CLUSTERS-1:0] placements;
  logic verdict_valid;
  logic [SLOT_W-1:0] verdict_slot;
  logic verdict_legal;
  hn_fault_field_e verdict_field;
  hn_cmd_summary_t verdict_summary;
  logic [SB_REGIONS-1:0] verdict_used;
  logic decode_busy;

  // Configuration outputs, unused here
  logic [Clusters-1:0] cluster_cfg_valid;
  hn_cluster_cfg_t [Clusters-1:0] cluster_cfg;
  logic act_cfg_valid;
  hn_mesh_cfg_t act_cfg;
  logic weight_cfg_valid;
  hn_mesh_cfg_t weight_cfg;
  logic feeder_cfg_valid;
  hn_feeder_cfg_t feeder_cfg;
  logic wpath_cfg_valid;
  hn_wpath_cfg_t wpath_cfg;
  logic post_cfg_valid;
  hn_post_cfg_t post_cfg;
  logic psum_cfg_valid;
  hn_psum_cfg_t psum_cfg;
  hn_cmd_take_t [ECC_SOURCES-1:0] layer_take;

  hn_cmd_decode #(
      .MESH_DIM(MeshDim)
  ) u_decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (1'b0),
      .restart_slot      ('0),
      .slot_fetching     (slot_fetching),
      .slot_blocked      ('0),
      .head_arrived      ('1),
      .head_flags        (head_flags),
      .beat_arrived      (beat_arrived),
      .config_free       (config_free),
      .read_valid        (read_valid),
      .read_addr         (read_addr),
      .read_grant        (read_valid),
      .ram_data_valid    (1'b0),
      .ram_data_for_issue(1'b0),
      .ram_data          (ram_data),
      .capture_valid     (capture_valid),
      .capture_beat      (capture_beat),
      .capture_data      (capture_data),
      .layer             (layer),
      .mapping           (mapping),
      .placements        (placements),
      .verdict_valid     (verdict_valid),
      .verdict_slot      (verdict_slot),
      .verdict_legal     (verdict_legal),
      .verdict_field     (verdict_field),
      .verdict_summary   (verdict_summary),
      .verdict_used      (verdict_used),
      .busy              (decode_busy),
      .early_clusters    (early_clusters),
      .early_regions     (early_regions)
  );

  hn_cmd_config #(
      .MESH_DIM(MeshDim)
  ) u_config (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (1'b0),
      .capture_valid            (capture_valid),
      .capture_beat             (capture_beat),
      .capture_data             (capture_data),
      .commit                   (1'b0),
      .commit_slot              ('0),
      .commit_weight_bytes      ('0),
      .discard                  (1'b0),
      .discard_weight_bytes     ('0),
      .feeder_handover          (1'b0),
      .config_free              (config_free),
      .layer                    (layer),
      .mapping                  (mapping),
      .placements               (placements),
      .cmd_cluster_cfg_valid    (cluster_cfg_valid),
      .cluster_cmd_cfg_ready    ('1),
      .cmd_cluster_cfg          (cluster_cfg),
      .cmd_act_mesh_cfg_valid   (act_cfg_valid),
      .act_mesh_cmd_cfg_ready   (1'b1),
      .cmd_act_mesh_cfg         (act_cfg),
      .cmd_weight_mesh_cfg_valid(weight_cfg_valid),
      .weight_mesh_cmd_cfg_ready(1'b1),
      .cmd_weight_mesh_cfg      (weight_cfg),
      .cmd_feeder_cfg_valid     (feeder_cfg_valid),
      .feeder_cmd_cfg_ready     (1'b1),
      .cmd_feeder_cfg           (feeder_cfg),
      .cmd_wpath_cfg_valid      (wpath_cfg_valid),
      .wpath_cmd_cfg_ready      (1'b1),
      .cmd_wpath_cfg            (wpath_cfg),
      .cmd_post_cfg_valid       (post_cfg_valid),
      .post_cmd_cfg_ready       (1'b1),
      .cmd_post_cfg             (post_cfg),
      .cmd_psum_cfg_valid       (psum_cfg_valid),
      .psum_cmd_cfg_ready       (1'b1),
      .cmd_psum_cfg             (psum_cfg),
      .feeder_layer_take        (layer_take[ECC_FEEDER]),
      .psum_layer_take          (layer_take[ECC_PSUM]),
      .post_layer_take          (layer_take[ECC_POST])
  );

  // Descriptor store with the two-cycle read of the real one
  logic [AXI_DATA_W-1:0] store[DESC_RAM_ROWS];
  logic [DESC_RAM_ADDR_W-1:0] read_addr_q1;
  logic [DESC_RAM_ADDR_W-1:0] read_addr_q2;

  always_ff @(posedge clk) begin
    read_addr_q1 <= read_addr;
    read_addr_q2 <= read_addr_q1;
  end

  assign ram_data = store[read_addr_q2];

  // Landing of the four bursts of a descriptor, one beat a cycle from the offer: all at once, in
  // burst order, routes and programs ahead of the layer, reversed, or interleaved at random
  localparam int Landings = 5;
  localparam int BurstBeats = DESC_BEATS / 4;

  int landing;
  int land_cycle  [DESC_BEATS];
  int offer_cycle;
  int cycle;
  int landings_run[  Landings];

  task automatic plan_landing(int kind);
    int order[4];
    int next[4];
    int slot_cycle;
    landing = kind;
    case (kind)
      1: order = '{0, 1, 2, 3};
      2: order = '{0, 3, 2, 1};
      3: order = '{3, 2, 1, 0};
      default: order = '{0, 1, 2, 3};
    endcase
    for (int burst = 0; burst < 4; burst++) begin
      for (int beat = 0; beat < BurstBeats; beat++) begin
        land_cycle[order[burst]*BurstBeats+beat] = (kind == 0) ? 0 : burst * BurstBeats + beat + 1;
      end
    end

    // Interleave beat by beat, keeping the beat order inside each burst
    if (kind == 4) begin
      next = '{0, 0, 0, 0};
      slot_cycle = 1;
      while (slot_cycle <= DESC_BEATS) begin
        int burst;
        burst = $urandom_range(0, 3);
        if (next[burst] < BurstBeats) begin
          land_cycle[burst*BurstBeats+next[burst]] = slot_cycle;
          next[burst]++;
          slot_cycle++;
        end
      end
    end
    landings_run[kind]++;
  endtask

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always_comb begin
    beat_arrived = '1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int beat = 0; beat < DESC_BEATS; beat++) begin
        beat_arrived[slot][beat] = (cycle - offer_cycle) >= land_cycle[beat];
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int passed;
  int failed;
  int case_number;
  int longest_verdict;
  int last_verdict;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_hn_cmd_rules: FAIL %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor pieces
  // ---------------------------------------------------------------------------

  typedef struct {
    hn_desc_flags_t flags;
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_placement_t placements[MAX_CLUSTERS];
    hn_route_t act_routes[MAX_CLUSTERS];
    hn_route_t weight_routes[MAX_CLUSTERS];
    hn_feeder_prog_t feeders[MAX_FEEDERS];
  } desc_t;

  function automatic hn_region_t region(int first_bank, int bank_log2, int base_row, int rows);
    /* verilator no_inline_task */
    hn_region_t result;
    result = '0;
    result.first_bank = 3'(first_bank);
    result.bank_log2 = 2'(bank_log2);
    result.base_row = 11'(base_row);
    result.row_count = 12'(rows);
    return result;
  endfunction

  function automatic hn_xfer_t xfer(longint address, hn_region_t target, int run_bytes, int count1,
                                    int count2);
    /* verilator no_inline_task */
    hn_xfer_t result;
    result = '0;
    result.address = 64'(address);
    result.region = target;
    result.run_bytes = 16'(run_bytes);
    result.count1 = 16'(count1);
    result.count2 = 16'(count2);
    result.count3 = 16'd1;
    result.stride1 = 32'(run_bytes);
    result.stride2 = 32'(run_bytes * count1);
    return result;
  endfunction

  // One 1x1 layer of 4x4 pixels and 64 channels in cluster 0
  function automatic desc_t base_desc();
    /* verilator no_inline_task */
    desc_t desc;
    desc.flags = '0;
    desc.flags.magic = DESC_MAGIC;
    desc.flags.compute = 1'b1;
    desc.flags.weights = 1'b1;
    desc.layer = '0;
    desc.layer.in_height = 16'd4;
    desc.layer.in_width = 16'd4;
    desc.layer.in_channels = 16'd8;
    desc.layer.out_channels = 16'd64;
    desc.layer.out_height = 16'd4;
    desc.layer.out_width = 16'd4;
    desc.layer.kind = LAYER_CONV;
    desc.layer.filter_rows = 8'd1;
    desc.layer.filter_cols = 8'd1;
    desc.layer.stride = 8'd1;
    desc.layer.input_region = region(0, 3, 0, 16);
    desc.layer.output_region = region(0, 3, 200, 64);
    desc.layer.param_region = region(0, 3, 100, 16);
    desc.layer.spill_region = region(0, 3, 400, 256);
    desc.mapping = '0;
    desc.mapping.filters = 8'd8;
    desc.mapping.channels_per_flit = 8'd8;
    desc.mapping.fmaps = 8'd1;
    desc.mapping.outputs_per_pass = 16'd4;
    desc.mapping.passes = 16'd1;
    desc.mapping.chain_start_rows = 8'd1;
    desc.mapping.chain_end_rows = 8'd1;
    desc.mapping.cluster_enable = 16'h0001;
    desc.mapping.pe_row_enable = 8'd1;
    desc.mapping.pe_col_enable = 8'd1;
    for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      desc.placements[cluster] = '0;
      desc.act_routes[cluster] = '0;
      desc.weight_routes[cluster] = '0;
    end
    for (int feeder = 0; feeder < MAX_FEEDERS; feeder++) begin
      desc.feeders[feeder] = '0;
    end
    desc.feeders[0].enable = 1'b1;
    desc.feeders[0].count0 = 16'd1;
    desc.feeders[0].count1 = 16'd4;
    desc.feeders[0].count2 = 16'd4;
    desc.feeders[0].count3 = 16'd1;
    return desc;
  endfunction

  function automatic desc_bits_t pack(desc_t desc);
    /* verilator no_inline_task */
    desc_bits_t bits;
    bits = '0;
    bits[DESC_OFF_WEIGHT_ADDR*8+:64] = 64'h4_0000;
    bits[DESC_OFF_WEIGHT_BYTES*8+:32] = 32'd256;
    bits[DESC_OFF_FLAGS*8+:32] = desc.flags;
    bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)] = desc.layer;
    bits[DESC_OFF_MAPPING*8+:$bits(hn_mapping_t)] = desc.mapping;
    for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      bits[(DESC_OFF_PLACEMENT+cluster*DESC_PLACEMENT_BYTES)*8+:32] = desc.placements[cluster];
      bits[(DESC_OFF_ACT_ROUTES+cluster*DESC_ROUTE_BYTES)*8+:32] = desc.act_routes[cluster];
      bits[(DESC_OFF_WEIGHT_ROUTES+cluster*DESC_ROUTE_BYTES)*8+:32] = desc.weight_routes[cluster];
    end
    for (int feeder = 0; feeder < MAX_FEEDERS; feeder++) begin
      bits[(DESC_OFF_FEEDERS+feeder*DESC_FEEDER_BYTES)*8+:$bits(hn_feeder_prog_t)] =
          desc.feeders[feeder];
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, from the legality rules of the specification
  // ---------------------------------------------------------------------------

  function automatic int formula_value(hn_formula_t formula, int lrow, int lcol);
    /* verilator no_inline_task */
    int row_term;
    int col_term;
    row_term = ((lrow % 256) >> (formula.row_shift % 8)) & int'(formula.row_mask);
    col_term = ((lcol % 256) >> (formula.col_shift % 8)) & int'(formula.col_mask);
    return (row_term * int'(formula.row_mult) + col_term * int'(formula.col_mult) +
            int'(formula.offset)) % 65536;
  endfunction

  function automatic bit enabled(desc_t desc, int cluster);
    /* verilator no_inline_task */
    return desc.mapping.cluster_enable[cluster] && (cluster / 4 < MeshDim) &&
        (cluster % 4 < MeshDim);
  endfunction

  function automatic bit pe_enabled(desc_t desc, int pr, int pc);
    /* verilator no_inline_task */
    return desc.mapping.pe_row_enable[pr] && desc.mapping.pe_col_enable[pc];
  endfunction

  function automatic int psums_per_pixel(desc_t desc);
    /* verilator no_inline_task */
    int groups;
    groups = 1 << desc.mapping.group_log2;
    if (desc.layer.kind == LAYER_DEPTHWISE) return int'(desc.mapping.channels_per_flit) * groups;
    return int'(desc.mapping.filters);
  endfunction

  function automatic int output_passes(desc_t desc);
    /* verilator no_inline_task */
    int channel_passes;
    channel_passes = (desc.mapping.channel_passes == 0) ? 1 : int'(desc.mapping.channel_passes);
    return int'(desc.mapping.passes) / channel_passes;
  endfunction

  // Ports of a cluster on which an enabled PE listens: activation local0, local1, weight local0
  function automatic bit [2:0] listeners(desc_t desc, int cluster);
    /* verilator no_inline_task */
    bit [2:0] ports;
    ports = '0;
    if (!enabled(desc, cluster)) return ports;
    for (int pr = 0; pr < 4; pr++) begin
      for (int pc = 0; pc < 4; pc++) begin
        int port;
        if (!pe_enabled(desc, pr, pc)) continue;
        port = formula_value(
            desc.mapping.act_port,
            int'(desc.placements[cluster].lrow) + pr,
            int'(desc.placements[cluster].lcol) + pc
        ) % 2;
        ports[port] = 1;
        ports[2] = 1;
      end
    end
    return ports;
  endfunction

  // Longest vertical PE chain, in enabled rows
  function automatic int chain_rows(desc_t desc);
    /* verilator no_inline_task */
    int length;
    int longest;
    length  = 0;
    longest = 0;
    for (int row = 0; row < 4; row++) begin
      if (desc.mapping.chain_start_rows[row]) length = 0;
      if (desc.mapping.pe_row_enable[row]) length++;
      if (desc.mapping.chain_end_rows[row]) begin
        if (length > longest) longest = length;
        length = 0;
      end
    end
    return longest;
  endfunction

  // Products one psum sums before it leaves the cluster
  function automatic int run_products(desc_t desc);
    /* verilator no_inline_task */
    int products;
    if (desc.layer.kind == LAYER_DEPTHWISE) begin
      products = int'(desc.layer.filter_cols);
    end else begin
      products = int'(desc.layer.filter_cols) * int'(desc.mapping.channels_per_flit) *
          (1 << desc.mapping.group_log2);
    end
    return products * chain_rows(desc);
  endfunction

  function automatic bit dest_is(desc_t desc, int row, int col, hn_psum_dest_e dest);
    /* verilator no_inline_task */
    if ((row >= 4) || (col >= 4)) return 0;
    return enabled(desc, row * 4 + col) && (desc.placements[row*4+col].dest == dest);
  endfunction

  // Output channel, row and column identifiers of one PE
  function automatic longint chain_ids(desc_t desc, int cluster, int pr, int pc);
    /* verilator no_inline_task */
    int lrow;
    int lcol;
    lrow = int'(desc.placements[cluster].lrow) + pr;
    lcol = int'(desc.placements[cluster].lcol) + pc;
    return (longint'(formula_value(
        desc.mapping.out_ch, lrow, lcol
    )) << 32) | (longint'(formula_value(
        desc.mapping.out_row, lrow, lcol
    )) << 16) | longint'(formula_value(
        desc.mapping.out_col, lrow, lcol
    ));
  endfunction

  function automatic bit psum_routes_bad(desc_t desc);
    /* verilator no_inline_task */
    int channel_passes;
    bit spills;
    channel_passes = (desc.mapping.channel_passes == 0) ? 1 : int'(desc.mapping.channel_passes);
    spills = 0;
    if ((int'(desc.mapping.passes) % channel_passes) != 0) return 1;
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        int cluster;
        cluster = row * 4 + col;
        if (!enabled(desc, cluster)) continue;
        if (dest_is(desc, row, col, PSUM_DEST_CHAIN)) begin
          if ((row + 1 >= MeshDim) || !enabled(
                  desc, cluster + 4
              ) || !desc.placements[cluster+4].chain_in)
            return 1;
        end
        if (desc.placements[cluster].chain_in) begin
          if ((row == 0) || !dest_is(desc, row - 1, col, PSUM_DEST_CHAIN)) return 1;
        end
        if (dest_is(desc, row, col, PSUM_DEST_CHAIN) && (row + 1 < MeshDim)) begin
          for (int pr = 0; pr < 4; pr++) begin
            for (int pc = 0; pc < 4; pc++) begin
              if (!pe_enabled(desc, pr, pc) || !desc.mapping.chain_end_rows[pr]) continue;
              if ((chain_ids(desc, cluster, pr, pc) != chain_ids(desc, cluster + 4, pr, pc))) begin
                return 1;
              end
            end
          end
        end
        if (dest_is(desc, row, col, PSUM_DEST_SPILL)) begin
          int reloaders;
          int above;
          spills = 1;
          reloaders = int'(desc.placements[cluster].reload_in);
          above = row - 1;
          while ((above >= 0) && dest_is(
              desc, above, col, PSUM_DEST_CHAIN
          )) begin
            if (desc.placements[above*4+col].reload_in) reloaders++;
            above--;
          end
          if (reloaders != 1) return 1;
        end
        if (desc.placements[cluster].reload_in) begin
          int below;
          if (channel_passes < 2) return 1;
          below = row;
          while ((below < 4) && dest_is(desc, below, col, PSUM_DEST_CHAIN)) below++;
          if (!dest_is(desc, below, col, PSUM_DEST_SPILL)) return 1;
        end
      end
    end
    return spills && (channel_passes < 2);
  endfunction

  function automatic bit spill_region_bad(desc_t desc);
    /* verilator no_inline_task */
    int last_spiller;
    bit used;
    int ends;
    int half;
    longint pass_pairs;
    hn_region_t spill;
    used = 0;
    last_spiller = -1;
    for (int cluster = 0; cluster < 16; cluster++) begin
      if (!enabled(desc, cluster)) continue;
      if (desc.placements[cluster].dest == PSUM_DEST_SPILL) begin
        used = 1;
        last_spiller = cluster;
      end
      if (desc.placements[cluster].reload_in) used = 1;
    end
    if (!used) return 0;
    spill = desc.layer.spill_region;
    if ((spill.first_bank % (1 << spill.bank_log2)) != 0) return 1;
    if ((spill.row_count == 0) || (int'(spill.base_row) + int'(spill.row_count) > GB_ROWS) ||
        (spill.reserved != 0))
      return 1;
    ends = 0;
    for (int pr = 0; pr < 4; pr++) begin
      for (int pc = 0; pc < 4; pc++) begin
        if (pe_enabled(desc, pr, pc) && desc.mapping.chain_end_rows[pr]) ends++;
      end
    end
    half = (psums_per_pixel(desc) + 1) / 2;
    pass_pairs = longint'(desc.mapping.outputs_per_pass) * longint'(ends) *
        longint'(desc.mapping.fmaps) * longint'(half);
    if (pass_pairs != longint'(desc.mapping.spill_words)) return 1;
    return longint'(last_spiller) * longint'(desc.mapping.spill_words) +
        longint'(desc.mapping.spill_words) >
        (longint'(spill.row_count) << spill.bank_log2);
  endfunction

  function automatic bit scratchpad_bad(desc_t desc);
    /* verilator no_inline_task */
    int groups;
    int q;
    int fmaps;
    int filters;
    int window;
    int weight_units;
    int padded;
    q = int'(desc.mapping.channels_per_flit);
    fmaps = int'(desc.mapping.fmaps);
    if ((q != 4) && (q != 8)) return 1;
    if (desc.mapping.group_log2 > 3) return 1;
    if ((fmaps != 1) && (fmaps != 2) && (fmaps != 4)) return 1;
    if ((desc.mapping.outputs_per_pass == 0) || (desc.mapping.passes == 0)) return 1;
    groups  = 1 << desc.mapping.group_log2;
    filters = psums_per_pixel(desc);
    if ((filters == 0) || (filters > 16)) return 1;
    window = int'(desc.layer.filter_cols) * q * groups;
    if (fmaps * window > PE_ACT_BYTES) return 1;
    if (fmaps * filters > PE_PSUM_ENTRIES) return 1;
    if (desc.layer.kind == LAYER_DEPTHWISE) begin
      weight_units = window;
    end else if (desc.layer.int4[0]) begin
      padded = (filters + 3) / 4 * 4;
      weight_units = window * padded;
    end else begin
      padded = (filters + 1) / 2 * 2;
      weight_units = window * padded;
    end
    return weight_units > (desc.layer.int4[0] ? 2 * PE_WEIGHT_BYTES : PE_WEIGHT_BYTES);
  endfunction

  // Inputs that any output of a router selects: west, east, north, south
  function automatic bit [3:0] route_takes(hn_route_t route);
    /* verilator no_inline_task */
    bit [3:0] takes;
    hn_route_sel_e select[6];
    select = '{route.north, route.south, route.east, route.west, route.local0, route.local1};
    takes  = '0;
    foreach (select[out]) begin
      if (select[out] == ROUTE_FROM_WEST) takes[0] = 1;
      if (select[out] == ROUTE_FROM_EAST) takes[1] = 1;
      if (select[out] == ROUTE_FROM_NORTH) takes[2] = 1;
      if (select[out] == ROUTE_FROM_SOUTH) takes[3] = 1;
    end
    return takes;
  endfunction

  // Both ends of every link agree, and each feeder sends exactly when its edge input is selected
  function automatic bit links_bad(desc_t desc);
    /* verilator no_inline_task */
    for (int network = 0; network < 2; network++) begin
      for (int row = 0; row < MeshDim; row++) begin
        for (int col = 0; col < MeshDim; col++) begin
          hn_route_t here;
          hn_route_t east;
          hn_route_t south;
          bit [3:0] here_takes;
          here = (network == 1) ? desc.weight_routes[row*4+col] : desc.act_routes[row*4+col];
          here_takes = route_takes(here);
          if (col + 1 < MeshDim) begin
            bit [3:0] east_takes;
            east = (network == 1) ? desc.weight_routes[row*4+col+1] : desc.act_routes[row*4+col+1];
            east_takes = route_takes(east);
            if ((here.east != ROUTE_NONE) != east_takes[0]) return 1;
            if ((east.west != ROUTE_NONE) != here_takes[1]) return 1;
          end
          if (row + 1 < MeshDim) begin
            bit [3:0] south_takes;
            south = (network == 1) ? desc.weight_routes[(row+1)*4+col] :
                desc.act_routes[(row+1)*4+col];
            south_takes = route_takes(south);
            if ((here.south != ROUTE_NONE) != south_takes[2]) return 1;
            if ((south.north != ROUTE_NONE) != here_takes[3]) return 1;
          end
        end
      end
    end
    for (int row = 0; row < MeshDim; row++) begin
      bit [3:0] west_edge;
      bit [3:0] east_edge;
      west_edge = route_takes(desc.act_routes[row*4]);
      east_edge = route_takes(desc.act_routes[row*4+MeshDim-1]);
      if (desc.feeders[row].enable != west_edge[0]) return 1;
      if (desc.feeders[4+row].enable != east_edge[1]) return 1;
    end
    return 0;
  endfunction

  function automatic bit route_bad(desc_t desc);
    /* verilator no_inline_task */
    for (int cluster = 0; cluster < 16; cluster++) begin
      bit [2:0] ports;
      ports = listeners(desc, cluster);
      if ((desc.act_routes[cluster].local0 != ROUTE_NONE) != ports[0]) return 1;
      if ((desc.act_routes[cluster].local1 != ROUTE_NONE) != ports[1]) return 1;
      if ((desc.weight_routes[cluster].local0 != ROUTE_NONE) != ports[2]) return 1;
    end
    return links_bad(desc) || psum_routes_bad(desc);
  endfunction

  // Every pass of every cluster that reaches post-processing, pixel by pixel
  function automatic bit [1:0] channel_rules_bad(desc_t desc);
    /* verilator no_inline_task */
    bit block_bad;
    bit group_bad;
    int filters;
    int fmaps;
    block_bad = 0;
    group_bad = 0;
    filters = psums_per_pixel(desc);
    fmaps = ((desc.mapping.fmaps == 2) || (desc.mapping.fmaps == 4)) ? int'(desc.mapping.fmaps) : 1;
    for (int pass = 0; pass < output_passes(desc); pass++) begin
      for (int cluster = 0; cluster < 16; cluster++) begin
        int lowest;
        int highest;
        int shared;
        bit [7:0] lanes[string];
        int producers[string];
        if (!enabled(desc, cluster)) continue;
        if ((desc.placements[cluster].dest != PSUM_DEST_POST) &&
            (desc.placements[cluster].dest != PSUM_DEST_SPILL))
          continue;
        lowest  = -1;
        highest = -1;
        for (int pr = 0; pr < 4; pr++) begin
          for (int pc = 0; pc < 4; pc++) begin
            int lrow;
            int lcol;
            int first;
            int row;
            int col;
            if (!pe_enabled(desc, pr, pc) || !desc.mapping.chain_end_rows[pr]) continue;
            lrow = int'(desc.placements[cluster].lrow) + pr;
            lcol = int'(desc.placements[cluster].lcol) + pc;
            first = formula_value(desc.mapping.out_ch, lrow, lcol) +
                pass * int'(desc.mapping.out_ch_pass_step);
            row = formula_value(desc.mapping.out_row, lrow, lcol);
            col = formula_value(desc.mapping.out_col, lrow, lcol);
            for (int channel = first; channel < first + filters; channel++) begin
              string key;
              key = $sformatf("%0d.%0d.%0d", row, col, channel / 8);
              if (!lanes.exists(key)) lanes[key] = '0;
              lanes[key][channel%8] = 1;
              if ((lowest < 0) || (channel < lowest)) lowest = channel;
              if (channel > highest) highest = channel;
            end

            // Count the producers of each word below out_channels, one per PE and fmap
            for (int fmap = 0; fmap < fmaps; fmap++) begin
              bit seen[string];
              for (int channel = first; channel < first + filters; channel++) begin
                string key;
                if (channel >= int'(desc.layer.out_channels)) continue;
                key = $sformatf(
                    "%0d.%0d.%0d",
                    row + pass * int'(desc.mapping.out_row_pass_step) +
                                    fmap * int'(desc.mapping.fmap_out_row_step),
                    col + pass * int'(desc.mapping.out_col_pass_step),
                    channel / 8
                );
                if (seen.exists(key)) continue;
                seen[key] = 1;
                if (!producers.exists(key)) producers[key] = 0;
                producers[key]++;
              end
            end
          end
        end
        shared = 0;
        foreach (producers[key]) if (producers[key] > 1) shared++;
        if ((desc.layer.pool_mode == POOL_NONE) && (shared > GatherWords)) group_bad = 1;
        if ((lowest >= 0) && ((lowest / 16) != (highest / 16))) block_bad = 1;
        foreach (lanes[key]) begin
          int row;
          int col;
          int group;
          void'($sscanf(key, "%d.%d.%d", row, col, group));
          for (int lane = 0; lane < 8; lane++) begin
            if (!lanes[key][lane] && (group * 8 + lane < int'(desc.layer.out_channels))) begin
              group_bad = 1;
            end
          end
        end
      end
    end
    return {group_bad, block_bad};
  endfunction

  // Word bounds of the reads of one feeder program, taps outside the tile excluded
  function automatic longint signed16(logic [15:0] value);
    /* verilator no_inline_task */
    return longint'($signed(value));
  endfunction

  function automatic longint lowest(longint left, longint right);
    /* verilator no_inline_task */
    return (left < right) ? left : right;
  endfunction

  function automatic longint highest(longint left, longint right);
    /* verilator no_inline_task */
    return (left > right) ? left : right;
  endfunction

  function automatic bit feeder_bad(desc_t desc, int index);
    /* verilator no_inline_task */
    hn_feeder_prog_t feeder_program;
    longint last_pass;
    longint x_first;
    longint x_last;
    longint y_first;
    longint y_last;
    longint origin;
    longint pass_words;
    longint low;
    longint high;
    longint low_word;
    feeder_program = desc.feeders[index];
    if (!feeder_program.enable) return 0;
    if ((index % 4) >= MeshDim) return 1;
    if ((feeder_program.count0 == 0) || (feeder_program.count1 == 0) || (feeder_program.count2 == 0) ||
        (feeder_program.count3 == 0))
      return 1;
    last_pass = longint'(feeder_program.count3) - 1;
    x_first = highest(
        0,
        signed16(
            feeder_program.x_start
        ) + lowest(
            0, last_pass * signed16(feeder_program.x_pass_step))
    );
    x_last = lowest(
        longint'(desc.layer.in_width) - 1,
        signed16(
            feeder_program.x_start
        ) + longint'(feeder_program.count1) - 1 + highest(
            0, last_pass * signed16(feeder_program.x_pass_step))
    );
    y_first = highest(
        0,
        signed16(
            feeder_program.y_start
        ) + lowest(
            0, last_pass * signed16(feeder_program.y_pass_step))
    );
    y_last = lowest(
        longint'(desc.layer.in_height) - 1,
        signed16(
            feeder_program.y_start
        ) + longint'(feeder_program.count2) - 1 + highest(
            0, last_pass * signed16(feeder_program.y_pass_step))
    );
    if ((x_first > x_last) || (y_first > y_last)) return 0;
    origin = signed16(feeder_program.base) -
        signed16(feeder_program.x_start) * signed16(feeder_program.stride1) -
        signed16(feeder_program.y_start) * signed16(feeder_program.stride2);
    pass_words = last_pass *
        (signed16(feeder_program.stride3) -
         signed16(feeder_program.x_pass_step) * signed16(feeder_program.stride1) -
         signed16(feeder_program.y_pass_step) * signed16(feeder_program.stride2));
    low = origin +
        lowest(0, (longint'(feeder_program.count0) - 1) * signed16(feeder_program.stride0)) +
        lowest(x_first * signed16(feeder_program.stride1), x_last * signed16(feeder_program.stride1)
        ) + lowest(y_first * signed16(feeder_program.stride2),
                   y_last * signed16(feeder_program.stride2)) + lowest(0, pass_words);
    high = origin + highest(
        0, (longint'(feeder_program.count0) - 1) * signed16(feeder_program.stride0)) + highest(
        x_first * signed16(feeder_program.stride1), x_last * signed16(feeder_program.stride1)) +
        highest(y_first * signed16(feeder_program.stride2),
                y_last * signed16(feeder_program.stride2)) + highest(0, pass_words);
    low_word = ((low % 65536) + 65536) % 65536;
    return (high - low >= 65536) || (low_word + high - low >= longint'(region_words(
        desc.layer.input_region
    )));
  endfunction

  // Feeder order against the PE look-ahead, as the command processor enforces it
  function automatic int look_ahead_positions(desc_t desc, bit repeating);
    /* verilator no_inline_task */
    int fmaps;
    int channels;
    int groups;
    int window;
    int filters;
    int padded;
    int stride;
    int look_ahead;
    fmaps = int'(desc.mapping.fmaps);
    channels = int'(desc.mapping.channels_per_flit);
    groups = 1 << int'(desc.mapping.group_log2);
    window = 16 / (fmaps * channels * groups);
    filters = (desc.layer.kind == LAYER_DEPTHWISE) ? channels * groups : int'(desc.mapping.filters);
    padded = (desc.layer.int4 != 0) ? (filters + 3) / 4 * 4 : (filters + 1) / 2 * 2;
    stride = int'(desc.layer.stride);
    look_ahead = ((fmaps * padded <= 8) ? 2 * stride : stride) + window;
    if (repeating) look_ahead -= int'(desc.layer.filter_cols);
    return (look_ahead < 0) ? 0 : look_ahead;
  endfunction

  function automatic bit program_order_bad(desc_t desc, hn_feeder_prog_t feeder_program);
    /* verilator no_inline_task */
    int counts[4];
    int row_loop;
    int col_loop;
    int row_width;
    int col_width;
    int outer;
    int flits;
    bit repeating;
    counts[0] = int'(feeder_program.count0);
    counts[1] = int'(feeder_program.count1);
    counts[2] = int'(feeder_program.count2);
    counts[3] = int'(feeder_program.count3);
    row_loop  = -1;
    col_loop  = -1;
    for (int loop = 0; loop < 4; loop++) begin
      if (counts[loop] <= 1) continue;
      if (!feeder_program.row_all && feeder_program.tag_row_select[loop]) begin
        if (row_loop >= 0) return 1;
        row_loop = loop;
      end
      if (!feeder_program.col_all && feeder_program.tag_col_select[loop]) begin
        if (col_loop >= 0) return 1;
        col_loop = loop;
      end
    end
    if (row_loop == 3) row_loop = -1;
    if (col_loop == 3) col_loop = -1;
    outer = (row_loop > col_loop) ? row_loop : col_loop;
    if (outer < 0) return 0;
    if ((row_loop >= 0 && counts[row_loop] > 256) || (col_loop >= 0 && counts[col_loop] > 256))
      return 1;
    repeating = 0;
    for (int loop = outer + 1; loop < 3; loop++) if (counts[loop] > 1) repeating = 1;
    row_width = (desc.mapping.act_row_match_shift > 8) ? 8 : int'(desc.mapping.act_row_match_shift);
    col_width = (desc.mapping.act_col_match_shift > 8) ? 8 : int'(desc.mapping.act_col_match_shift);
    flits = 1;
    for (int loop = 0; loop <= outer; loop++) begin
      int width;
      width = -1;
      if (loop == row_loop) width = row_width;
      if (loop == col_loop) width = (width < 0 || col_width < width) ? col_width : width;
      if (width < 0) flits *= counts[loop];
      else flits *= (counts[loop] < (1 << width)) ? counts[loop] : (1 << width);
    end
    if (flits > look_ahead_positions(
            desc, repeating
        ) * int'(desc.mapping.fmaps) * (1 << int'(desc.mapping.group_log2)))
      return 1;
    if (!repeating) return 0;

    // Every PE served must take as many flits as every other per iteration
    if (row_loop >= 0 && row_loop == col_loop && row_width > 0 && col_width > 0) return 1;
    for (int field = 0; field < 2; field++) begin
      int loop;
      int width;
      int base;
      loop  = (field == 0) ? row_loop : col_loop;
      width = (field == 0) ? row_width : col_width;
      base  = (field == 0) ? int'(feeder_program.tag_row_base) : int'(feeder_program.tag_col_base);
      if (loop < 0 || width == 0) continue;
      if ((base % (1 << width) == 0) && (counts[loop] % (1 << width) == 0)) continue;
      if ((base >> width) == ((base + counts[loop] - 1) >> width)) continue;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit order_bad(desc_t desc);
    /* verilator no_inline_task */
    for (int index = 0; index < MAX_FEEDERS; index++) begin
      if (desc.feeders[index].enable && program_order_bad(desc, desc.feeders[index])) return 1;
    end
    return 0;
  endfunction

  function automatic bit feeders_bad(desc_t desc);
    /* verilator no_inline_task */
    for (int index = 0; index < MAX_FEEDERS; index++) begin
      if (feeder_bad(desc, index)) return 1;
    end
    return 0;
  endfunction

  // Pooling windows and gather words of every output pass, value by value
  function automatic longint value_key(int x, int row, int col, int channel);
    /* verilator no_inline_task */
    return (longint'(x) << 48) | (longint'(row) << 32) | (longint'(col) << 16) | longint'(channel);
  endfunction

  function automatic bit [1:0] pool_rules_bad(desc_t desc);
    /* verilator no_inline_task */
    bit window_bad;
    bit gather_bad;
    int height;
    int width;
    int outputs;
    int fmaps;
    int filters;
    height = int'(desc.layer.out_height);
    width = int'(desc.layer.out_width);
    outputs = int'(desc.mapping.outputs_per_pass);
    fmaps = ((desc.mapping.fmaps == 2) || (desc.mapping.fmaps == 4)) ? int'(desc.mapping.fmaps) : 1;
    filters = psums_per_pixel(desc);
    if (desc.layer.pool_mode == POOL_NONE) return 2'b00;
    window_bad = (output_passes(desc) > 1) &&
        (desc.mapping.out_row_pass_step[0] || desc.mapping.out_col_pass_step[0]);
    gather_bad = 0;
    for (int pass = 0; pass < output_passes(desc); pass++) begin
      for (int cluster = 0; cluster < 16; cluster++) begin
        bit values[longint];
        bit words [longint];
        if (!enabled(desc, cluster)) continue;
        if ((desc.placements[cluster].dest != PSUM_DEST_POST) &&
            (desc.placements[cluster].dest != PSUM_DEST_SPILL))
          continue;
        for (int pr = 0; pr < 4; pr++) begin
          for (int pc = 0; pc < 4; pc++) begin
            int lrow;
            int lcol;
            int first;
            int row_first;
            int col_first;
            if (!pe_enabled(desc, pr, pc) || !desc.mapping.chain_end_rows[pr]) continue;
            lrow = int'(desc.placements[cluster].lrow) + pr;
            lcol = int'(desc.placements[cluster].lcol) + pc;
            first = formula_value(desc.mapping.out_ch, lrow, lcol) +
                pass * int'(desc.mapping.out_ch_pass_step);
            row_first = formula_value(desc.mapping.out_row, lrow, lcol) +
                pass * int'(desc.mapping.out_row_pass_step);
            col_first = formula_value(desc.mapping.out_col, lrow, lcol) +
                pass * int'(desc.mapping.out_col_pass_step);
            if ((col_first % 2) != 0) window_bad = 1;
            if (((outputs % 2) != 0) && ((col_first + outputs - 1 != width - 1) || ((width % 2) == 0)))
              window_bad = 1;
            for (int fmap = 0; fmap < fmaps; fmap++) begin
              int row;
              row = row_first + fmap * int'(desc.mapping.fmap_out_row_step);
              for (int x = 0; x < outputs; x++) begin
                if ((row >= height) || (col_first + x >= width)) window_bad = 1;
                for (int channel = first; channel < first + filters; channel++) begin
                  if (channel < int'(desc.layer.out_channels)) begin
                    values[value_key(x, row, col_first+x, channel)] = 1;
                  end
                end
              end
            end
          end
        end
        foreach (values[key]) begin
          int x;
          int row;
          int col;
          int channel;
          x = int'(key >> 48);
          row = int'((key >> 32) & 64'hffff);
          col = int'((key >> 16) & 64'hffff);
          channel = int'(key & 64'hffff);
          if ((row >= height / 2 * 2) || (col >= width / 2 * 2)) continue;
          if (!values.exists(value_key(x, row ^ 1, col, channel))) window_bad = 1;
          words[value_key(x/2, row/2, col/2, channel/8)] = 1;
        end
        for (int pair = 0; pair < (outputs + 1) / 2; pair++) begin
          int count;
          count = 0;
          foreach (words[key]) begin
            if (int'(key >> 48) == pair) count++;
          end
          if (count > GatherWords) gather_bad = 1;
        end
      end
    end
    return {gather_bad, window_bad};
  endfunction

  function automatic bit unsupported(desc_t desc);
    /* verilator no_inline_task */
    bit refuse;
    refuse = (RefuseFmaps && (desc.mapping.fmaps != 1)) ||
        (RefusePool && (desc.layer.pool_mode != POOL_NONE));
    for (int cluster = 0; cluster < 16; cluster++) begin
      if (!enabled(desc, cluster)) continue;
      refuse |= RefuseChain && ((desc.placements[cluster].dest == PSUM_DEST_CHAIN) ||
                                desc.placements[cluster].chain_in);
      refuse |= RefuseSpill && (desc.placements[cluster].dest == PSUM_DEST_SPILL);
      refuse |= RefuseReload && desc.placements[cluster].reload_in;
    end
    return refuse;
  endfunction

  // Lowest failing field, or 0 when legal
  function automatic int expected_field(desc_t desc);
    /* verilator no_inline_task */
    bit [1:0] channel_bad;
    bit [1:0] pool_bad;
    if (spill_region_bad(desc)) return int'(FIELD_REGION);
    if (scratchpad_bad(desc)) return int'(FIELD_SCRATCHPAD);
    if (route_bad(desc)) return int'(FIELD_ROUTE);
    channel_bad = channel_rules_bad(desc);
    if (channel_bad[0]) return int'(FIELD_CHANNEL_BLOCK);
    if (channel_bad[1]) return int'(FIELD_OUTPUT_GROUP);
    pool_bad = pool_rules_bad(desc);
    if (pool_bad[0]) return int'(FIELD_POOL_WINDOW);
    if (feeders_bad(desc)) return int'(FIELD_FEEDER);
    if (unsupported(desc)) return int'(FIELD_UNSUPPORTED);
    if (pool_bad[1]) return FieldGather;
    if (order_bad(desc)) return int'(FIELD_LOOK_AHEAD);
    return 0;
  endfunction

  // Route both networks as trees from the west input of router (0, 0): east along row 0 up to the
  // last column with a listener, then south down each column to its last listener
  function automatic desc_t route_to_listeners(desc_t desc);
    /* verilator no_inline_task */
    for (int network = 0; network < 2; network++) begin
      bit wants[16];
      int last_col;
      int last_row[4];
      last_col = -1;
      last_row = '{-1, -1, -1, -1};
      for (int cluster = 0; cluster < 16; cluster++) begin
        bit [2:0] ports;
        ports = listeners(desc, cluster);
        wants[cluster] = (network == 1) ? ports[2] : (ports[1:0] != '0);
        if (wants[cluster]) begin
          if (cluster % 4 > last_col) last_col = cluster % 4;
          if (cluster / 4 > last_row[cluster%4]) last_row[cluster%4] = cluster / 4;
        end
      end
      for (int cluster = 0; cluster < 16; cluster++) begin
        hn_route_t route;
        hn_route_sel_e tree_input;
        bit [2:0] ports;
        int row;
        int col;
        row = cluster / 4;
        col = cluster % 4;
        ports = listeners(desc, cluster);
        tree_input = (row == 0) ? ROUTE_FROM_WEST : ROUTE_FROM_NORTH;
        route = '0;
        if ((row == 0) && (col < last_col)) route.east = ROUTE_FROM_WEST;
        if (row < last_row[col]) route.south = tree_input;
        if (network == 1) begin
          route.local0 = ports[2] ? tree_input : ROUTE_NONE;
          desc.weight_routes[cluster] = route;
        end else begin
          route.local0 = ports[0] ? tree_input : ROUTE_NONE;
          route.local1 = ports[1] ? tree_input : ROUTE_NONE;
          desc.act_routes[cluster] = route;
        end
      end
    end
    return desc;
  endfunction

  // Feed the base layer's cluster 0 from the east feeder of row 0 instead of program 0
  function automatic desc_t feed_from_east(desc_t desc);
    /* verilator no_inline_task */
    desc.feeders[4] = desc.feeders[0];
    desc.feeders[0] = '0;
    for (int col = 1; col < 4; col++) begin
      desc.act_routes[col].west = ROUTE_FROM_EAST;
    end
    desc.act_routes[0].local0 = ROUTE_FROM_EAST;
    return desc;
  endfunction

  // Spill words of a cluster per channel pass, as the model counts them
  function automatic int pass_pairs(desc_t desc);
    /* verilator no_inline_task */
    int ends;
    ends = 0;
    for (int pr = 0; pr < 4; pr++) begin
      for (int pc = 0; pc < 4; pc++) begin
        if (pe_enabled(desc, pr, pc) && desc.mapping.chain_end_rows[pr]) ends++;
      end
    end
    return int'(desc.mapping.outputs_per_pass) * ends * int'(desc.mapping.fmaps) *
        ((psums_per_pixel(
        desc
    ) + 1) / 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Run one descriptor through the decoder
  // ---------------------------------------------------------------------------

  task automatic run_case(string name, desc_t desc, int expected = -1);
    desc_bits_t bits;
    int slot;
    int waited;
    int model;
    model = expected_field(desc);
    if ((expected >= 0) && (expected != model)) begin
      $display("tb_hn_cmd_rules: case %0d %s: model gives field %0d, the case expects %0d",
               case_number, name, model, expected);
      failed++;
    end
    bits = pack(desc);
    slot = case_number % SLOTS;
    for (int beat = 0; beat < DESC_BEATS; beat++) begin
      store[slot*DESC_BEATS+beat] = bits[beat*AXI_DATA_W+:AXI_DATA_W];
    end
    @(negedge clk);
    plan_landing(case_number % Landings);
    offer_cycle = cycle;
    head_flags[slot] = desc.flags;
    slot_fetching[slot] = 1'b1;
    waited = 0;
    while (!verdict_valid && (waited < VerdictLimit)) begin
      @(negedge clk);
      waited++;
    end
    slot_fetching[slot] = 1'b0;
    if (waited > longest_verdict) longest_verdict = waited;
    last_verdict = waited;
    check(verdict_valid && (int'(verdict_slot) == slot), $sformatf(
          "case %0d %s: verdict after %0d cycles", case_number, name, waited));
    if (verdict_valid) begin
      int field;
      field = verdict_legal ? 0 : int'(verdict_field);
      check(field == model, $sformatf(
            "case %0d %s: field %0d, expected %0d", case_number, name, field, model));
    end
    @(negedge clk);
    case_number++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases, each rule at its limit and one step past it
  // ---------------------------------------------------------------------------

  // Column of clusters 0, 4, 8 in a chain ending at cluster 8
  function automatic desc_t chain_desc(int length);
    /* verilator no_inline_task */
    desc_t desc;
    desc = base_desc();
    desc.mapping.cluster_enable = '0;
    for (int step = 0; step < length; step++) begin
      int cluster;
      cluster = step * 4;
      desc.mapping.cluster_enable[cluster] = 1'b1;
      desc.placements[cluster].dest = (step == length - 1) ? PSUM_DEST_POST : PSUM_DEST_CHAIN;
      desc.placements[cluster].chain_in = (step > 0);
    end
    return route_to_listeners(desc);
  endfunction

  // Channel passes with cluster 4 spilling and cluster 0 chained above it with reload
  function automatic desc_t spill_desc(int channel_passes);
    /* verilator no_inline_task */
    desc_t desc;
    desc = base_desc();
    desc.mapping.cluster_enable = 16'h0011;
    desc.mapping.channel_passes = 16'(channel_passes);
    desc.mapping.passes = 16'(channel_passes * 2);
    desc.placements[0].dest = PSUM_DEST_CHAIN;
    desc.placements[0].reload_in = 1'b1;
    desc.placements[4].dest = PSUM_DEST_SPILL;
    desc.placements[4].chain_in = 1'b1;
    desc = route_to_listeners(desc);
    desc.mapping.spill_words = 16'(pass_pairs(desc));
    return desc;
  endfunction

  // Field of a legal case that uses a feature, refused or not
  function automatic int feature(bit refused);
    return refused ? int'(FIELD_UNSUPPORTED) : 0;
  endfunction

  // Pooled 4x4 output in cluster 0: PE column c produces row c, and pass k adds two rows
  function automatic desc_t pool_desc();
    /* verilator no_inline_task */
    desc_t desc;
    desc = base_desc();
    desc.layer.pool_mode = POOL_MAX;
    desc.layer.out_channels = 16'd8;
    desc.mapping.pe_col_enable = 8'h3;
    desc.mapping.out_row.col_mask = 8'hff;
    desc.mapping.out_row.col_mult = 8'd1;
    desc.mapping.passes = 16'd2;
    desc.mapping.out_row_pass_step = 16'd2;
    return route_to_listeners(desc);
  endfunction

  // Pooled layer whose PEs each produce one whole window over two fmaps, one gather word a PE
  function automatic desc_t gather_desc(int pe_rows, int pe_cols);
    /* verilator no_inline_task */
    desc_t desc;
    desc = base_desc();
    desc.layer.pool_mode = POOL_AVG;
    desc.layer.out_channels = 16'd16;
    desc.layer.out_height = 16'd12;
    desc.mapping.fmaps = 8'd2;
    desc.mapping.fmap_out_row_step = 16'd1;
    desc.mapping.pe_row_enable = 8'((1 << pe_rows) - 1);
    desc.mapping.pe_col_enable = 8'((1 << pe_cols) - 1);
    desc.mapping.chain_start_rows = desc.mapping.pe_row_enable;
    desc.mapping.chain_end_rows = desc.mapping.pe_row_enable;
    desc.mapping.out_ch.row_mask = 8'd1;
    desc.mapping.out_ch.row_mult = 8'd8;
    desc.mapping.out_row.row_shift = 8'd1;
    desc.mapping.out_row.row_mask = 8'd1;
    desc.mapping.out_row.row_mult = 8'd6;
    desc.mapping.out_row.col_mask = 8'hff;
    desc.mapping.out_row.col_mult = 8'd2;
    return route_to_listeners(desc);
  endfunction

  // Words of eight channels, each completed by two neighbouring PE columns. PE (pr, pc) gives
  // channels 4 * (pc mod 2) of row pr + 4 * (pc / 2), and fmap 1 adds one row, so pe_rows of 3
  // cover rows 0 to 7 and pe_rows of 4 rows 0 to 8.
  function automatic desc_t shared_desc(int pe_rows);
    /* verilator no_inline_task */
    desc_t desc;
    desc = base_desc();
    desc.layer.out_channels = 16'd8;
    desc.layer.out_height = 16'd12;
    desc.mapping.filters = 8'd4;
    desc.mapping.fmaps = 8'd2;
    desc.mapping.fmap_out_row_step = 16'd1;
    desc.mapping.pe_row_enable = 8'((1 << pe_rows) - 1);
    desc.mapping.pe_col_enable = 8'hf;
    desc.mapping.chain_start_rows = desc.mapping.pe_row_enable;
    desc.mapping.chain_end_rows = desc.mapping.pe_row_enable;
    desc.mapping.out_ch.col_mask = 8'd1;
    desc.mapping.out_ch.col_mult = 8'd4;
    desc.mapping.out_row.row_mask = 8'hff;
    desc.mapping.out_row.row_mult = 8'd1;
    desc.mapping.out_row.col_shift = 8'd1;
    desc.mapping.out_row.col_mask = 8'd1;
    desc.mapping.out_row.col_mult = 8'd4;
    return route_to_listeners(desc);
  endfunction

  task automatic shared_cases();
    desc_t desc;
    $display("tb_hn_cmd_rules: shared output words");
    run_case("eight shared words", shared_desc(3), feature(RefuseFmaps));
    run_case("nine shared words", shared_desc(4), int'(FIELD_OUTPUT_GROUP));
    desc = shared_desc(4);
    desc.layer.out_channels = 16'd4;
    run_case("nine words, upper halves past out_channels", desc, feature(RefuseFmaps));
    desc = shared_desc(4);
    desc.mapping.fmaps = 8'd1;
    desc.mapping.passes = 16'd2;
    desc.mapping.out_row_pass_step = 16'd8;
    run_case("eight words in each of two passes", desc, 0);
    desc.layer.pool_mode = POOL_MAX;
    desc.mapping.fmaps   = 8'd2;
    desc.mapping.passes  = 16'd1;
    run_case("nine words of a pooled layer", desc, -1);
  endtask

  // Pooled 1x1 layer of eight channels in cluster 0 as the top-level pool tests lay it out:
  // PE row pr takes fmap rows from fmaps * pr, PE column pc the outputs columns from
  // outputs * pc, and the regions follow each other in eight banks
  function automatic desc_t top_pool_desc(hn_pool_mode_e mode, int pe_rows, int pe_cols, int fmaps,
                                          int outputs);
    /* verilator no_inline_task */
    desc_t desc;
    int height;
    int width;
    int input_rows;
    desc = base_desc();
    height = fmaps * pe_rows;
    width = pe_cols * outputs;
    input_rows = (height * width + 7) / 8;
    desc.layer.in_height = 16'(height);
    desc.layer.in_width = 16'(width);
    desc.layer.out_height = 16'(height);
    desc.layer.out_width = 16'(width);
    desc.layer.out_channels = 16'd8;
    desc.layer.act_mode = ACT_RELU;
    desc.layer.pool_mode = mode;
    desc.layer.input_region = region(0, 3, 0, input_rows);
    desc.layer.output_region = region(0, 3, input_rows, (height / 2 * width / 2 + 7) / 8);
    desc.layer.param_region =
        region(0, 3, input_rows + int'(desc.layer.output_region.row_count), 2);
    desc.mapping.fmaps = 8'(fmaps);
    desc.mapping.outputs_per_pass = 16'(outputs);
    desc.mapping.pe_row_enable = 8'((1 << pe_rows) - 1);
    desc.mapping.pe_col_enable = 8'((1 << pe_cols) - 1);
    desc.mapping.chain_start_rows = desc.mapping.pe_row_enable;
    desc.mapping.chain_end_rows = desc.mapping.pe_row_enable;
    desc.mapping.act_row.row_mask = 8'd3;
    desc.mapping.act_row.row_mult = 8'd1;
    desc.mapping.act_row.col_shift = 8'd2;
    desc.mapping.act_row.col_mask = 8'd3;
    desc.mapping.act_row.col_mult = 8'd1;
    desc.mapping.act_col.col_mask = 8'd3;
    desc.mapping.act_col.col_mult = 8'd1;
    desc.mapping.act_col_match_shift = 8'($clog2(outputs));
    desc.mapping.out_row.row_mask = 8'd3;
    desc.mapping.out_row.row_mult = 8'(fmaps);
    desc.mapping.out_row.col_shift = 8'd2;
    desc.mapping.out_row.col_mask = 8'd3;
    desc.mapping.out_row.col_mult = 8'(fmaps);
    desc.mapping.fmap_out_row_step = 16'd1;
    desc.mapping.out_col.col_mask = 8'd3;
    desc.mapping.out_col.col_mult = 8'(outputs);
    desc.placements[0].dest = PSUM_DEST_POST;
    desc.feeders[0].count0 = 16'(fmaps);
    desc.feeders[0].stride0 = 16'(width);
    desc.feeders[0].count1 = 16'(width);
    desc.feeders[0].stride1 = 16'd1;
    desc.feeders[0].count2 = 16'(pe_rows);
    desc.feeders[0].stride2 = 16'(fmaps * width);
    desc.feeders[0].tag_row_select = 8'b0100;
    desc.feeders[0].tag_col_select = 8'b0010;
    return route_to_listeners(desc);
  endfunction

  task automatic pool_cases();
    desc_t desc;
    $display("tb_hn_cmd_rules: pooled layers of the top-level tests");
    run_case("max pooling, two PE rows of four outputs", top_pool_desc(POOL_MAX, 2, 4, 1, 4), 0);
    run_case("average pooling, four PE rows of four outputs", top_pool_desc(POOL_AVG, 4, 2, 1, 4),
             0);
    run_case("average pooling at the gather limit", top_pool_desc(POOL_AVG, 2, 4, 2, 2), 0);

    // Each PE takes a whole row of outputs before the next PE row takes any, so outputs past the
    // look-ahead stop the feeder
    run_case("average pooling, four PE rows of eight outputs", top_pool_desc(POOL_AVG, 4, 2, 1, 8),
             int'(FIELD_LOOK_AHEAD));
    run_case("gather limit with four outputs of two fmaps", top_pool_desc(POOL_AVG, 2, 4, 2, 4),
             int'(FIELD_LOOK_AHEAD));
    run_case("average pooling past the gather limit", top_pool_desc(POOL_AVG, 3, 3, 2, 4),
             FieldGather);

    $display("tb_hn_cmd_rules: pooling windows");
    run_case("pooled rows from two PE columns", pool_desc(), feature(RefusePool));
    desc = pool_desc();
    desc.mapping.filters = 8'd16;
    desc.mapping.channels_per_flit = 8'd4;
    desc.layer.out_channels = 16'd16;
    run_case("pooled rows of 16 filters from two PE columns", desc, feature(RefusePool));
    desc = pool_desc();
    desc.layer.pool_mode = POOL_AVG;
    run_case("average pooling, rows from two PE columns", desc, feature(RefusePool));
    desc = pool_desc();
    desc.mapping.pe_col_enable = 8'h1;
    desc.mapping.fmaps = 8'd2;
    desc.mapping.fmap_out_row_step = 16'd1;
    desc = route_to_listeners(desc);
    run_case("pooled rows from two fmaps of one PE", desc, feature(RefusePool));
    desc.mapping.fmap_out_row_step = 16'd2;
    desc.mapping.passes = 16'd1;
    run_case("fmaps two rows apart", desc, int'(FIELD_POOL_WINDOW));
    desc = pool_desc();
    desc.mapping.pe_col_enable = 8'h1;
    desc.mapping.cluster_enable = 16'h0003;
    desc.placements[1].lcol = 8'd1;
    desc = route_to_listeners(desc);
    run_case("window rows from two clusters", desc, int'(FIELD_POOL_WINDOW));
    desc = pool_desc();
    desc.mapping.out_row.offset = 16'd1;
    desc.mapping.passes = 16'd1;
    run_case("window rows 1 and 2", desc, int'(FIELD_POOL_WINDOW));
    desc = pool_desc();
    desc.mapping.passes = 16'd3;
    run_case("third pass below the tile", desc, int'(FIELD_POOL_WINDOW));
    desc.layer.out_height = 16'd6;
    run_case("third pass on the last rows", desc, feature(RefusePool));
    desc.layer.out_height = 16'd5;
    run_case("third pass on the last rows, one row short", desc, int'(FIELD_POOL_WINDOW));
    desc = pool_desc();
    desc.mapping.out_row_pass_step = 16'd1;
    desc.layer.out_height = 16'd3;
    run_case("odd row step", desc, int'(FIELD_POOL_WINDOW));
    desc = pool_desc();
    desc.mapping.pe_col_enable = 8'h7;
    desc.mapping.passes = 16'd1;
    desc.layer.out_height = 16'd3;
    desc = route_to_listeners(desc);
    run_case("odd height, last row without a partner", desc, feature(RefusePool));
    desc.layer.out_height = 16'd4;
    run_case("even height, last row without a partner", desc, int'(FIELD_POOL_WINDOW));

    $display("tb_hn_cmd_rules: pooling columns");
    desc = pool_desc();
    desc.layer.out_width = 16'd6;
    desc.mapping.out_col.offset = 16'd1;
    run_case("odd column at the first pixel", desc, int'(FIELD_POOL_WINDOW));
    desc.mapping.out_col.offset = 16'd2;
    run_case("even column at the first pixel", desc, feature(RefusePool));
    desc.mapping.out_col.offset = 16'd3;
    desc.layer.out_width = 16'd7;
    run_case("odd first column on the last pixels of the tile", desc, int'(FIELD_POOL_WINDOW));
    desc = pool_desc();
    desc.layer.out_width = 16'd5;
    desc.mapping.outputs_per_pass = 16'd5;
    run_case("five pixels over an odd width of five", desc, feature(RefusePool));
    desc.mapping.outputs_per_pass = 16'd3;
    run_case("three pixels over an odd width of five", desc, int'(FIELD_POOL_WINDOW));
    desc.layer.out_width = 16'd4;
    desc.mapping.outputs_per_pass = 16'd5;
    run_case("five pixels over a width of four", desc, int'(FIELD_POOL_WINDOW));
    desc = pool_desc();
    desc.mapping.out_col_pass_step = 16'd2;
    desc.layer.out_width = 16'd6;
    run_case("column step of two, tile wide enough", desc, feature(RefusePool));
    desc.layer.out_width = 16'd5;
    run_case("column step of two, one column short", desc, int'(FIELD_POOL_WINDOW));
    desc.mapping.out_col_pass_step = 16'd3;
    desc.layer.out_width = 16'd8;
    run_case("odd column step", desc, int'(FIELD_POOL_WINDOW));

    $display("tb_hn_cmd_rules: gather table");
    run_case("eight gather words", gather_desc(2, 4), feature(RefusePool));
    run_case("nine gather words", gather_desc(3, 3),
             RefusePool ? int'(FIELD_UNSUPPORTED) : FieldGather);
    desc = gather_desc(3, 3);
    desc.layer.out_channels = 16'd8;
    run_case("nine PEs, eight words below out_channels", desc, feature(RefusePool));
    desc = gather_desc(2, 4);
    desc.mapping.filters = 8'd12;
    desc.layer.out_channels = 16'd12;
    run_case("twelve filters, groups shared by two PE rows", desc, -1);
  endtask

  // Tile reader over the 4x4 input of the base layer, in a 128-word region
  function automatic desc_t feeder_desc(int base);
    /* verilator no_inline_task */
    desc_t desc;
    desc = route_to_listeners(base_desc());
    desc.feeders[0].base = 16'(base);
    desc.feeders[0].stride1 = 16'd1;
    desc.feeders[0].stride2 = 16'd4;
    return desc;
  endfunction

  task automatic feeder_cases();
    desc_t desc;
    $display("tb_hn_cmd_rules: feeder reads");
    run_case("tile read from word 0", feeder_desc(0), 0);
    run_case("tile read ending on the last region word", feeder_desc(112), 0);
    run_case("tile read one word past the region", feeder_desc(113), int'(FIELD_FEEDER));
    desc = feeder_desc(-5);
    desc.feeders[0].x_start = -16'sd1;
    desc.feeders[0].y_start = -16'sd1;
    desc.feeders[0].count1 = 16'd6;
    desc.feeders[0].count2 = 16'd6;
    run_case("padded read from a negative base", desc, 0);
    desc.feeders[0].base = -16'sd6;
    run_case("padded read one word below the region", desc, int'(FIELD_FEEDER));
    desc.feeders[0].base   = -16'sd5;
    desc.feeders[0].count1 = 16'd200;
    desc.feeders[0].count2 = 16'd200;
    run_case("long padded walk, reads inside the tile", desc, 0);
    desc = feeder_desc(0);
    desc.feeders[0].count2 = 16'd2;
    desc.feeders[0].count3 = 16'd2;
    desc.feeders[0].y_pass_step = 16'd2;
    desc.feeders[0].stride3 = 16'd8;
    run_case("two passes of two rows", desc, 0);
    desc.feeders[0].stride3 = 16'd9;
    desc.feeders[0].base = 16'd111;
    run_case("pass stride one above the rows, at the region end", desc, 0);
    desc.feeders[0].base = 16'd112;
    run_case("pass stride one above the rows, one past", desc, int'(FIELD_FEEDER));
    desc = feeder_desc(3);
    desc.feeders[0].stride1 = -16'sd1;
    run_case("columns read backwards down to word 0", desc, 0);
    desc.feeders[0].base = 16'd2;
    run_case("columns read backwards one word below", desc, int'(FIELD_FEEDER));
    desc = feeder_desc(0);
    desc.feeders[0].count0 = 16'd2;
    desc.feeders[0].stride0 = 16'd64;
    desc.feeders[0].base = 16'd48;
    run_case("two channel groups up to the region end", desc, 0);
    desc.feeders[0].base = 16'd49;
    run_case("two channel groups one past", desc, int'(FIELD_FEEDER));
    desc = feeder_desc(0);
    desc.feeders[0].stride2 = 16'd30000;
    desc.feeders[0].stride1 = 16'd0;
    desc.feeders[0].base = 16'd0;
    run_case("row stride that wraps the index", desc, int'(FIELD_FEEDER));
    desc = feeder_desc(500);
    desc.feeders[0].x_start = 16'd4;
    run_case("walk wholly right of the tile reads nothing", desc, 0);
    desc = feeder_desc(0);
    desc.feeders[5] = desc.feeders[0];
    desc.feeders[5].base = 16'd200;
    desc.feeders[5].enable = 1'b0;
    run_case("east feeder of row 1 past the region, disabled", desc, 0);
    desc = feed_from_east(feeder_desc(0));
    run_case("east feeder of row 0 alone", desc, 0);
    desc.feeders[4].base = 16'd200;
    run_case("east feeder of row 0 past the region", desc, int'(FIELD_FEEDER));
    desc.feeders[4].base   = 16'd0;
    desc.feeders[4].count3 = 16'd0;
    run_case("east feeder with a zero count", desc, int'(FIELD_FEEDER));
  endtask

  // One 1x1 layer of 8 filters fed by program 0, whose counts and tag loops the case sets
  function automatic desc_t order_desc(int count0, int count1, int count2, bit [3:0] row_select,
                                       bit [3:0] col_select);
    /* verilator no_inline_task */
    desc_t desc;
    desc = route_to_listeners(base_desc());
    desc.feeders[0].count0 = 16'(count0);
    desc.feeders[0].count1 = 16'(count1);
    desc.feeders[0].count2 = 16'(count2);
    desc.feeders[0].tag_row_select = 8'(row_select);
    desc.feeders[0].tag_col_select = 8'(col_select);
    return desc;
  endfunction

  task automatic order_cases();
    desc_t desc;
    $display("tb_hn_cmd_rules: feeder order against the look-ahead");
    run_case("PEs walked inside the positions", order_desc(4, 8, 1, 4'b0000, 4'b0001), 0);
    run_case("PEs walked inside the positions and rows", order_desc(4, 8, 8, 4'b0000, 4'b0001), 0);
    run_case("four positions of one PE before the next", order_desc(4, 2, 1, 4'b0000, 4'b0010), 0);
    run_case("eight positions of one PE before the next", order_desc(8, 2, 1, 4'b0000, 4'b0010),
             int'(FIELD_LOOK_AHEAD));
    run_case("three flits of a PE per position, repeated", order_desc(3, 2, 4, 4'b0000, 4'b0010),
             0);
    run_case("four flits of a PE per position, repeated", order_desc(4, 2, 4, 4'b0000, 4'b0010),
             int'(FIELD_LOOK_AHEAD));
    run_case("whole rows, each to its own PEs", order_desc(1, 4, 4, 4'b0100, 4'b0000), 0);
    run_case("rows of five, each to its own PEs", order_desc(1, 5, 4, 4'b0100, 4'b0000),
             int'(FIELD_LOOK_AHEAD));
    run_case("rows and columns both select", order_desc(2, 2, 1, 4'b0001, 4'b0010), 0);
    run_case("row tag of two loops", order_desc(2, 2, 1, 4'b0011, 4'b0000), int'(FIELD_LOOK_AHEAD));
    desc = order_desc(2, 2, 1, 4'b0011, 4'b0000);
    desc.feeders[0].row_all = 1'b1;
    run_case("row tag of two loops, matched by every PE", desc, 0);
    desc = order_desc(2, 8, 1, 4'b1001, 4'b0000);
    desc.feeders[0].count3 = 16'd2;
    run_case("row tag of the channel and pass loops", desc, int'(FIELD_LOOK_AHEAD));
    desc = order_desc(1, 8, 1, 4'b1000, 4'b0001);
    desc.feeders[0].count3 = 16'd2;
    run_case("row tag of the pass loop alone", desc, 0);
    run_case("selecting loop of 256", order_desc(256, 1, 1, 4'b0000, 4'b0001), 0);
    run_case("selecting loop of 257", order_desc(257, 1, 1, 4'b0000, 4'b0001),
             int'(FIELD_LOOK_AHEAD));
    desc = order_desc(8, 2, 1, 4'b0000, 4'b0010);
    desc.feeders[5] = desc.feeders[0];
    desc.feeders[5].enable = 1'b0;
    desc.feeders[0].count0 = 16'd1;
    desc.feeders[0].count1 = 16'd1;
    desc.feeders[0].tag_col_select = 8'b0000;
    run_case("disabled program out of order", desc, 0);
    desc = feed_from_east(order_desc(1, 1, 1, 4'b0000, 4'b0000));
    desc.feeders[4].count0 = 16'd8;
    desc.feeders[4].count1 = 16'd2;
    desc.feeders[4].tag_col_select = 8'b0010;
    run_case("east program of row 0 out of order", desc, int'(FIELD_LOOK_AHEAD));

    // Match windows: a PE takes 2^shift tag values
    desc = order_desc(4, 8, 1, 4'b0000, 4'b0001);
    desc.mapping.act_col_match_shift = 8'd1;
    run_case("two of four column tags to a PE, inside the positions", desc, 0);
    desc.feeders[0].tag_col_base = 8'd1;
    run_case("column windows cut by the tag base", desc, int'(FIELD_LOOK_AHEAD));
    desc.feeders[0].tag_col_base = 8'd0;
    desc.feeders[0].count0 = 16'd3;
    run_case("column windows cut by the count", desc, int'(FIELD_LOOK_AHEAD));
    desc.feeders[0].count0 = 16'd8;
    desc.mapping.act_col_match_shift = 8'd2;
    run_case("four of eight column tags to a PE, past the limit", desc, int'(FIELD_LOOK_AHEAD));
    desc = order_desc(4, 2, 1, 4'b0000, 4'b0010);
    desc.mapping.act_col_match_shift = 8'd9;
    run_case("every column tag to every PE, one pass of eight", desc, int'(FIELD_LOOK_AHEAD));
    desc = order_desc(2, 8, 1, 4'b0001, 4'b0001);
    desc.mapping.act_row_match_shift = 8'd1;
    desc.mapping.act_col_match_shift = 8'd1;
    run_case("one loop in both tags, both windowed", desc, int'(FIELD_LOOK_AHEAD));
    desc.mapping.act_row_match_shift = 8'd0;
    run_case("one loop in both tags, one windowed", desc, 0);

    // Look-ahead of single-buffered psums and of stride 2
    desc = order_desc(3, 2, 1, 4'b0000, 4'b0010);
    desc.mapping.filters = 8'd12;
    desc.layer.out_channels = 16'd12;
    run_case("single-buffered psums, three positions a PE", desc, 0);
    desc.feeders[0].count0 = 16'd4;
    run_case("single-buffered psums, four positions a PE", desc, int'(FIELD_LOOK_AHEAD));
    desc = order_desc(6, 2, 1, 4'b0000, 4'b0010);
    desc.layer.stride = 8'd2;
    run_case("stride 2, six positions a PE", desc, 0);
    desc.feeders[0].count0 = 16'd7;
    run_case("stride 2, seven positions a PE", desc, int'(FIELD_LOOK_AHEAD));
  endtask

  task automatic directed_cases();
    desc_t desc;

    $display("tb_hn_cmd_rules: base layer");
    run_case("base", route_to_listeners(base_desc()), 0);
    $display("tb_hn_cmd_rules: base layer verdict %0d cycles after the slot was offered",
             last_verdict);

    $display("tb_hn_cmd_rules: listener rule");
    desc = route_to_listeners(base_desc());
    desc.act_routes[1].local0 = ROUTE_FROM_WEST;
    run_case("activation route to a cluster that is off", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.act_routes[0].local0 = ROUTE_NONE;
    run_case("activation listener without a route", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.act_routes[0].local1 = ROUTE_FROM_EAST;
    run_case("activation route to a port nobody listens on", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.weight_routes[0].local0 = ROUTE_NONE;
    run_case("weight listener without a route", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.weight_routes[5].local0 = ROUTE_FROM_NORTH;
    run_case("weight route to a cluster that is off", desc, int'(FIELD_ROUTE));
    desc = base_desc();
    desc.mapping.pe_col_enable = 8'h3;
    desc.mapping.filters = 8'd4;
    desc.mapping.out_ch.col_mask = 8'hff;
    desc.mapping.out_ch.col_mult = 8'd4;
    desc.mapping.act_port.col_mask = 8'hff;
    desc.mapping.act_port.col_mult = 8'd1;
    desc = route_to_listeners(desc);
    run_case("two PE columns on both activation ports", desc, 0);
    desc.act_routes[0].local1 = ROUTE_NONE;
    run_case("second activation port left without a route", desc, int'(FIELD_ROUTE));
    desc = base_desc();
    desc.mapping.cluster_enable = 16'h0003;
    desc.placements[1].lcol = 8'd1;
    desc.mapping.act_port.col_mask = 8'hff;
    desc.mapping.act_port.col_mult = 8'd1;
    desc.mapping.out_ch.col_mask = 8'hff;
    desc.mapping.out_ch.col_mult = 8'd8;
    desc = route_to_listeners(desc);
    run_case("interleaved clusters on the two activation ports", desc, 0);
    desc.act_routes[1].local0 = ROUTE_FROM_WEST;
    run_case("interleaved cluster given the other port too", desc, int'(FIELD_ROUTE));

    $display("tb_hn_cmd_rules: chains");
    run_case("chain of two", chain_desc(2), feature(RefuseChain));
    run_case("chain of three", chain_desc(3), feature(RefuseChain));
    desc = chain_desc(2);
    desc.placements[4].chain_in = 1'b0;
    run_case("chain without chain_in below", desc, int'(FIELD_ROUTE));
    desc = chain_desc(1);
    desc.placements[0].chain_in = 1'b1;
    run_case("chain_in on the top row", desc, int'(FIELD_ROUTE));
    desc = chain_desc(2);
    desc.mapping.cluster_enable[4] = 1'b0;
    desc = route_to_listeners(desc);
    run_case("chain into a cluster that is off", desc, int'(FIELD_ROUTE));
    desc = chain_desc(1);
    desc.mapping.cluster_enable = 16'h8000;
    desc.placements[15].dest = PSUM_DEST_CHAIN;
    desc = route_to_listeners(desc);
    run_case("chain off the bottom row", desc, int'(FIELD_ROUTE));
    desc = chain_desc(2);
    desc.mapping.cluster_enable = 16'h0021;
    desc.placements[5] = desc.placements[4];
    desc.placements[4] = '0;
    desc = route_to_listeners(desc);
    run_case("chain that changes column", desc, int'(FIELD_ROUTE));

    desc = chain_desc(2);
    desc.mapping.out_row.col_mask = 8'hff;
    desc.mapping.out_row.col_mult = 8'd1;
    run_case("chain of two on the same output rows", desc, 0);
    desc.placements[0].lcol = 8'd1;
    run_case("chain whose upper cluster produces the next row", desc, int'(FIELD_ROUTE));
    desc.placements[0].lcol = 8'd0;
    desc.placements[0].lrow = 8'd4;
    run_case("chain clusters apart in a position the outputs ignore", desc, 0);
    desc.mapping.out_ch.row_mask = 8'hff;
    desc.mapping.out_ch.row_mult = 8'd8;
    desc.layer.out_channels = 16'd64;
    run_case("chain clusters on different channel groups", desc, int'(FIELD_ROUTE));

    $display("tb_hn_cmd_rules: spill and reload");
    desc = spill_desc(2);
    desc.placements[0].reload_in = 1'b0;
    run_case("spill that no cluster reloads", desc, int'(FIELD_ROUTE));
    desc.placements[4].reload_in = 1'b1;
    run_case("spill reloaded by the spilling cluster", desc, 0);
    desc = spill_desc(2);
    desc.mapping.cluster_enable = 16'h0111;
    desc.placements[4].dest = PSUM_DEST_CHAIN;
    desc.placements[8].dest = PSUM_DEST_SPILL;
    desc.placements[8].chain_in = 1'b1;
    desc = route_to_listeners(desc);
    run_case("spill reloaded two clusters up its chain", desc, 0);
    desc.placements[0].reload_in = 1'b0;
    run_case("three-cluster chain with a spill no cluster reloads", desc, int'(FIELD_ROUTE));
    desc.placements[0].reload_in = 1'b1;
    desc.placements[4].reload_in = 1'b1;
    run_case("three-cluster chain with two reloading clusters", desc, int'(FIELD_ROUTE));
    desc = spill_desc(2);
    desc.placements[4].reload_in = 1'b1;
    run_case("spill reloaded by both clusters of its chain", desc, int'(FIELD_ROUTE));
    desc = spill_desc(2);
    desc.placements[0].dest = PSUM_DEST_SPILL;
    desc.placements[4].chain_in = 1'b0;
    desc.placements[4].reload_in = 1'b1;
    desc = route_to_listeners(desc);
    run_case("two one-cluster spilling chains in one column", desc, feature(RefuseSpill));
    desc = spill_desc(2);
    desc.mapping.cluster_enable = 16'h0033;
    desc.placements[1] = desc.placements[0];
    desc.placements[5] = desc.placements[4];
    desc = route_to_listeners(desc);
    run_case("two spilling chains side by side", desc, feature(RefuseSpill));
    run_case("spill over two channel passes", spill_desc(2), feature(RefuseSpill));
    run_case("spill over one channel pass", spill_desc(1), int'(FIELD_ROUTE));
    desc = spill_desc(2);
    desc.mapping.passes = 16'd5;
    run_case("passes not a multiple of the channel passes", desc, int'(FIELD_ROUTE));
    desc = spill_desc(3);
    desc.mapping.passes = 16'd9;
    run_case("passes three times the channel passes", desc, feature(RefuseSpill));
    desc = spill_desc(2);
    desc.placements[4].dest = PSUM_DEST_POST;
    run_case("reload with no spilling cluster at its chain end", desc, int'(FIELD_ROUTE));
    desc = spill_desc(2);
    desc.mapping.spill_words = desc.mapping.spill_words + 16'd1;
    run_case("spill words one above the pairs of a pass", desc, int'(FIELD_REGION));
    desc = spill_desc(2);
    desc.mapping.spill_words = desc.mapping.spill_words - 16'd1;
    run_case("spill words one below the pairs of a pass", desc, int'(FIELD_REGION));
    desc = spill_desc(2);
    desc.layer.spill_region = region(0, 0, 0, 5 * int'(desc.mapping.spill_words));
    run_case("spill region exactly full", desc, feature(RefuseSpill));
    desc.layer.spill_region = region(0, 0, 0, 5 * int'(desc.mapping.spill_words) - 1);
    run_case("spill region one word short", desc, int'(FIELD_REGION));
    desc = spill_desc(2);
    desc.layer.spill_region = region(1, 1, 0, 64);
    run_case("spill region misaligned", desc, int'(FIELD_REGION));
    desc = spill_desc(2);
    desc.mapping.pe_col_enable = 8'h3;
    desc.mapping.filters = 8'd3;
    desc.mapping.chain_start_rows = 8'h1;
    desc.mapping.chain_end_rows = 8'h2;
    desc.mapping.pe_row_enable = 8'h3;
    desc.mapping.out_ch.col_mask = 8'hff;
    desc.mapping.out_ch.col_mult = 8'd3;
    desc.layer.out_channels = 16'd6;
    desc = route_to_listeners(desc);
    desc.mapping.spill_words = 16'(pass_pairs(desc));
    run_case("spill words of odd filters on two columns", desc, feature(RefuseSpill));

    $display("tb_hn_cmd_rules: fmaps and scratchpad");
    desc = route_to_listeners(base_desc());
    desc.mapping.fmaps = 8'd2;
    run_case("two fmaps of 8 filters", desc, feature(RefuseFmaps));
    desc.mapping.fmaps = 8'd3;
    run_case("three fmaps", desc, int'(FIELD_SCRATCHPAD));
    desc.mapping.fmaps = 8'd4;
    desc.mapping.filters = 8'd4;
    desc.mapping.channels_per_flit = 8'd4;
    desc.layer.out_channels = 16'd4;
    run_case("four fmaps at the psum and window limits", desc, feature(RefuseFmaps));
    desc.mapping.filters = 8'd5;
    run_case("four fmaps, one psum too many", desc, int'(FIELD_SCRATCHPAD));
    desc.mapping.filters = 8'd4;
    desc.mapping.channels_per_flit = 8'd8;
    run_case("four fmaps, window of 32 bytes", desc, int'(FIELD_SCRATCHPAD));
    desc = route_to_listeners(base_desc());
    desc.mapping.fmaps = 8'd2;
    desc.layer.filter_cols = 8'd2;
    desc.layer.in_width = 16'd5;
    desc.mapping.channels_per_flit = 8'd4;
    run_case("two fmaps of two positions of 4 bytes", desc, feature(RefuseFmaps));
    desc.layer.filter_cols = 8'd3;
    desc.layer.in_width = 16'd6;
    run_case("two fmaps of three positions of 4 bytes", desc, int'(FIELD_SCRATCHPAD));

    // Field values past the largest legal one, which the look-ahead check also sees
    desc = route_to_listeners(base_desc());
    desc.mapping.filters = 8'd17;
    run_case("17 filters", desc, int'(FIELD_SCRATCHPAD));
    desc.mapping.filters = 8'd255;
    run_case("255 filters", desc, int'(FIELD_SCRATCHPAD));
    desc = route_to_listeners(base_desc());
    desc.mapping.group_log2 = 8'd5;
    run_case("group_log2 of 5", desc, int'(FIELD_SCRATCHPAD));
    desc.mapping.group_log2 = 8'd255;
    run_case("group_log2 of 255", desc, int'(FIELD_SCRATCHPAD));

    // The scratchpad bounds keep a chain at or below 64 products, so the run limit is checked
    // for agreement with the model on the largest windows only
    $display("tb_hn_cmd_rules: run limit");
    desc = base_desc();
    desc.mapping.channels_per_flit = 8'd8;
    desc.mapping.group_log2 = 8'd1;
    desc.mapping.filters = 8'd4;
    desc.layer.in_channels = 16'd16;
    desc.layer.out_channels = 16'd4;
    desc.mapping.pe_row_enable = 8'hf;
    desc.mapping.chain_start_rows = 8'h1;
    desc.mapping.chain_end_rows = 8'h8;
    desc = route_to_listeners(desc);
    run_case("16 products in one chain of four rows", desc, 0);
    desc.mapping.chain_start_rows = 8'h5;
    desc.mapping.chain_end_rows   = 8'ha;
    run_case("16 products in two chains of two rows", desc, 0);
    desc.mapping.group_log2 = 8'd2;
    desc.layer.in_channels  = 16'd32;
    run_case("32 products, one past the window", desc, int'(FIELD_SCRATCHPAD));
    desc = base_desc();
    desc.layer.kind = LAYER_DEPTHWISE;
    desc.layer.filter_cols = 8'd2;
    desc.layer.in_width = 16'd5;
    desc.mapping.channels_per_flit = 8'd8;
    desc.layer.in_channels = 16'd8;
    desc.layer.out_channels = 16'd8;
    desc.mapping.pe_row_enable = 8'hf;
    desc.mapping.chain_end_rows = 8'h8;
    desc = route_to_listeners(desc);
    run_case("depthwise window of two positions over four rows", desc, 0);

    $display("tb_hn_cmd_rules: output widths");
    for (int filters = 1; filters <= 12; filters++) begin
      desc = base_desc();
      desc.mapping.filters = 8'(filters);
      desc.layer.out_channels = 16'(filters);
      desc = route_to_listeners(desc);
      run_case($sformatf("%0d filters, all the layer's channels", filters), desc, 0);
      desc.layer.out_channels = 16'(filters + 1);
      run_case($sformatf("%0d filters, one channel short", filters), desc, -1);
    end
    desc = base_desc();
    desc.mapping.filters = 8'd6;
    desc.mapping.passes = 16'd16;
    desc.mapping.out_ch_pass_step = 16'd1;
    desc.layer.out_channels = 16'd6;
    desc = route_to_listeners(desc);
    run_case("odd step over sixteen passes", desc, -1);
    desc.mapping.passes = 16'd1;
    run_case("odd step in one pass", desc, 0);
    desc = base_desc();
    desc.mapping.filters = 8'd4;
    desc.mapping.pe_col_enable = 8'h3;
    desc.mapping.out_ch.col_mask = 8'hff;
    desc.mapping.out_ch.col_mult = 8'd4;
    desc.mapping.passes = 16'd3;
    desc.mapping.out_ch_pass_step = 16'd8;
    desc.layer.out_channels = 16'd20;
    desc = route_to_listeners(desc);
    run_case("third pass past out_channels by half a group", desc, 0);
    desc.layer.out_channels = 16'd21;
    run_case("third pass with one more channel", desc, 0);
    desc.mapping.filters = 8'd3;
    desc.layer.out_channels = 16'd23;
    run_case("three filters a column, last group short of one channel", desc,
             int'(FIELD_OUTPUT_GROUP));
    desc.layer.out_channels = 16'd3;
    run_case("three filters a column, gaps past out_channels", desc, 0);
    desc.mapping.filters = 8'd4;
    desc.layer.out_channels = 16'd8;
    desc.mapping.out_ch_pass_step = 16'd12;
    desc.mapping.passes = 16'd2;
    run_case("pass shifted into a group past out_channels", desc, int'(FIELD_CHANNEL_BLOCK));
    desc.mapping.out_ch_pass_step = 16'd20;
    run_case("unaligned pass wholly past out_channels", desc, 0);
    desc.layer.out_channels = 16'd21;
    run_case("unaligned pass inside out_channels", desc, int'(FIELD_OUTPUT_GROUP));
    desc = route_to_listeners(base_desc());
    desc.mapping.channel_passes = 16'd2;
    desc.mapping.passes = 16'd2;
    desc.mapping.out_ch_pass_step = 16'd4;
    run_case("one output pass of two channel passes", desc, 0);
    desc.mapping.passes = 16'd4;
    run_case("two output passes of two channel passes", desc, int'(FIELD_OUTPUT_GROUP));

    shared_cases();
    pool_cases();
    feeder_cases();
    order_cases();
    link_cases();
  endtask

  // Clusters 0 and 1 of row 0, on activation ports local0 and local1
  function automatic desc_t pair_desc();
    /* verilator no_inline_task */
    desc_t desc;
    desc = base_desc();
    desc.mapping.cluster_enable = 16'h0003;
    desc.placements[1].lcol = 8'd1;
    desc.mapping.act_port.col_mask = 8'hff;
    desc.mapping.act_port.col_mult = 8'd1;
    desc.mapping.out_ch.col_mask = 8'hff;
    desc.mapping.out_ch.col_mult = 8'd8;
    return route_to_listeners(desc);
  endfunction

  // Each way to break the link and feeder rules, one at a time
  task automatic link_cases();
    desc_t desc;
    $display("tb_hn_cmd_rules: link and feeder rules");
    run_case("pair of clusters on one row", pair_desc(), 0);
    run_case("column of two clusters", chain_desc(2), 0);
    run_case("east feeder alone", feed_from_east(route_to_listeners(base_desc())), 0);

    // Link outputs into a router that does not take them
    desc = route_to_listeners(base_desc());
    desc.act_routes[0].east = ROUTE_FROM_WEST;
    run_case("east output into a router that takes no west input", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.act_routes[0].south = ROUTE_FROM_WEST;
    run_case("south output into a router that takes no north input", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.feeders[4] = desc.feeders[0];
    for (int col = 1; col < 4; col++) desc.act_routes[col].west = ROUTE_FROM_EAST;
    run_case("west output into a router that takes no east input", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.feeders[1] = desc.feeders[0];
    desc.act_routes[4].north = ROUTE_FROM_WEST;
    run_case("north output into a router that takes no south input", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.weight_routes[0].south = ROUTE_FROM_WEST;
    run_case("weight south output into a router that takes no north input", desc,
             int'(FIELD_ROUTE));

    // Inputs taken with no output behind them
    desc = pair_desc();
    desc.act_routes[0].east = ROUTE_NONE;
    run_case("west input taken without the east output beside it", desc, int'(FIELD_ROUTE));
    desc = chain_desc(2);
    desc.act_routes[0].south = ROUTE_NONE;
    run_case("north input taken without the south output above", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.feeders[0].enable = 1'b0;
    desc.act_routes[0].local0 = ROUTE_FROM_EAST;
    run_case("east input taken without the west output beside it", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.feeders[0].enable = 1'b0;
    desc.act_routes[0].local0 = ROUTE_FROM_SOUTH;
    run_case("south input taken without the north output below", desc, int'(FIELD_ROUTE));
    desc = chain_desc(2);
    desc.weight_routes[0].south = ROUTE_NONE;
    run_case("weight north input taken without the south output above", desc, int'(FIELD_ROUTE));

    // Feeders against their edge inputs
    desc = route_to_listeners(base_desc());
    desc.feeders[1] = desc.feeders[0];
    run_case("west feeder whose edge input is not taken", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.feeders[0].enable = 1'b0;
    run_case("west edge input taken from a disabled feeder", desc, int'(FIELD_ROUTE));
    desc = route_to_listeners(base_desc());
    desc.feeders[4] = desc.feeders[0];
    run_case("east feeder whose edge input is not taken", desc, int'(FIELD_ROUTE));
    desc = feed_from_east(route_to_listeners(base_desc()));
    desc.feeders[4].enable = 1'b0;
    run_case("east edge input taken from a disabled feeder", desc, int'(FIELD_ROUTE));
  endtask

  // ---------------------------------------------------------------------------
  // Random mappings around the channel, listener and fold rules
  // ---------------------------------------------------------------------------

  function automatic desc_t random_desc();
    /* verilator no_inline_task */
    desc_t desc;
    int filters;
    desc = base_desc();
    filters = $urandom_range(1, 12);
    desc.mapping.filters = 8'(filters);
    desc.mapping.channels_per_flit = ($urandom_range(0, 1) == 0) ? 8'd4 : 8'd8;
    desc.mapping.pe_col_enable = 8'($urandom_range(1, 15));
    desc.mapping.pe_row_enable = 8'($urandom_range(1, 15));
    desc.mapping.chain_start_rows = 8'($urandom_range(0, 15));
    desc.mapping.chain_end_rows = 8'($urandom_range(1, 15));
    desc.mapping.out_ch.col_mask = 8'hff;
    desc.mapping.out_ch.col_mult = 8'($urandom_range(0, 8));
    desc.mapping.out_ch.row_mask = 8'($urandom_range(0, 3));
    desc.mapping.out_ch.row_mult = 8'($urandom_range(0, 16));
    desc.mapping.out_ch.offset =
        16'($urandom_range(0, 3) * 8 + (($urandom_range(0, 3) == 0) ? $urandom_range(0, 7) : 0));
    desc.mapping.out_row.row_mask = 8'($urandom_range(0, 3));
    desc.mapping.out_row.row_mult = 8'($urandom_range(0, 1));
    desc.mapping.out_col.col_mask = 8'($urandom_range(0, 3));
    desc.mapping.out_col.col_mult = 8'($urandom_range(0, 1));
    desc.mapping.channel_passes = 16'($urandom_range(0, 2));
    desc.mapping.passes = 16'($urandom_range(1, 6) * ((desc.mapping.channel_passes == 0) ? 1 :
                                                      int'(desc.mapping.channel_passes)));
    if ($urandom_range(0, 7) == 0) desc.mapping.passes = 16'($urandom_range(1, 40));
    desc.mapping.out_ch_pass_step =
        16'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : $urandom_range(0, 4) * 8);
    desc.mapping.act_port.col_mask = 8'($urandom_range(0, 1));
    desc.mapping.act_port.col_mult = 8'($urandom_range(0, 1));
    desc.mapping.act_port.row_shift = 8'($urandom_range(0, 3));
    desc.mapping.act_port.row_mask = 8'($urandom_range(0, 1));
    desc.mapping.act_port.row_mult = 8'($urandom_range(0, 1));
    desc.mapping.act_port.offset = 16'($urandom_range(0, 1));
    desc.layer.out_channels = 16'($urandom_range(1, 64));
    desc.mapping.cluster_enable = 16'($urandom_range(1, 65535));
    for (int cluster = 0; cluster < 16; cluster++) begin
      desc.placements[cluster].lrow = 8'($urandom_range(0, 15));
      desc.placements[cluster].lcol = 8'($urandom_range(0, 15));
      desc.placements[cluster].dest = ($urandom_range(0, 9) == 0) ? PSUM_DEST_NONE : PSUM_DEST_POST;
    end
    if ($urandom_range(0, 3) == 0) begin
      desc.layer.pool_mode = ($urandom_range(0, 1) == 0) ? POOL_MAX : POOL_AVG;
      desc.layer.out_height = 16'($urandom_range(2, 8));
      desc.layer.out_width = 16'($urandom_range(2, 8));
      desc.mapping.outputs_per_pass = 16'($urandom_range(1, 5));
      desc.mapping.out_row_pass_step = 16'($urandom_range(0, 4));
      desc.mapping.out_col_pass_step = 16'($urandom_range(0, 2));
    end
    if ($urandom_range(0, 3) == 0) desc.layer.kind = LAYER_DEPTHWISE;
    if (desc.layer.kind == LAYER_DEPTHWISE) begin
      desc.mapping.channels_per_flit = 8'd4;
      desc.layer.in_channels = desc.layer.out_channels;
      desc.layer.input_region = region(0, 3, 0, 128);
    end
    desc = route_to_listeners(desc);
    if ($urandom_range(0, 5) == 0) begin
      int cluster;
      cluster = $urandom_range(0, 15);
      case ($urandom_range(
          0, 2
      ))
        0:
        desc.act_routes[cluster].local0 = (desc.act_routes[cluster].local0 == ROUTE_NONE) ?
            ROUTE_FROM_WEST : ROUTE_NONE;
        1:
        desc.act_routes[cluster].local1 = (desc.act_routes[cluster].local1 == ROUTE_NONE) ?
            ROUTE_FROM_WEST : ROUTE_NONE;
        default:
        desc.weight_routes[cluster].local0 = (desc.weight_routes[cluster].local0 == ROUTE_NONE) ?
            ((cluster < 4) ? ROUTE_FROM_WEST : ROUTE_FROM_NORTH) : ROUTE_NONE;
      endcase
    end
    return desc;
  endfunction

  // Random feeder loop nests and tag selections on the base layer
  function automatic desc_t random_order_desc();
    /* verilator no_inline_task */
    desc_t desc;
    int pick;
    desc = route_to_listeners(base_desc());
    desc.feeders[0].count0 = 16'($urandom_range(1, 9));
    desc.feeders[0].count1 = 16'($urandom_range(1, 9));
    desc.feeders[0].count2 = 16'($urandom_range(1, 6));
    desc.feeders[0].count3 = 16'($urandom_range(1, 3));
    if ($urandom_range(0, 19) == 0) desc.feeders[0].count0 = 16'($urandom_range(250, 300));
    desc.feeders[0].tag_row_select = 8'($urandom_range(0, 15));
    desc.feeders[0].tag_col_select = 8'($urandom_range(0, 15));
    if ($urandom_range(0, 1) == 0) desc.feeders[0].tag_row_select = 8'(1 << $urandom_range(0, 2));
    if ($urandom_range(0, 1) == 0) desc.feeders[0].tag_col_select = 8'(1 << $urandom_range(0, 2));
    desc.feeders[0].row_all = ($urandom_range(0, 3) == 0);
    desc.feeders[0].col_all = ($urandom_range(0, 3) == 0);
    desc.feeders[0].tag_row_base = 8'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 255) : 0);
    desc.feeders[0].tag_col_base = 8'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 7) : 0);
    desc.mapping.act_row_match_shift = 8'(($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 9));
    desc.mapping.act_col_match_shift = 8'(($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 3));
    pick = $urandom_range(0, 3);
    if (pick == 1) begin
      desc.mapping.filters = 8'd12;
      desc.layer.out_channels = 16'd12;
    end else if (pick == 2) begin
      desc.layer.stride = 8'd2;
    end else if (pick == 3) begin
      desc.mapping.channels_per_flit = 8'd4;
      desc.mapping.filters = 8'd4;
      desc.layer.out_channels = 16'd4;
      desc.mapping.fmaps = 8'(1 << $urandom_range(0, 2));
    end
    return desc;
  endfunction

  int field_counts[int];
  int order_counts[int];

  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    case_number = 0;
    longest_verdict = 0;
    slot_fetching = '0;
    head_flags = '0;
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 1;
    end
    $display("tb_hn_cmd_rules: seed %0d", seed);
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    directed_cases();

    $display("tb_hn_cmd_rules: %0d random mappings", RandomCases);
    for (int index = 0; index < RandomCases; index++) begin
      desc_t desc;
      desc = random_desc();
      field_counts[expected_field(desc)]++;

      // Check that a layer past the shape and scratchpad rules stays far inside a 24-bit run
      if ((expected_field(desc) == 0) || (expected_field(desc) > int'(FIELD_SCRATCHPAD))) begin
        check(run_products(desc) <= RunProductsMax, $sformatf(
              "random case %0d: a legal layer runs %0d products", index, run_products(desc)));
      end
      run_case("random", desc);
      if ((index % 100) == 99) begin
        $display("tb_hn_cmd_rules: %0d random mappings, %0d checks passed", index + 1, passed);
      end
    end
    $display("tb_hn_cmd_rules: %0d random feeder orders", RandomCases / 2);
    for (int index = 0; index < RandomCases / 2; index++) begin
      desc_t desc;
      desc = random_order_desc();
      order_counts[expected_field(desc)]++;
      run_case("random order", desc);
    end
    foreach (order_counts[field]) begin
      $display("tb_hn_cmd_rules: expected field %0d in %0d random feeder orders", field,
               order_counts[field]);
    end
    check(order_counts.exists(0) && order_counts.exists(int'(FIELD_LOOK_AHEAD)),
          "random feeder orders reach legal and look-ahead verdicts");
    foreach (field_counts[field]) begin
      $display("tb_hn_cmd_rules: expected field %0d in %0d random mappings", field,
               field_counts[field]);
    end
    check(field_counts.exists(0) && field_counts.exists(int'(FIELD_ROUTE)) && field_counts.exists(
          int'(FIELD_CHANNEL_BLOCK)) && field_counts.exists(int'(FIELD_OUTPUT_GROUP)),
          "random mappings reach legal, route, block and group verdicts");
    for (int kind = 0; kind < Landings; kind++) begin
      check(landings_run[kind] > 0, $sformatf(
            "descriptors decoded with burst landing %0d (%0d)", kind, landings_run[kind]));
    end
    $display("tb_hn_cmd_rules: longest verdict %0d cycles after the slot was offered",
             longest_verdict);
    $display("tb_hn_cmd_rules: %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
