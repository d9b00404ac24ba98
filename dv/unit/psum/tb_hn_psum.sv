// Psum spill and reload unit testbench

module tb_hn_psum
  import hn_pkg::*;
#(
    parameter int MeshDim = 2
);

  localparam int Clusters = MeshDim * MeshDim;
  localparam int Ports = gb_port_count(MeshDim);
  localparam int Layers = 20;
  localparam int FlushLayer = 10;
  localparam int ResetLayer = 13;
  localparam int TimedLayer = 1;
  localparam int OverlapFirst = 15;
  localparam int OverlapSecond = 16;
  localparam int OverlapShared = 17;
  localparam int OverlapAfter = 18;
  localparam int FlushCycles = 4;
  localparam int StallLimit = 20_000;
  localparam int QueueDepth = 2;

  typedef enum int {
    ROLE_IDLE,
    ROLE_CHAIN,
    ROLE_SPILL
  } role_e;

  typedef struct {
    int channel_passes;
    int blocks;
    int words;
    bit parity;
    hn_region_t region;
    int go_pct;
    int ready_pct;
    int noise_pct;
    int ecc_pct;
    role_e role[Clusters];
    bit chain_in[Clusters];
    bit reload_in[Clusters];
    int source[Clusters];
  } layer_t;

  typedef struct {
    logic [63:0] data;
    bit parity;
    bit end_marker;
  } reload_t;

  typedef struct {
    hn_region_t region;
    int index;
    logic [63:0] data;
    int layer;
  } write_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // Unit and buffer
  logic                                  cmd_flush;
  logic                                  cmd_psum_cfg_valid;
  logic                                  psum_cmd_cfg_ready;
  hn_psum_cfg_t                          cmd_psum_cfg;
  logic                                  psum_cmd_done;
  logic             [Clusters-1:0]       spill_valid;
  logic             [Clusters-1:0]       spill_ready;
  hn_psum_pair_t    [Clusters-1:0]       spill_pair;
  logic             [Clusters-1:0]       reload_valid;
  logic             [Clusters-1:0]       reload_ready;
  hn_psum_pair_t    [Clusters-1:0]       reload_pair;
  logic             [ MeshDim-1:0]       spill_gbuf_valid;
  logic             [ MeshDim-1:0]       gbuf_spill_ready;
  hn_gb_req_t       [ MeshDim-1:0]       spill_gbuf_req;
  logic             [ MeshDim-1:0]       reload_gbuf_valid;
  logic             [ MeshDim-1:0]       gbuf_reload_ready;
  hn_gb_req_t       [ MeshDim-1:0]       reload_gbuf_req;
  logic             [ MeshDim-1:0]       gbuf_reload_rsp_valid;
  logic             [ MeshDim-1:0][63:0] gbuf_reload_rsp_data;
  logic             [ MeshDim-1:0]       gbuf_reload_rsp_error;
  hn_gb_location_t  [ MeshDim-1:0]       gbuf_reload_rsp_location;
  logic                                  psum_cmd_ecc_valid;
  hn_gb_ecc_fault_t                      psum_cmd_ecc;
  logic             [ MeshDim-1:0]       buffer_rsp_valid;
  logic             [ MeshDim-1:0][63:0] buffer_rsp_data;
  logic             [ MeshDim-1:0]       buffer_rsp_error;

  logic             [   Ports-1:0]       port_req_valid;
  logic             [   Ports-1:0]       port_req_ready;
  hn_gb_req_t       [   Ports-1:0]       port_req;
  logic             [   Ports-1:0]       port_rsp_valid;
  logic             [   Ports-1:0][63:0] port_rsp_data;
  logic             [GB_BANKS-1:0]       gbuf_power_awake;
  logic             [GB_BANKS-1:0]       gbuf_power_bank_demand;
  logic             [ GB_BANK_W:0]       gbuf_regs_access_count;
  logic             [   Ports-1:0]       port_rsp_error;
  hn_gb_location_t  [   Ports-1:0]       port_rsp_location;
  logic                                  gbuf_regs_inject_taken;
  hn_gb_ecc_event_t                      gbuf_regs_ecc_event;
  logic                                  gbuf_regs_clearing;
  logic             [   Ports-1:0]       noise_valid;
  hn_gb_req_t       [   Ports-1:0]       noise_req;

  hn_psum #(
      .MESH_DIM(MeshDim)
  ) u_psum (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cmd_flush                (cmd_flush),
      .cmd_psum_cfg_valid       (cmd_psum_cfg_valid),
      .psum_cmd_cfg_ready       (psum_cmd_cfg_ready),
      .cmd_psum_cfg             (cmd_psum_cfg),
      .psum_cmd_done            (psum_cmd_done),
      .cluster_psum_spill_valid (spill_valid),
      .psum_cluster_spill_ready (spill_ready),
      .cluster_psum_spill       (spill_pair),
      .psum_cluster_reload_valid(reload_valid),
      .cluster_psum_reload_ready(reload_ready),
      .psum_cluster_reload      (reload_pair),
      .spill_gbuf_valid         (spill_gbuf_valid),
      .gbuf_spill_ready         (gbuf_spill_ready),
      .spill_gbuf_req           (spill_gbuf_req),
      .reload_gbuf_valid        (reload_gbuf_valid),
      .gbuf_reload_ready        (gbuf_reload_ready),
      .reload_gbuf_req          (reload_gbuf_req),
      .gbuf_reload_rsp_valid    (gbuf_reload_rsp_valid),
      .gbuf_reload_rsp_data     (gbuf_reload_rsp_data),
      .gbuf_reload_rsp_error    (gbuf_reload_rsp_error),
      .gbuf_reload_rsp_location (gbuf_reload_rsp_location),
      .psum_cmd_ecc_valid       (psum_cmd_ecc_valid),
      .psum_cmd_ecc             (psum_cmd_ecc)
  );

  hn_gbuf #(
      .PORTS(Ports)
  ) u_gbuf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_req_valid        (port_req_valid),
      .port_req_ready        (port_req_ready),
      .port_req              (port_req),
      .port_rsp_valid        (port_rsp_valid),
      .port_rsp_data         (port_rsp_data),
      .power_gbuf_sleep_req  ('0),
      .gbuf_power_awake      (gbuf_power_awake),
      .gbuf_power_bank_demand(gbuf_power_bank_demand),
      .gbuf_regs_access_count(gbuf_regs_access_count),
      .port_rsp_error        (port_rsp_error),
      .port_rsp_location     (port_rsp_location),
      .regs_gbuf_ecc_enable  (1'b1),
      .regs_gbuf_inject_valid(1'b0),
      .regs_gbuf_inject      ('0),
      .gbuf_regs_inject_taken(gbuf_regs_inject_taken),
      .gbuf_regs_ecc_event   (gbuf_regs_ecc_event),
      .gbuf_regs_clearing    (gbuf_regs_clearing)
  );

  // Connect the unit's rows and the noise requesters to the buffer ports
  always_comb begin
    port_req_valid = noise_valid;
    port_req = noise_req;
    for (int row = 0; row < MeshDim; row++) begin
      port_req_valid[gb_port_spill(row)] = spill_gbuf_valid[row];
      port_req[gb_port_spill(row)] = spill_gbuf_req[row];
      port_req_valid[gb_port_reload(MeshDim, row)] = reload_gbuf_valid[row];
      port_req[gb_port_reload(MeshDim, row)] = reload_gbuf_req[row];
      gbuf_spill_ready[row] = port_req_ready[gb_port_spill(row)];
      gbuf_reload_ready[row] = port_req_ready[gb_port_reload(MeshDim, row)];
      buffer_rsp_valid[row] = port_rsp_valid[gb_port_reload(MeshDim, row)];
      buffer_rsp_data[row] = port_rsp_data[gb_port_reload(MeshDim, row)];
      buffer_rsp_error[row] = port_rsp_error[gb_port_reload(MeshDim, row)];
    end
  end

  // Buffer errors. Each accepted reload read is queued with the bank and row it reads, its layer
  // parity, whether it is still live (no flush since its accept) and whether the buffer flags it.
  // A flush flags every read it catches in flight, which must then stay silent.
  typedef struct {
    hn_gb_location_t location;
    bit parity;
    bit live;
    bit error;
  } flag_t;

  flag_t read_flags[MeshDim][$];
  flag_t flag_front[MeshDim];
  int read_layer[MeshDim];
  int ecc_reports = 0;
  int ecc_live = 0;
  int ecc_discarded = 0;
  bit [1:0] flagged_parity_q1 = '0;
  bit [1:0] flagged_parity_q2 = '0;
  bit [1:0] reported_parity_q1 = '0;
  hn_gb_ecc_fault_t flagged_q1[$];
  hn_gb_ecc_fault_t flagged_q2[$];

  // The buffer returns read data GB_READ_LATENCY cycles after the accept. Stages below would
  // stand in for a decode stage that a buffer without one lacks. The testbench flags words of its
  // own choice on top of the buffer's flags, and their location comes from the queued reads.
  localparam int BufferCoreLatency = GB_READ_LATENCY;
  localparam int DecodeStages = GB_READ_LATENCY - BufferCoreLatency;

  if (DecodeStages < 0) begin : gen_decode_check
    $error("tb_hn_psum: the buffer is slower than GB_READ_LATENCY");
  end else if (DecodeStages == 0) begin : gen_decode_none
    assign gbuf_reload_rsp_valid = buffer_rsp_valid;
    assign gbuf_reload_rsp_data  = buffer_rsp_data;
  end else begin : gen_decode
    logic [DecodeStages-1:0][MeshDim-1:0] valid_q;
    logic [DecodeStages-1:0][MeshDim-1:0][63:0] data_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= buffer_rsp_valid;
        data_q[0]  <= buffer_rsp_data;
        for (int stage = 1; stage < DecodeStages; stage++) begin
          valid_q[stage] <= valid_q[stage-1];
          data_q[stage]  <= data_q[stage-1];
        end
      end
    end

    assign gbuf_reload_rsp_valid = valid_q[DecodeStages-1];
    assign gbuf_reload_rsp_data  = data_q[DecodeStages-1];
  end

  always_comb begin
    for (int row = 0; row < MeshDim; row++) begin
      gbuf_reload_rsp_error[row] = gbuf_reload_rsp_valid[row]
          && (flag_front[row].error || buffer_rsp_error[row]);
      gbuf_reload_rsp_location[row] = flag_front[row].location;
    end
  end

  // Match returned words to their queued reads, and check the error reports: each names a word
  // flagged on a live read one or two cycles before, and a flagged live word is reported in the
  // next cycle or, when that cycle reports the other parity, in the one after
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (read_flags[row]) read_flags[row].delete();
      flagged_q1.delete();
      flagged_q2.delete();
      flagged_parity_q1  = '0;
      flagged_parity_q2  = '0;
      reported_parity_q1 = '0;
    end else begin
      hn_gb_ecc_fault_t flagged[$];
      bit [1:0] flagged_parity;
      flagged_parity = '0;
      for (int row = 0; row < MeshDim; row++) begin
        if (gbuf_reload_rsp_valid[row]) begin
          if (read_flags[row].size() == 0) begin
            check(0, $sformatf("row %0d read data with no read in flight", row));
          end else begin
            flag_t item;
            item = read_flags[row].pop_front();
            if (item.error && item.live && !cmd_flush) begin
              hn_gb_ecc_fault_t fault;
              fault.layer_parity = item.parity;
              fault.location = item.location;
              flagged.push_back(fault);
              flagged_parity[item.parity] = 1'b1;
              ecc_live++;
            end else if (item.error) begin
              ecc_discarded++;
            end
          end
        end
      end

      if (psum_cmd_ecc_valid) begin
        bit named;
        named = 1'b0;
        foreach (flagged_q1[position]) if (flagged_q1[position] == psum_cmd_ecc) named = 1'b1;
        foreach (flagged_q2[position]) if (flagged_q2[position] == psum_cmd_ecc) named = 1'b1;
        ecc_reports++;
        check(named, $sformatf(
              "error report of parity %0d, bank %0d, row %0d names no flagged live read",
              psum_cmd_ecc.layer_parity,
              psum_cmd_ecc.location.bank,
              psum_cmd_ecc.location.row
              ));
      end
      for (int parity = 0; parity < 2; parity++) begin
        if (flagged_parity_q2[parity] && !reported_parity_q1[parity]) begin
          check(psum_cmd_ecc_valid && psum_cmd_ecc.layer_parity == 1'(parity), $sformatf(
                "flagged live read of parity %0d not reported", parity));
        end
      end
      flagged_q2 = flagged_q1;
      flagged_q1 = flagged;
      flagged_parity_q2 = flagged_parity_q1;
      flagged_parity_q1 = flagged_parity;
      reported_parity_q1 = {
        psum_cmd_ecc_valid && psum_cmd_ecc.layer_parity,
        psum_cmd_ecc_valid && !psum_cmd_ecc.layer_parity
      };
    end
  end

  // Present the flag of the oldest read in flight, once every edge's updates are done
  always @(negedge clk) begin
    for (int row = 0; row < MeshDim; row++) begin
      flag_front[row] = (read_flags[row].size() > 0) ? read_flags[row][0] : '{default: 0};
    end
  end

  function automatic bit unit_port(int port);
    for (int row = 0; row < MeshDim; row++) begin
      if (port == gb_port_spill(row) || port == gb_port_reload(MeshDim, row)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Scoreboard state
  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  int seed = 1;
  layer_t layers[Layers];

  int cfg_next = 0;
  int cfg_taken = 0;
  int cfg_offered = 0;
  bit expect_take = 1'b0;
  int take_grace = 0;
  int done_next = 0;
  bit flushing = 1'b0;
  int flush_count = 0;
  bit flush_done = 1'b0;
  int flush_steps = 0;
  int reset_steps = 0;
  bit reset_done = 1'b0;

  int current[Clusters];
  int block[Clusters];
  int pass[Clusters];
  int word[Clusters];
  bit spill_busy[Clusters];
  logic [63:0] spill_data[Clusters];
  bit spill_parity[Clusters];
  reload_t reload_queue[Clusters][$];
  logic [63:0] chain_queue[Clusters][$];
  int reload_layer[Clusters];
  int reload_count[Clusters];
  write_t expected_writes[Clusters][$];

  int reads_seen = 0;
  int layer_reads_seen[Layers];
  longint unsigned first_write[Layers];
  longint unsigned done_cycle[Layers];
  longint unsigned last_progress = 0;
  longint unsigned timed_first = 0;
  longint unsigned timed_last = 0;
  int noise_pct = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL [%0d]: %s", cycle, message);
    end
  endfunction

  function automatic int map_index(int cluster);
    return (cluster / MeshDim) * MAX_MESH_DIM + cluster % MeshDim;
  endfunction

  // Local pair of a cluster, a pseudo-random function of its position
  function automatic logic [63:0] local_value(int layer, int cluster, int block_index,
                                              int pass_index, int word_index);
    logic [63:0] x;
    int position;
    position = block_index * 64 + pass_index + 7;
    x = 64'(layer + 1) * 64'h9E37_79B9_7F4A_7C15;
    x ^= 64'(cluster + 3) * 64'hC2B2_AE3D_27D4_EB4F;
    x ^= 64'(position) * 64'h1656_67B1_9E37_79F9;
    x ^= 64'(word_index + 11) * 64'h27D4_EB2F_1656_67C5;
    x ^= 64'(seed);
    x ^= x >> 29;
    x *= 64'hBF58_476D_1CE4_E5B9;
    x ^= x >> 32;
    return x;
  endfunction

  // Add two pairs lane by lane, each lane wrapping at 32 bits
  function automatic logic [63:0] add_pair(logic [63:0] a, logic [63:0] b);
    logic [31:0] low;
    logic [31:0] high;
    low  = a[31:0] + b[31:0];
    high = a[63:32] + b[63:32];
    return {high, low};
  endfunction

  // Sum over every channel pass and every cluster of the chain ending at the cluster
  function automatic logic [63:0] expected_output(int layer, int cluster, int block_index,
                                                  int word_index);
    logic [63:0] sum;
    int member;
    sum = '0;
    member = cluster;
    forever begin
      for (int pass_index = 0; pass_index < layers[layer].channel_passes; pass_index++) begin
        sum = add_pair(sum, local_value(layer, member, block_index, pass_index, word_index));
      end
      if (!layers[layer].chain_in[member]) break;
      member -= MeshDim;
    end
    return sum;
  endfunction

  function automatic int reload_words(int layer);
    return (layers[layer].channel_passes - 1) * layers[layer].blocks * layers[layer].words;
  endfunction

  function automatic int layer_reads(int layer);
    int total;
    total = 0;
    for (int cluster = 0; cluster < Clusters; cluster++) begin
      if (layers[layer].reload_in[cluster]) total += reload_words(layer);
    end
    return total;
  endfunction

  function automatic int layer_steps(int layer);
    int total;
    total = 0;
    for (int cluster = 0; cluster < Clusters; cluster++) begin
      if (layers[layer].role[cluster] != ROLE_IDLE) begin
        total += layers[layer].channel_passes * layers[layer].blocks * layers[layer].words;
      end
    end
    return total;
  endfunction

  // Choose a random spill region that holds every cluster's words
  function automatic hn_region_t spill_region(int words);
    hn_region_t region;
    int banks_log2;
    int rows;
    banks_log2 = $urandom_range(3);
    rows = (MAX_CLUSTERS * words + (1 << banks_log2) - 1) >> banks_log2;
    region = '0;
    region.bank_log2 = 2'(banks_log2);
    region.first_bank = GB_BANK_W'($urandom_range((GB_BANKS >> banks_log2) - 1) << banks_log2);
    region.row_count = 12'(rows);
    region.base_row = GB_ROW_W'($urandom_range(1024 - rows));
    return region;
  endfunction

  // Place a spill region for the directed layers
  function automatic hn_region_t fixed_region(int words, int base_row);
    hn_region_t region;
    region = '0;
    region.bank_log2 = 2'd3;
    region.row_count = 12'((MAX_CLUSTERS * words + GB_BANKS - 1) / GB_BANKS);
    region.base_row = GB_ROW_W'(base_row);
    return region;
  endfunction

  // Two regions overlap when their banks and their rows both intersect
  function automatic bit regions_overlap(hn_region_t a, hn_region_t b);
    int a_bank_last;
    int b_bank_last;
    int a_row_last;
    int b_row_last;
    a_bank_last = int'(a.first_bank) + (1 << a.bank_log2) - 1;
    b_bank_last = int'(b.first_bank) + (1 << b.bank_log2) - 1;
    a_row_last  = int'(a.base_row) + int'(a.row_count) - 1;
    b_row_last  = int'(b.base_row) + int'(b.row_count) - 1;
    return (int'(a.first_bank) <= b_bank_last) && (int'(b.first_bank) <= a_bank_last)
        && (int'(a.base_row) <= b_row_last) && (int'(b.base_row) <= a_row_last);
  endfunction

  function automatic bit uses_spill(int layer);
    for (int cluster = 0; cluster < Clusters; cluster++) begin
      if (layers[layer].role[cluster] == ROLE_SPILL || layers[layer].reload_in[cluster])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hold a layer whose spill region overlaps that of an unreported older layer, as the hazard
  // scoreboard holds its feeders
  function automatic bit region_blocked(int layer);
    if (!uses_spill(layer)) return 1'b0;
    for (int older = done_next; older < layer; older++) begin
      if (uses_spill(older) && regions_overlap(layers[older].region, layers[layer].region)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Build one layer: each mesh column is idle, reloads its own spill, or chains down to a spill
  function automatic void make_layer(int layer, int words, int channel_passes, int blocks,
                                     int go_pct, int ready_pct, int load_pct, int shape);
    layer_t item;
    item.channel_passes = channel_passes;
    item.blocks = blocks;
    item.words = words;
    item.parity = layer[0];
    item.region = spill_region(words);
    item.go_pct = go_pct;
    item.ready_pct = ready_pct;
    item.noise_pct = load_pct;
    item.ecc_pct = 2;
    for (int cluster = 0; cluster < Clusters; cluster++) begin
      item.role[cluster] = ROLE_IDLE;
      item.chain_in[cluster] = 1'b0;
      item.reload_in[cluster] = 1'b0;
      item.source[cluster] = 0;
    end
    for (int col = 0; col < MeshDim; col++) begin
      int kind;
      kind = (shape >= 0) ? shape : $urandom_range(2);
      if (channel_passes < 2) kind = 0;
      for (int row = 0; row < MeshDim; row++) begin
        int cluster;
        cluster = row * MeshDim + col;
        if (kind == 1) begin
          item.role[cluster] = ROLE_SPILL;
          item.reload_in[cluster] = 1'b1;
          item.source[cluster] = cluster;
        end else if (kind == 2) begin
          item.role[cluster] = (row == MeshDim - 1) ? ROLE_SPILL : ROLE_CHAIN;
          item.chain_in[cluster] = (row != 0);
          item.reload_in[cluster] = (row == 0);
          item.source[cluster] = (MeshDim - 1) * MeshDim + col;
        end else if (kind == 3 && row == 0 && col == 0) begin
          item.role[cluster] = ROLE_SPILL;
          item.reload_in[cluster] = 1'b1;
          item.source[cluster] = cluster;
        end else if (kind == 4 && row == MeshDim - 1 && col == MeshDim - 1) begin
          item.role[cluster] = ROLE_SPILL;
          item.reload_in[cluster] = 1'b1;
          item.source[cluster] = cluster;
        end
      end
    end
    layers[layer] = item;
  endfunction

  function automatic hn_psum_cfg_t layer_cfg(int layer);
    hn_psum_cfg_t cfg;
    cfg = '0;
    cfg.layer_parity = layers[layer].parity;
    cfg.spill_region = layers[layer].region;
    cfg.spill_words = 16'(layers[layer].words);
    cfg.channel_passes = 16'(layers[layer].channel_passes);
    cfg.passes = 16'(layers[layer].channel_passes * layers[layer].blocks);
    for (int cluster = 0; cluster < Clusters; cluster++) begin
      cfg.spill_enable[map_index(cluster)]  = (layers[layer].role[cluster] == ROLE_SPILL);
      cfg.reload_enable[map_index(cluster)] = layers[layer].reload_in[cluster];
      cfg.reload_source[map_index(cluster)] = 4'(map_index(layers[layer].source[cluster]));
    end
    return cfg;
  endfunction

  // Forget every layer up to the flushed one, as the command processor does
  function automatic void flush_models(int restart);
    for (int cluster = 0; cluster < Clusters; cluster++) begin
      current[cluster] = restart;
      block[cluster] = 0;
      pass[cluster] = 0;
      word[cluster] = 0;
      spill_busy[cluster] = 1'b0;
      reload_queue[cluster].delete();
      chain_queue[cluster].delete();
      reload_layer[cluster] = restart;
      reload_count[cluster] = 0;
      expected_writes[cluster].delete();
    end
    cfg_next = restart;
    cfg_taken = restart;
    cfg_offered = restart;
    done_next = restart;
    reads_seen = 0;
    for (int layer = 0; layer < Layers; layer++) begin
      layer_reads_seen[layer] = 0;
      first_write[layer] = 0;
      done_cycle[layer] = 0;
    end
  endfunction

  // Bank and row of a region word, from the region rule
  function automatic hn_gb_location_t locate(hn_region_t region, logic [GB_INDEX_W-1:0] index);
    hn_gb_location_t location;
    int k;
    int low;
    int high;
    k = int'(region.bank_log2);
    low = int'(index) & ((1 << k) - 1);
    high = (int'(index) >> k) & ((1 << k) - 1);
    location.bank = GB_BANK_W'(int'(region.first_bank) + (low ^ high));
    location.row = GB_ROW_W'(int'(region.base_row) + (int'(index) >> k));
    return location;
  endfunction

  // Drop and flag every read in flight at a flush
  function automatic void flush_reads();
    foreach (read_flags[row, position]) begin
      read_flags[row][position].live  = 1'b0;
      read_flags[row][position].error = 1'b1;
    end
  endfunction

  function automatic int reads_in_flight();
    int count;
    count = 0;
    foreach (read_flags[row]) count += read_flags[row].size();
    return count;
  endfunction

  // Queue an accepted reload read with the flag the buffer will return for it
  function automatic void queue_read(int row, hn_gb_req_t request, int layer);
    flag_t item;
    item.location = locate(request.region, request.index);
    item.parity = (layer >= 0) ? layers[layer].parity : 1'b0;
    item.live = (layer >= 0);
    item.error = (layer >= 0) ? ($urandom_range(99) < layers[layer].ecc_pct) : 1'b1;
    read_flags[row].push_back(item);
  endfunction

  // Charge an accepted reload read to the oldest open layer of its region that still reads
  function automatic int take_read(int row, hn_gb_req_t request);
    for (int layer = done_next; layer < cfg_taken && layer < Layers; layer++) begin
      if (layers[layer].region == request.region && layer_reads_seen[layer] < layer_reads(
              layer
          )) begin
        layer_reads_seen[layer]++;
        return layer;
      end
    end
    check(0, $sformatf("row %0d reload read of word %0d in no open layer", row, request.index));
    return -1;
  endfunction

  // Check a reload pair against the next word the cluster expects
  function automatic void take_reload(int cluster, reload_t item);
    int layer;
    layer = reload_layer[cluster];
    while (layer < Layers && !layers[layer].reload_in[cluster]) layer++;
    reload_layer[cluster] = layer;
    if (layer >= Layers) begin
      check(0, $sformatf("cluster %0d reload pair with no reloading layer", cluster));
      return;
    end
    check(item.parity == layers[layer].parity, $sformatf(
          "cluster %0d reload parity %0d in layer %0d", cluster, item.parity, layer));
    check(item.end_marker == (reload_count[cluster] == reload_words(layer) - 1), $sformatf(
          "cluster %0d reload end marker %0d on word %0d of layer %0d",
          cluster,
          item.end_marker,
          reload_count[cluster],
          layer
          ));
    reload_queue[cluster].push_back(item);
    reload_count[cluster]++;
    if (reload_count[cluster] == reload_words(layer)) begin
      reload_count[cluster] = 0;
      reload_layer[cluster] = layer + 1;
    end
  endfunction

  // Step one cluster by at most one pair
  function automatic void step_cluster(int cluster);
    int layer;
    bit need_reload;
    bit need_chain;
    bit to_spill;
    bit to_chain;
    logic [63:0] sum;
    layer = current[cluster];
    if (layer >= Layers || cfg_offered <= layer) return;
    if (layers[layer].role[cluster] == ROLE_IDLE) begin
      current[cluster]++;
      return;
    end
    if (region_blocked(layer)) return;
    // Keep the timed layer alone on its ports, before and after it
    if (layer == TimedLayer && done_next < TimedLayer) return;
    if (layer == TimedLayer + 1 && done_next <= TimedLayer) return;
    if ($urandom_range(99) >= layers[layer].go_pct) return;
    need_reload = layers[layer].reload_in[cluster] && pass[cluster] > 0;
    need_chain = layers[layer].chain_in[cluster];
    to_chain = (layers[layer].role[cluster] == ROLE_CHAIN);
    to_spill = (layers[layer].role[cluster] == ROLE_SPILL)
        && (pass[cluster] < layers[layer].channel_passes - 1);
    if (need_reload && reload_queue[cluster].size() == 0) return;
    if (need_chain && chain_queue[cluster].size() == 0) return;
    if (to_spill && spill_busy[cluster]) return;
    if (to_chain && chain_queue[cluster+MeshDim].size() >= QueueDepth) return;

    // Form the pair and add what arrives from above and from the buffer
    sum = local_value(layer, cluster, block[cluster], pass[cluster], word[cluster]);
    if (need_reload) begin
      reload_t item;
      item = reload_queue[cluster].pop_front();
      sum  = add_pair(sum, item.data);
    end
    if (need_chain) sum = add_pair(sum, chain_queue[cluster].pop_front());

    // Send it to the spill writer, down the chain, or out
    if (to_spill) begin
      write_t item;
      spill_busy[cluster] = 1'b1;
      spill_data[cluster] = sum;
      spill_parity[cluster] = layers[layer].parity;
      item.region = layers[layer].region;
      item.index = map_index(cluster) * layers[layer].words + word[cluster];
      item.data = sum;
      item.layer = layer;
      expected_writes[cluster].push_back(item);
    end else if (to_chain) begin
      chain_queue[cluster+MeshDim].push_back(sum);
    end else begin
      check(sum == expected_output(layer, cluster, block[cluster], word[cluster]), $sformatf(
            "layer %0d cluster %0d block %0d word %0d sum %h, expected %h",
            layer,
            cluster,
            block[cluster],
            word[cluster],
            sum,
            expected_output(
                layer, cluster, block[cluster], word[cluster]
            )
            ));
    end
    last_progress = cycle;
    if (layer == FlushLayer) flush_steps++;
    if (layer == ResetLayer) reset_steps++;
    if (layer == TimedLayer) begin
      if (timed_first == 0) timed_first = cycle;
      timed_last = cycle;
    end

    // Advance word, channel pass and output pass
    word[cluster]++;
    if (word[cluster] == layers[layer].words) begin
      word[cluster] = 0;
      pass[cluster]++;
      if (pass[cluster] == layers[layer].channel_passes) begin
        pass[cluster] = 0;
        block[cluster]++;
        if (block[cluster] == layers[layer].blocks) begin
          block[cluster] = 0;
          current[cluster]++;
        end
      end
    end
  endfunction

  // Match a spill write to the oldest expected write of one of the row's clusters
  function automatic void take_write(int row, hn_gb_req_t request);
    bit matched;
    matched = 1'b0;
    for (int col = 0; col < MeshDim && !matched; col++) begin
      int cluster;
      cluster = row * MeshDim + col;
      if (expected_writes[cluster].size() > 0 && expected_writes[cluster][0].region == request.region
          && expected_writes[cluster][0].index == int'(request.index)
          && expected_writes[cluster][0].data == request.wdata) begin
        write_t item;
        item = expected_writes[cluster].pop_front();
        if (first_write[item.layer] == 0) first_write[item.layer] = cycle;
        matched = 1'b1;
      end
    end
    check(request.write && matched, $sformatf(
          "row %0d unexpected spill write of word %0d data %h", row, request.index, request.wdata));
  endfunction

  // Drive the configuration, the cluster models and the noise requesters
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Finish the flush and restart after the flushed layer
      if (flushing) begin
        for (int row = 0; row < MeshDim; row++) begin
          if (reload_gbuf_valid[row] && gbuf_reload_ready[row]) begin
            queue_read(row, reload_gbuf_req[row], -1);
          end
        end
        flush_count++;
        if (flush_count == FlushCycles) begin
          flushing  <= 1'b0;
          cmd_flush <= 1'b0;
        end
      end else begin
        // Observe handshakes of this edge. The port may refuse the first cycle after a reset, never
        // the first after a flush.
        if (expect_take && !psum_cmd_cfg_ready && take_grace > 0) begin
          take_grace--;
        end else if (expect_take) begin
          check(cmd_psum_cfg_valid && psum_cmd_cfg_ready, $sformatf(
                "layer %0d not taken in the first cycle after a flush or the second after a reset",
                cfg_next
                ));
          expect_take = 1'b0;
        end
        if (cmd_psum_cfg_valid && psum_cmd_cfg_ready) begin
          cfg_taken++;
          cfg_next++;
        end
        for (int row = 0; row < MeshDim; row++) begin
          if (spill_gbuf_valid[row] && gbuf_spill_ready[row]) take_write(row, spill_gbuf_req[row]);
          if (reload_gbuf_valid[row] && gbuf_reload_ready[row]) begin
            reads_seen++;
            read_layer[row] = take_read(row, reload_gbuf_req[row]);
            queue_read(row, reload_gbuf_req[row], read_layer[row]);
          end
        end
        if (psum_cmd_done) begin
          check(done_next < cfg_taken, $sformatf(
                "done for layer %0d before its configuration", done_next));
          if (done_next < Layers) begin
            check(layer_reads_seen[done_next] == layer_reads(done_next), $sformatf(
                  "done for layer %0d after %0d of %0d reads",
                  done_next,
                  layer_reads_seen[done_next],
                  layer_reads(
                      done_next
                  )
                  ));
            done_cycle[done_next] = cycle;
          end
          done_next++;
        end
        for (int cluster = 0; cluster < Clusters; cluster++) begin
          if (spill_valid[cluster] && spill_ready[cluster]) spill_busy[cluster] = 1'b0;
          if (reload_valid[cluster] && reload_ready[cluster]) begin
            reload_t item;
            item.data = {reload_pair[cluster].value[1], reload_pair[cluster].value[0]};
            item.parity = reload_pair[cluster].layer_parity;
            item.end_marker = reload_pair[cluster].end_marker;
            take_reload(cluster, item);
          end
        end

        // Step the clusters, bottom row first, so a chained pair waits a cycle
        for (int cluster = Clusters - 1; cluster >= 0; cluster--) step_cluster(cluster);

        // Flush in mid-stream once the flushed layer is half done, the next one is taken and a
        // reload read is in flight
        if (!flush_done && flush_steps > 0 && flush_steps >= layer_steps(
                FlushLayer
            ) / 2 && cfg_taken > FlushLayer + 1 && reads_in_flight() > 0) begin
          $display(
              "[%0d] flush in layer %0d after %0d pairs, %0d configurations open, %0d reads in flight",
              cycle, FlushLayer, flush_steps, cfg_taken - done_next, reads_in_flight());
          check(cfg_taken - done_next >= 2, "flush with fewer than two configurations open");
          flush_done <= 1'b1;
          flushing   <= 1'b1;
          flush_count = 0;
          cmd_flush <= 1'b1;
          flush_models(FlushLayer + 1);
          flush_reads();
        end
      end

      // Drive the cluster ports
      for (int cluster = 0; cluster < Clusters; cluster++) begin
        int layer;
        layer = (current[cluster] < Layers) ? current[cluster] : Layers - 1;
        spill_valid[cluster] <= spill_busy[cluster];
        spill_pair[cluster].value[0] <= spill_data[cluster][31:0];
        spill_pair[cluster].value[1] <= spill_data[cluster][63:32];
        spill_pair[cluster].layer_parity <= spill_parity[cluster];
        spill_pair[cluster].channel <= OUT_CH_W'($urandom());
        spill_pair[cluster].row <= OUT_ROW_W'($urandom());
        spill_pair[cluster].col <= OUT_COL_W'($urandom());
        spill_pair[cluster].lane_valid <= 2'($urandom());
        spill_pair[cluster].end_marker <= 1'($urandom());
        reload_ready[cluster] <= (reload_queue[cluster].size() < QueueDepth) && ($urandom_range(
            99
        ) < layers[layer].ready_pct);
      end

      // Offer the next configuration, always in the first cycle after a flush
      if (flushing && flush_count == FlushCycles) begin
        cmd_psum_cfg_valid <= 1'b1;
        cmd_psum_cfg <= layer_cfg(cfg_next);
        if (cfg_offered <= cfg_next) cfg_offered = cfg_next + 1;
        expect_take = 1'b1;
      end else if (!flushing && (!cmd_psum_cfg_valid || psum_cmd_cfg_ready)) begin
        if (cfg_next < Layers && $urandom_range(3) != 0) begin
          cmd_psum_cfg_valid <= 1'b1;
          cmd_psum_cfg <= layer_cfg(cfg_next);
          if (cfg_offered <= cfg_next) cfg_offered = cfg_next + 1;
        end else begin
          cmd_psum_cfg_valid <= 1'b0;
        end
      end else if (flushing) begin
        cmd_psum_cfg_valid <= 1'b0;
      end

      // Load other ports with traffic to rows the spill regions never use
      noise_pct = layers[(current[0]<Layers)?current[0] : Layers-1].noise_pct;
      for (int port = 0; port < Ports; port++) begin
        if (!unit_port(port) && (!noise_valid[port] || port_req_ready[port])) begin
          hn_gb_req_t request;
          request = '0;
          request.write = 1'($urandom_range(1));
          request.region.bank_log2 = 2'd3;
          request.region.base_row = GB_ROW_W'(1024);
          request.region.row_count = 12'd1024;
          request.index = GB_INDEX_W'($urandom_range(8191));
          request.wdata = {$urandom(), $urandom()};
          noise_valid[port] <= ($urandom_range(99) < noise_pct);
          noise_req[port]   <= request;
        end
      end
    end
  end

  // Reset, run every layer, and check the summary counts
  initial begin
    bit finished;
    rst_n = 1'b0;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    cmd_flush = 1'b0;
    cmd_psum_cfg_valid = 1'b0;
    cmd_psum_cfg = '0;
    spill_valid = '0;
    spill_pair = '0;
    reload_ready = '0;
    noise_valid = '0;
    noise_req = '0;

    // Layers: a race of eight-psum passes, a timed run, then random shapes and loads
    make_layer(0, 4, 2, 2, 100, 100, 70, 1);
    make_layer(TimedLayer, 64, 2, 1, 100, 100, 0, 3);
    make_layer(2, 4, 3, 2, 100, 100, 90, 2);
    make_layer(3, 6, 1, 2, 100, 100, 20, 0);
    for (int layer = 4; layer < OverlapFirst; layer++) begin
      make_layer(layer, $urandom_range(1, 24), $urandom_range(2, 4), $urandom_range(1, 2),
                 $urandom_range(30, 100), $urandom_range(20, 100), $urandom_range(0, 80), -1);
    end
    make_layer(FlushLayer, $urandom_range(4, 24), 3, 2, 80, 80, 50, 2);
    make_layer(ResetLayer, $urandom_range(4, 24), 3, 2, 80, 80, 50, 1);

    // Back-to-back spilling layers: a slow reload in row 0, a spill in the last row with a region
    // of its own, the row 0 cluster again on the second region, and a layer that does not spill
    make_layer(OverlapFirst - 1, 6, 1, 2, 100, 100, 0, 0);
    make_layer(OverlapFirst, 64, 2, 1, 100, 30, 0, 3);
    make_layer(OverlapSecond, 16, 2, 2, 100, 100, 0, 4);
    make_layer(OverlapShared, 16, 2, 1, 100, 100, 0, 3);
    make_layer(OverlapAfter, 6, 1, 2, 100, 100, 0, 0);
    layers[OverlapFirst].region = fixed_region(64, 0);
    layers[OverlapSecond].region = fixed_region(16, 512);
    layers[OverlapShared].region = fixed_region(16, 512);

    // Flag words often where two layers reload side by side, and never in the timed layer
    layers[OverlapFirst].ecc_pct = 20;
    layers[OverlapSecond].ecc_pct = 20;
    layers[TimedLayer].ecc_pct = 0;
    make_layer(Layers - 1, 4, 4, 2, 100, 100, 90, 2);
    flush_models(0);

    $display("tb_hn_psum: %0d layers, %0dx%0d clusters, seed %0d", Layers, MeshDim, MeshDim, seed);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cmd_psum_cfg_valid = 1'b1;
    cmd_psum_cfg = layer_cfg(0);
    cfg_offered = 1;
    expect_take = 1'b1;
    take_grace = 1;

    // Run until every layer is done or progress stops
    finished = 1'b0;
    while (!finished) begin
      int lowest;
      @(posedge clk);
      lowest = Layers;
      for (int cluster = 0; cluster < Clusters; cluster++) begin
        if (current[cluster] < lowest) lowest = current[cluster];
      end
      if (cycle % 2000 == 0) begin
        $display("[%0d] clusters at layer %0d, %0d done pulses, %0d reads", cycle, lowest,
                 done_next, reads_seen);
      end
      if (lowest == Layers && done_next == Layers) finished = 1'b1;

      // Reset in mid-traffic once the reset layer is half done, and offer work at once after it
      if (!reset_done && reset_steps > 0 && reset_steps >= layer_steps(
              ResetLayer
          ) / 2 && cfg_taken > ResetLayer + 1) begin
        @(negedge clk);
        $display("[%0d] reset in layer %0d after %0d pairs, %0d configurations open", cycle,
                 ResetLayer, reset_steps, cfg_taken - done_next);
        reset_done = 1'b1;
        rst_n = 1'b0;
        cmd_psum_cfg_valid = 1'b0;
        spill_valid = '0;
        reload_ready = '0;
        noise_valid = '0;
        flush_models(ResetLayer + 1);

        // Check the ports stay closed in reset, where both entries have just been freed
        repeat (3) begin
          @(negedge clk);
          check(!psum_cmd_cfg_ready, "configuration ready in reset");
          check(spill_ready == '0, $sformatf("spill inputs ready in reset (%b)", spill_ready));
        end
        rst_n = 1'b1;
        cmd_psum_cfg_valid = 1'b1;
        cmd_psum_cfg = layer_cfg(ResetLayer + 1);
        cfg_offered = ResetLayer + 2;
        expect_take = 1'b1;
        take_grace = 1;
        last_progress = cycle;
      end
      if (cycle - last_progress > longint'(StallLimit)) begin
        check(0, $sformatf(
              "no progress for %0d cycles, clusters at layer %0d, done %0d",
              StallLimit,
              lowest,
              done_next
              ));
        finished = 1'b1;
      end
    end

    // Check nothing is left over and the timed layer ran at one word a cycle
    repeat (20) @(posedge clk);
    for (int cluster = 0; cluster < Clusters; cluster++) begin
      check(expected_writes[cluster].size() == 0, $sformatf(
            "cluster %0d has %0d spill writes missing", cluster, expected_writes[cluster].size()));
      check(reload_queue[cluster].size() == 0, $sformatf(
            "cluster %0d has %0d reload pairs left", cluster, reload_queue[cluster].size()));
    end
    check(!psum_cmd_done && psum_cmd_cfg_ready, "unit not idle at the end");
    $display("buffer errors: %0d reported, %0d flagged words on live reads, %0d dropped by a flush",
             ecc_reports, ecc_live, ecc_discarded);
    check(ecc_reports > 0 && ecc_discarded > 0,
          "expected error reports and flagged words dropped by a flush");
    $display("timed layer: %0d pairs in %0d cycles", 2 * layers[TimedLayer].words,
             timed_last - timed_first + 1);
    check(timed_last - timed_first + 1 <= longint'(2 * layers[TimedLayer].words + 24), $sformatf(
          "timed layer took %0d cycles for %0d pairs",
          timed_last - timed_first + 1,
          2 * layers[TimedLayer].words
          ));

    // Check the second spilling layer wrote while the first still reloaded, and that a layer on
    // the same region waited for the report of the one before
    $display("overlap: layer %0d first write at cycle %0d, layer %0d done at cycle %0d",
             OverlapSecond, first_write[OverlapSecond], OverlapFirst, done_cycle[OverlapFirst]);
    check(first_write[OverlapSecond] != 0 && first_write[OverlapSecond] < done_cycle[OverlapFirst],
          "second spilling layer wrote nothing before the first layer's done");
    check(first_write[OverlapShared] > done_cycle[OverlapSecond], $sformatf(
          "layer %0d wrote at cycle %0d, before the done of layer %0d on its region at cycle %0d",
          OverlapShared,
          first_write[OverlapShared],
          OverlapSecond,
          done_cycle[OverlapSecond]
          ));
    check(done_cycle[OverlapAfter] > done_cycle[OverlapShared],
          "layer without spill reported before the spilling layer ahead of it");
    $display("tb_hn_psum: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
