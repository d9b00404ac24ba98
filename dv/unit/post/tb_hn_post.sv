// Post-processing unit testbench

module tb_hn_post;

  import hn_pkg::*;

  localparam int MESH_DIM = 4;
  localparam int NC = MESH_DIM * MESH_DIM;
  localparam int GROUPS = MESH_DIM;
  localparam int MEM_WORDS = GB_BANKS * GB_ROWS;
  localparam int WATCHDOG_CYCLES = 800000;
  localparam int GATHER_LIMIT = 9;
  localparam int PARAM_GROUP_WORDS = 9;

  logic clk;
  // Start the reset high, so that asserting it at time zero is a falling edge that clears
  // every flop at once
  logic rst_n = 1'b1;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic cmd_post_cfg_valid;
  logic post_cmd_cfg_ready;
  hn_post_cfg_t cmd_post_cfg;
  logic [NC-1:0] cluster_post_valid;
  logic [NC-1:0] post_cluster_ready;
  hn_psum_pair_t [NC-1:0] cluster_post_psum;
  logic [GROUPS-1:0] post_gbuf_write_valid;
  logic [GROUPS-1:0] gbuf_post_write_ready;
  hn_gb_req_t [GROUPS-1:0] post_gbuf_write_req;
  logic [GROUPS-1:0] post_gbuf_read_valid;
  logic [GROUPS-1:0] gbuf_post_read_ready;
  hn_gb_req_t [GROUPS-1:0] post_gbuf_read_req;
  logic [GROUPS-1:0] gbuf_post_rsp_valid;
  logic [GROUPS-1:0][WORD_W-1:0] gbuf_post_rsp_data;
  logic [GROUPS-1:0] gbuf_post_rsp_error;
  hn_gb_location_t [GROUPS-1:0] gbuf_post_rsp_location;
  logic post_cmd_done;
  logic post_cmd_ecc_valid;
  hn_gb_ecc_fault_t post_cmd_ecc;
  logic cmd_flush;
  logic cmd_flush_next;

  // Drive the early flush a cycle ahead of every flush, from a plain flag or, while armed, from a
  // read that the buffer takes in the cycle
  logic flush_early;
  logic flush_on_read;

  assign cmd_flush_next = flush_early
      | (flush_on_read && ((post_gbuf_read_valid & gbuf_post_read_ready) != '0));

  hn_post #(
      .MESH_DIM(MESH_DIM)
  ) u_post (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_post_cfg_valid    (cmd_post_cfg_valid),
      .post_cmd_cfg_ready    (post_cmd_cfg_ready),
      .cmd_post_cfg          (cmd_post_cfg),
      .cluster_post_valid    (cluster_post_valid),
      .post_cluster_ready    (post_cluster_ready),
      .cluster_post_psum     (cluster_post_psum),
      .post_gbuf_write_valid (post_gbuf_write_valid),
      .gbuf_post_write_ready (gbuf_post_write_ready),
      .post_gbuf_write_req   (post_gbuf_write_req),
      .post_gbuf_read_valid  (post_gbuf_read_valid),
      .gbuf_post_read_ready  (gbuf_post_read_ready),
      .post_gbuf_read_req    (post_gbuf_read_req),
      .gbuf_post_rsp_valid   (gbuf_post_rsp_valid),
      .gbuf_post_rsp_data    (gbuf_post_rsp_data),
      .gbuf_post_rsp_error   (gbuf_post_rsp_error),
      .gbuf_post_rsp_location(gbuf_post_rsp_location),
      .post_cmd_done         (post_cmd_done),
      .post_cmd_ecc_valid    (post_cmd_ecc_valid),
      .post_cmd_ecc          (post_cmd_ecc),
      .cmd_flush             (cmd_flush),
      .cmd_flush_next        (cmd_flush_next)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  int passed;
  int failed;
  int cycle;

  // Buffer contents, by bank * GB_ROWS + row
  logic [WORD_W-1:0] memory[MEM_WORDS];

  // Expected output words, by buffer address
  logic [WORD_W-1:0] expected_word[int];
  int expected_layer[int];
  string expected_detail[int];
  bit written[int];

  // Layers in flight, oldest first
  int layer_words_left[int];
  int layer_order[$];
  int layers_done;
  int next_layer_id;
  int next_row;
  bit next_parity;

  // Stimulus queues
  hn_psum_pair_t cluster_queue[NC][$];
  hn_post_cfg_t cfg_queue[$];

  // Knobs
  int valid_percent;
  int ready_percent;
  int group_ready_percent[GROUPS];

  // Buffer errors. Each read carries its layer, its kind, its bank and row, whether it is still
  // live and whether the buffer flags it. A read stops being live at a flush, and a read whose
  // layer post-processing has released is not live either.
  typedef enum int {
    READ_OTHER,
    READ_PARAM,
    READ_RESIDUAL
  } read_kind_e;

  typedef struct packed {
    int layer;
    bit parity;
    read_kind_e kind;
    int group;
    int block;
    hn_gb_location_t location;
    bit live;
    bit error;
  } read_info_t;

  typedef struct {
    int layer;
    bit parity;
    read_kind_e kind;
  } region_owner_t;

  typedef struct {
    int cycle;
    read_info_t read;
  } flagged_t;

  typedef struct {
    int cycle;
    hn_gb_ecc_fault_t fault;
  } report_t;

  region_owner_t region_owner[logic [$bits(hn_region_t)-1:0]];
  int layer_parity_of[int];
  int layer_blocks[int];
  hn_region_t layer_param_region[int];
  bit prefetch_cancelled_seen;
  bit prefetch_completed_seen;
  int release_cycle[int];
  int ecc_order[$];
  int residual_error_percent;
  int param_error_percent;
  bit flush_flags_all;
  int flag_layer;
  int flag_group;
  int flag_block;
  int flag_returns;
  int flag_last_return;
  flagged_t flagged_reads[$];
  report_t reports[$];
  int ecc_discarded;
  bit [1:0] residual_parity_q1;
  bit [1:0] residual_parity_q2;
  bit [1:0] reported_parity_q1;

  function automatic void fail(string message);
    failed++;
    $display("[%0d] FAIL %s", cycle, message);
  endfunction

  // Locate a region word, written from the region rule
  function automatic int locate(hn_region_t region, int index);
    int k;
    int low;
    int high;
    int bank;
    int row;
    k = int'(region.bank_log2);
    low = index & ((1 << k) - 1);
    high = (index >> k) & ((1 << k) - 1);
    bank = int'(region.first_bank) | (low ^ high);
    row = int'(region.base_row) + (index >> k);
    return bank * GB_ROWS + row;
  endfunction

  // Take fresh rows for a region of a given size
  function automatic hn_region_t make_region(int words);
    hn_region_t region;
    int k;
    int rows;
    k = $urandom_range(0, 3);
    rows = (words + (1 << k) - 1) >> k;
    if (rows < 1) rows = 1;
    if (next_row + rows > GB_ROWS) next_row = 0;
    region = '0;
    region.bank_log2 = 2'(k);
    region.first_bank = GB_BANK_W'($urandom_range(0, (GB_BANKS >> k) - 1) << k);
    region.base_row = GB_ROW_W'(next_row);
    region.row_count = 12'(rows);
    next_row += rows;
    return region;
  endfunction

  function automatic logic [31:0] random_word32();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0: return 32'h7fff_ffff;
      1: return 32'h8000_0000;
      2: return 32'h0000_0000;
      3: return 32'hffff_ffff;
      4: return 32'($urandom_range(0, 255));
      5: return -32'($urandom_range(0, 255));
      default: return $urandom;
    endcase
  endfunction

  // Reference lane arithmetic for one channel
  function automatic logic [7:0] reference_lane(
      logic [31:0] acc, logic [31:0] bias, logic [31:0] scale, int shift, bit use_residual,
      logic [7:0] residual, hn_act_mode_e mode, logic [7:0] act_max);
    int t;
    longint product;
    longint value;
    int limited;
    t = int'(acc) + int'(bias);
    product = longint'(t) * longint'(int'(scale));
    if (shift == 0) begin
      value = product;
    end else begin
      value = (product + (longint'(1) << (shift - 1))) >>> shift;
    end
    if (use_residual) value = value + longint'(byte'(residual));
    if (value > 127) limited = 127;
    else if (value < -128) limited = -128;
    else limited = int'(value);
    if (mode == ACT_RELU || mode == ACT_RELU6) begin
      if (limited < 0) limited = 0;
      if (mode == ACT_RELU6 && limited > int'(byte'(act_max))) limited = int'(byte'(act_max));
    end
    return 8'(limited);
  endfunction

  // Pool four finished values as the specification defines
  function automatic logic [7:0] reference_pool(hn_pool_mode_e mode, logic [7:0] values[4]);
    int pooled;
    int sum;
    pooled = int'(byte'(values[0]));
    sum = 0;
    for (int position = 0; position < 4; position++) begin
      if (int'(byte'(values[position])) > pooled) pooled = int'(byte'(values[position]));
      sum += int'(byte'(values[position]));
    end
    if (mode == POOL_AVG) pooled = (sum + 2) >>> 2;
    return 8'(pooled);
  endfunction

  // ---------------------------------------------------------------------------
  // Layer generation
  // ---------------------------------------------------------------------------

  // One channel range over up to four pixels, delivered pixel by pixel
  typedef struct {
    int pixel[4];
    int count;
    int first;
    int last;
  } task_t;

  // Emit the pairs of one channel range of each pixel of a task
  function automatic void task_pairs(task_t work, int out_width, bit long_row, bit parity,
                                     logic [31:0] acc[int], ref hn_psum_pair_t pairs[$]);
    int channel;
    hn_psum_pair_t pair;
    int row;
    int col;
    for (int item = 0; item < work.count; item++) begin
      row = work.pixel[item] / out_width;
      col = work.pixel[item] % out_width;
      if (long_row) begin
        col = work.pixel[item];
        row = 0;
      end
      channel = work.first;
      if (work.first > 0 && $urandom_range(0, 2) == 0) begin
        channel = work.first - 1;
      end
      while (channel < work.last) begin
        pair = '0;
        pair.layer_parity = parity;
        pair.row = OUT_ROW_W'(row);
        pair.col = OUT_COL_W'(col);
        pair.channel = OUT_CH_W'(channel);
        pair.lane_valid[0] = (channel >= work.first);
        pair.lane_valid[1] = (channel + 1 < work.last);
        pair.value[0] = pair.lane_valid[0] ? acc[work.pixel[item]*4096+channel] : $urandom;
        pair.value[1] = pair.lane_valid[1] ? acc[work.pixel[item]*4096+channel+1] : $urandom;
        pairs.push_back(pair);
        channel += 2;
      end
    end
  endfunction

  // Order the four pixels of a window: column by column, row by row, or shuffled
  function automatic task_t window_task(int top, int left, int out_width, int first, int last);
    task_t item;
    int order[4];
    int pick;
    order = '{0, 2, 1, 3};
    pick  = $urandom_range(0, 2);
    if (pick == 1) order = '{0, 1, 2, 3};
    if (pick == 2) begin
      for (int position = 3; position > 0; position--) begin
        int other;
        int value;
        other = $urandom_range(0, position);
        value = order[position];
        order[position] = order[other];
        order[other] = value;
      end
    end
    for (int position = 0; position < 4; position++) begin
      item.pixel[position] = (top + order[position] / 2) * out_width + left + order[position] % 2;
    end
    item.count = 4;
    item.first = first;
    item.last  = last;
    return item;
  endfunction

  // Pick an active cluster for a task. With a last-block cluster the last block goes to that
  // cluster alone and every other block to the other active clusters.
  function automatic int pick_cluster(logic [NC-1:0] active, bit last_block,
                                      int last_block_cluster);
    int pick;
    if (last_block_cluster >= 0 && last_block) return last_block_cluster;
    do pick = $urandom_range(0, NC - 1); while (!active[pick] || pick == last_block_cluster);
    return pick;
  endfunction

  function automatic task_t pixel_task(int pixel, int first, int last);
    task_t item;
    item.pixel = '{pixel, 0, 0, 0};
    item.count = 1;
    item.first = first;
    item.last  = last;
    return item;
  endfunction

  // Build one layer: pool -1 picks a pooling mode at random
  task automatic make_layer(int max_pixels, int max_channels, int cluster_percent,
                            int fixed_channels = 0, logic [NC-1:0] fixed_clusters = '0,
                            int pool = 0, int fixed_height = 0, int fixed_width = 0,
                            bit open_all = 1'b0, int last_block_cluster = -1);
    hn_post_cfg_t cfg;
    hn_pool_mode_e pool_mode;
    int out_height;
    int out_width;
    int pooled_height;
    int pooled_width;
    int out_w_eff;
    int out_channels;
    int cgroups;
    int pixels;
    int blocks;
    int words;
    bit long_row;
    bit pad_lanes;
    int layer_id;
    logic [NC-1:0] active;
    logic [NC-1:0] to_post;
    logic [31:0] acc[int];
    logic [31:0] bias[int];
    logic [31:0] scale[int];
    int shift[int];
    task_t work[NC][$];
    hn_psum_pair_t pairs[$];
    int pick;

    layer_id  = next_layer_id++;
    pool_mode = (pool < 0) ? hn_pool_mode_e'($urandom_range(0, 2)) : hn_pool_mode_e'(pool);
    if (pool_mode != POOL_NONE) begin
      out_height = $urandom_range(2, 5);
      out_width  = $urandom_range(2, (max_pixels / out_height > 2) ? max_pixels / out_height : 2);
    end else begin
      out_height = $urandom_range(1, max_pixels > 4 ? 4 : max_pixels);
      out_width  = $urandom_range(1, max_pixels / out_height);
    end
    if (fixed_height > 0) out_height = fixed_height;
    if (fixed_width > 0) out_width = fixed_width;
    pooled_height = (pool_mode != POOL_NONE) ? out_height / 2 : out_height;
    pooled_width = (pool_mode != POOL_NONE) ? out_width / 2 : out_width;
    out_w_eff = pooled_width;
    out_channels = (fixed_channels > 0) ? fixed_channels : $urandom_range(1, max_channels);
    cgroups = (out_channels + 7) / 8;
    pixels = out_height * out_width;
    blocks = (cgroups + 1) / 2;
    words = pooled_height * pooled_width * cgroups;
    long_row = (pool_mode == POOL_NONE) && ($urandom_range(0, 3) == 0);
    pad_lanes = 1'($urandom_range(0, 1));

    cfg = '0;
    cfg.layer_parity = next_parity;
    cfg.layer.out_channels = 16'(out_channels);
    cfg.layer.out_height = 16'(out_height);
    cfg.layer.out_width = 16'(out_width);
    cfg.layer.act_mode = hn_act_mode_e'($urandom_range(0, 2));
    cfg.layer.act_max = ($urandom_range(0, 7) == 0) ? 8'($urandom) : 8'($urandom_range(0, 127));
    cfg.layer.residual_enable = 8'($urandom_range(0, 1));
    cfg.layer.pool_mode = pool_mode;
    cfg.layer.output_region = make_region(words);
    cfg.layer.residual_region = make_region(pixels * cgroups);
    cfg.layer.param_region = make_region(cgroups * 16);

    // Fill parameters
    for (int channel = 0; channel < cgroups * 8; channel++) begin
      bias[channel] = random_word32();
      scale[channel] = ($urandom_range(0, 3) == 0) ? random_word32() :
          32'($urandom_range(1, 1 << 20));
      case ($urandom_range(
          0, 5
      ))
        0: shift[channel] = 0;
        1: shift[channel] = 63;
        2: shift[channel] = $urandom_range(0, 63);
        default: shift[channel] = $urandom_range(16, 40);
      endcase
    end
    for (int group = 0; group < cgroups; group++) begin
      logic [WORD_W-1:0] shifts;
      shifts = '0;
      for (int slot = 0; slot < 8; slot++) begin
        memory[locate(cfg.layer.param_region, group*16+slot)] = {scale[group*8+slot],
                                                                 bias[group*8+slot]};
        shifts[8*slot+:8] = 8'(shift[group*8+slot]) | (8'($urandom_range(0, 3)) << 6);
      end
      memory[locate(cfg.layer.param_region, group*16+8)] = shifts;
      for (int reserved = 9; reserved < 16; reserved++) begin
        memory[locate(cfg.layer.param_region, group*16+reserved)] = {$urandom, $urandom};
      end
    end

    // Fill residuals, laid out like the output before pooling
    for (int index = 0; index < pixels * cgroups; index++) begin
      memory[locate(cfg.layer.residual_region, index)] = {$urandom, $urandom};
    end

    // Choose clusters and spread channel blocks over them
    if (fixed_clusters != '0) begin
      active  = fixed_clusters;
      to_post = fixed_clusters;
    end else begin
      do begin
        for (int cluster = 0; cluster < NC; cluster++) begin
          active[cluster] = ($urandom_range(0, 99) < cluster_percent);
        end
      end while (active == '0);
      to_post = active;
      if ($urandom_range(0, 3) == 0) to_post[$urandom_range(0, NC-1)] = 1'b1;
    end
    for (int cluster = 0; cluster < NC; cluster++) begin
      cfg.cluster_to_post[cluster] = to_post[cluster];
    end

    for (int pixel = 0; pixel < pixels; pixel++) begin
      for (int channel = 0; channel < cgroups * 8; channel++) begin
        acc[pixel*4096+channel] = random_word32();
      end
    end

    // Give each window, or each pixel when not pooled, of each block to one cluster
    for (int block = 0; block < blocks; block++) begin
      int last;
      last = (block * 16 + 16 < cgroups * 8) ? block * 16 + 16 : cgroups * 8;
      if (!pad_lanes && last > out_channels) last = out_channels;
      if (pool_mode != POOL_NONE) begin
        for (int top = 0; top < out_height; top += 2) begin
          for (int left = 0; left < out_width; left += 2) begin
            pick = pick_cluster(active, block == blocks - 1, last_block_cluster);
            if (top + 1 < out_height && left + 1 < out_width) begin
              work[pick].push_back(window_task(top, left, out_width, block * 16, last));
            end else begin
              // Pixels of the odd last row or column are delivered and dropped
              work[pick].push_back(pixel_task(top * out_width + left, block * 16, last));
              if (left + 1 < out_width) begin
                work[pick].push_back(pixel_task(top * out_width + left + 1, block * 16, last));
              end
              if (top + 1 < out_height) begin
                work[pick].push_back(pixel_task((top + 1) * out_width + left, block * 16, last));
              end
            end
          end
        end
      end else begin
        for (int pixel = 0; pixel < pixels; pixel++) begin
          pick = pick_cluster(active, block == blocks - 1, last_block_cluster);
          work[pick].push_back(pixel_task(pixel, block * 16, last));
        end
      end
    end

    // Emit each cluster's pairs, two ranges interleaved at a time, or open every word first
    for (int cluster = 0; cluster < NC; cluster++) begin
      if (!to_post[cluster]) continue;
      if (open_all) begin
        hn_psum_pair_t rest[$];
        while (work[cluster].size() > 0) begin
          hn_psum_pair_t task_list[$];
          task_pairs(work[cluster].pop_front(), out_width, long_row, next_parity, acc, task_list);
          pairs.push_back(task_list.pop_front());
          while (task_list.size() > 0) rest.push_back(task_list.pop_front());
        end
        while (rest.size() > 0) pairs.push_back(rest.pop_front());
      end
      if (last_block_cluster < 0 && $urandom_range(0, 2) == 0) work[cluster].shuffle();
      while (work[cluster].size() > 0) begin
        hn_psum_pair_t first_pairs [$];
        hn_psum_pair_t second_pairs[$];
        task_pairs(work[cluster].pop_front(), out_width, long_row, next_parity, acc, first_pairs);
        if (work[cluster].size() > 0 && last_block_cluster < 0 && $urandom_range(0, 1) == 1) begin
          task_pairs(work[cluster].pop_front(), out_width, long_row, next_parity, acc,
                     second_pairs);
        end
        while (first_pairs.size() > 0 || second_pairs.size() > 0) begin
          if (second_pairs.size() == 0 || (first_pairs.size() > 0 && $urandom_range(
                  0, 1
              ) == 0)) begin
            pairs.push_back(first_pairs.pop_front());
          end else begin
            pairs.push_back(second_pairs.pop_front());
          end
        end
      end
      if (pairs.size() == 0) begin
        hn_psum_pair_t marker;
        marker = '0;
        marker.layer_parity = next_parity;
        marker.channel = OUT_CH_W'($urandom_range(0, 63));
        pairs.push_back(marker);
      end
      pairs[pairs.size()-1].end_marker = 1'b1;
      while (pairs.size() > 0) cluster_queue[cluster].push_back(pairs.pop_front());
    end

    expect_layer(layer_id, cfg, pooled_height, pooled_width, acc, bias, scale, shift);
    layer_words_left[layer_id] = words;
    layer_order.push_back(layer_id);
    ecc_order.push_back(layer_id);
    region_owner[cfg.layer.param_region] = '{layer_id, next_parity, READ_PARAM};
    region_owner[cfg.layer.residual_region] = '{layer_id, next_parity, READ_RESIDUAL};
    layer_parity_of[layer_id] = int'(next_parity);
    layer_blocks[layer_id] = blocks;
    layer_param_region[layer_id] = cfg.layer.param_region;
    cfg_queue.push_back(cfg);
    next_parity = ~next_parity;
    $display(
        "[%0d] layer %0d: %0dx%0d pixels, %0d channels, %0d words, act %0d, residual %0d, pool %0d",
        cycle, layer_id, out_height, out_width, out_channels, words, cfg.layer.act_mode,
        cfg.layer.residual_enable[0], pool_mode);
  endtask

  // Compute the expected words of a layer from the reference steps
  task automatic expect_layer(int layer_id, hn_post_cfg_t cfg, int pooled_height, int pooled_width,
                              logic [31:0] acc[int], logic [31:0] bias[int],
                              logic [31:0] scale[int], int shift[int]);
    int out_width;
    int out_channels;
    int cgroups;
    int window;
    bit pooled;
    pooled = (cfg.layer.pool_mode != POOL_NONE);
    window = pooled ? 2 : 1;
    out_width = int'(cfg.layer.out_width);
    out_channels = int'(cfg.layer.out_channels);
    cgroups = (out_channels + 7) / 8;
    for (int row = 0; row < pooled_height; row++) begin
      for (int col = 0; col < pooled_width; col++) begin
        for (int group = 0; group < cgroups; group++) begin
          int index;
          int address;
          logic [WORD_W-1:0] data;
          string detail;
          index  = (row * pooled_width + col) * cgroups + group;
          data   = '0;
          detail = "";
          for (int slot = 0; slot < 8; slot++) begin
            int channel;
            logic [7:0] values[4];
            channel = group * 8 + slot;
            if (channel >= out_channels) continue;
            for (int position = 0; position < window * window; position++) begin
              int pixel;
              logic [WORD_W-1:0] residual;
              pixel = (row * window + position / 2) * out_width + col * window + position % 2;
              residual = memory[locate(cfg.layer.residual_region, pixel*cgroups+group)];
              values[position] = reference_lane(
                  acc[pixel*4096+channel],
                  bias[channel],
                  scale[channel],
                  shift[channel],
                  cfg.layer.residual_enable[0],
                  residual[8*slot+:8],
                  cfg.layer.act_mode,
                  cfg.layer.act_max
              );
              detail = {
                detail,
                $sformatf(
                    "\n  byte %0d pixel %0d: acc %08h bias %08h scale %08h shift %0d residual %02h -> %02h",
                    slot,
                    pixel,
                    acc[pixel*4096+channel],
                    bias[channel],
                    scale[channel],
                    shift[channel],
                    residual[8*slot+:8],
                    values[position]
                )
              };
            end
            data[8*slot+:8] = pooled ? reference_pool(cfg.layer.pool_mode, values) : values[0];
          end
          address = locate(cfg.layer.output_region, index);
          expected_word[address] = data;
          expected_layer[address] = layer_id;
          expected_detail[address] = detail;
          written.delete(address);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers and buffer model
  // ---------------------------------------------------------------------------

  bit traffic_stop;

  // Clusters
  always @(posedge clk) begin
    for (int cluster = 0; cluster < NC; cluster++) begin
      if (!rst_n || cmd_flush || traffic_stop) begin
        cluster_post_valid[cluster] <= 1'b0;
      end else if (!cluster_post_valid[cluster] || post_cluster_ready[cluster]) begin
        if (cluster_queue[cluster].size() > 0 && $urandom_range(0, 99) < valid_percent) begin
          cluster_post_valid[cluster] <= 1'b1;
          cluster_post_psum[cluster]  <= cluster_queue[cluster].pop_front();
        end else begin
          cluster_post_valid[cluster] <= 1'b0;
          cluster_post_psum[cluster] <= $bits(
              hn_psum_pair_t
          )'({
            $urandom, $urandom, $urandom, $urandom
          });
        end
      end
    end
  end

  // Configurations
  always @(posedge clk) begin
    if (!rst_n || cmd_flush || traffic_stop) begin
      cmd_post_cfg_valid <= 1'b0;
    end else if (!cmd_post_cfg_valid || post_cmd_cfg_ready) begin
      if (cfg_queue.size() > 0 && $urandom_range(0, 3) != 0) begin
        cmd_post_cfg_valid <= 1'b1;
        cmd_post_cfg <= cfg_queue.pop_front();
      end else begin
        cmd_post_cfg_valid <= 1'b0;
      end
    end
  end

  // Buffer ports with random readiness and a fixed read latency
  logic [GROUPS-1:0][GB_READ_LATENCY-1:0] read_pipe_valid;
  logic [GROUPS-1:0][GB_READ_LATENCY-1:0][WORD_W-1:0] read_pipe_data;
  read_info_t read_pipe_info[GROUPS][GB_READ_LATENCY];

  // Describe a read as it is accepted, and decide whether the buffer flags it
  function automatic read_info_t describe_read(int group, hn_gb_req_t request);
    read_info_t info;
    int address;
    address = locate(request.region, int'(request.index));
    info.layer = -1;
    info.parity = 1'b0;
    info.kind = READ_OTHER;
    if (region_owner.exists(request.region)) begin
      info.layer  = region_owner[request.region].layer;
      info.parity = region_owner[request.region].parity;
      info.kind   = region_owner[request.region].kind;
    end
    info.group = group;
    info.block = int'(request.index) >> 5;
    info.location.bank = GB_BANK_W'(address / GB_ROWS);
    info.location.row = GB_ROW_W'(address % GB_ROWS);
    info.live = 1'b1;
    if (flag_layer >= 0) begin
      info.error = (info.layer == flag_layer) && (info.kind == READ_PARAM) && (group == flag_group)
          && (info.block == flag_block);
    end else if (info.kind == READ_RESIDUAL) begin
      info.error = ($urandom_range(0, 99) < residual_error_percent);
    end else begin
      info.error = ($urandom_range(0, 99) < param_error_percent);
    end
    return info;
  endfunction

  always @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (!rst_n) begin
        gbuf_post_write_ready[group] <= 1'b0;
        gbuf_post_read_ready[group] <= 1'b0;
        read_pipe_valid[group] <= '0;
      end else begin
        gbuf_post_write_ready[group] <= ($urandom_range(0, 99) < ready_percent);
        gbuf_post_read_ready[group] <= ($urandom_range(
            0, 99
        ) < ((group_ready_percent[group] >= 0) ? group_ready_percent[group] : ready_percent));
        read_pipe_valid[group] <= {
          read_pipe_valid[group][GB_READ_LATENCY-2:0],
          post_gbuf_read_valid[group] & gbuf_post_read_ready[group]
        };
        for (int stage = GB_READ_LATENCY - 1; stage > 0; stage--) begin
          read_info_t info;
          info = read_pipe_info[group][stage-1];
          if (cmd_flush) begin
            info.live = 1'b0;
            if (flush_flags_all) info.error = 1'b1;
          end
          read_pipe_data[group][stage] <= read_pipe_data[group][stage-1];
          read_pipe_info[group][stage] <= info;
        end
        read_pipe_info[group][0] <= describe_read(group, post_gbuf_read_req[group]);
        read_pipe_data[group][0] <= memory[locate(
            post_gbuf_read_req[group].region, int'(post_gbuf_read_req[group].index)
        )];
      end
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      gbuf_post_rsp_valid[group] = read_pipe_valid[group][GB_READ_LATENCY-1];
      gbuf_post_rsp_data[group] = read_pipe_valid[group][GB_READ_LATENCY-1]
          ? read_pipe_data[group][GB_READ_LATENCY-1] : {$urandom, $urandom};
      gbuf_post_rsp_error[group] = read_pipe_valid[group][GB_READ_LATENCY-1]
          && read_pipe_info[group][GB_READ_LATENCY-1].error;
      gbuf_post_rsp_location[group] = read_pipe_info[group][GB_READ_LATENCY-1].location;
    end
  end

  // Count buffer reads per group
  longint group_reads[GROUPS];

  always @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (rst_n && post_gbuf_read_valid[group] && gbuf_post_read_ready[group]) begin
        group_reads[group] <= group_reads[group] + 1;
      end
    end
  end

  // Check every written word
  always @(posedge clk) begin
    if (rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (post_gbuf_write_valid[group] && gbuf_post_write_ready[group]) begin
          int address;
          address =
              locate(post_gbuf_write_req[group].region, int'(post_gbuf_write_req[group].index));
          if (!expected_word.exists(address)) begin
            fail($sformatf(
                 "group %0d wrote unexpected index %0d", group, post_gbuf_write_req[group].index));
          end else if (written.exists(address)) begin
            fail($sformatf(
                 "group %0d wrote index %0d twice", group, post_gbuf_write_req[group].index));
          end else if (post_gbuf_write_req[group].wdata !== expected_word[address]) begin
            fail($sformatf(
                 "layer %0d index %0d: got %016h, expected %016h",
                 expected_layer[address],
                 post_gbuf_write_req[group].index,
                 post_gbuf_write_req[group].wdata,
                 expected_word[address]
                 ));
            $display("%s", expected_detail[address]);
            written[address] = 1'b1;
            layer_words_left[expected_layer[address]]--;
          end else begin
            passed++;
            written[address] = 1'b1;
            layer_words_left[expected_layer[address]]--;
          end
        end
      end
    end
  end

  // Check each done pulse retires the oldest layer with every word written
  always @(posedge clk) begin
    if (rst_n && post_cmd_done) begin
      if (layer_order.size() == 0) begin
        fail("done pulse with no layer outstanding");
      end else begin
        int layer_id;
        layer_id = layer_order.pop_front();
        if (layer_words_left[layer_id] != 0) begin
          fail($sformatf(
               "layer %0d done with %0d words missing", layer_id, layer_words_left[layer_id]));
        end else begin
          passed++;
        end
        layers_done++;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Error reports. Each report names a word flagged on a live read of its parity: a residual word
  // one or two cycles before, a parameter word any time before. A flagged live residual word is
  // reported in the next cycle or, when that cycle reports the other parity, in the one after.
  always @(posedge clk) begin
    if (!rst_n) begin
      residual_parity_q1 = '0;
      residual_parity_q2 = '0;
      reported_parity_q1 = '0;
    end else begin
      bit [1:0] residual_parity;
      residual_parity = '0;
      if (post_cmd_done && ecc_order.size() > 0) release_cycle[ecc_order.pop_front()] = cycle;
      for (int group = 0; group < GROUPS; group++) begin
        read_info_t info;
        info = read_pipe_info[group][GB_READ_LATENCY-1];
        if (gbuf_post_rsp_valid[group] && info.kind == READ_PARAM && info.layer == flag_layer
            && info.group == flag_group && info.block == flag_block) begin
          flag_returns++;
          flag_last_return = cycle;
        end
        if (gbuf_post_rsp_valid[group] && gbuf_post_rsp_error[group]) begin
          if (info.live && !cmd_flush && info.kind != READ_OTHER && !release_cycle.exists(
                  info.layer
              )) begin
            flagged_reads.push_back('{cycle, info});
            if (info.kind == READ_RESIDUAL) residual_parity[info.parity] = 1'b1;
          end else begin
            ecc_discarded++;
          end
        end
      end

      if (post_cmd_ecc_valid) begin
        bit named;
        named = 1'b0;
        foreach (flagged_reads[item]) begin
          if (flagged_reads[item].read.parity == post_cmd_ecc.layer_parity
              && flagged_reads[item].read.location == post_cmd_ecc.location
              && flagged_reads[item].cycle < cycle
              && (flagged_reads[item].read.kind == READ_PARAM
                  || flagged_reads[item].cycle >= cycle - 2)) begin
            named = 1'b1;
          end
        end
        if (!named) begin
          fail($sformatf(
               "error report of parity %0d, bank %0d, row %0d names no flagged live read",
               post_cmd_ecc.layer_parity,
               post_cmd_ecc.location.bank,
               post_cmd_ecc.location.row
               ));
        end else begin
          passed++;
        end
        reports.push_back('{cycle, post_cmd_ecc});
      end
      for (int parity = 0; parity < 2; parity++) begin
        if (residual_parity_q2[parity] && !reported_parity_q1[parity]) begin
          if (!post_cmd_ecc_valid || post_cmd_ecc.layer_parity != 1'(parity)) begin
            fail($sformatf("flagged live residual word of parity %0d not reported", parity));
          end else begin
            passed++;
          end
        end
      end
      residual_parity_q2 = residual_parity_q1;
      residual_parity_q1 = residual_parity;
      reported_parity_q1 = {
        post_cmd_ecc_valid && post_cmd_ecc.layer_parity,
        post_cmd_ecc_valid && !post_cmd_ecc.layer_parity
      };
    end
  end

  // Whether a report of the layer's parity names one of the given words within a window
  function automatic bit reported_in(int layer_id, hn_gb_location_t locations[$], int first,
                                     int last);
    foreach (reports[item]) begin
      if (reports[item].cycle > first && reports[item].cycle <= last
          && int'(reports[item].fault.layer_parity) == layer_parity_of[layer_id]) begin
        foreach (locations[place]) begin
          if (reports[item].fault.location == locations[place]) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Check that a layer of one channel block reports a flagged live parameter word before its
  // release ends. Such a layer never prefetches, so every fill of it is used and completes.
  task automatic check_param_reports(int first_layer, int last_layer);
    for (int layer_id = first_layer; layer_id < last_layer; layer_id++) begin
      hn_gb_location_t locations[$];
      int first;
      first = -1;
      foreach (flagged_reads[item]) begin
        if (flagged_reads[item].read.layer == layer_id
            && flagged_reads[item].read.kind == READ_PARAM) begin
          if (first < 0) first = flagged_reads[item].cycle;
          locations.push_back(flagged_reads[item].read.location);
        end
      end
      if (first < 0 || layer_blocks[layer_id] != 1 || !release_cycle.exists(layer_id)) continue;
      if (!reported_in(layer_id, locations, first, release_cycle[layer_id] + 2)) begin
        fail($sformatf("layer %0d: flagged parameter words never reported", layer_id));
      end else begin
        passed++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic wait_idle(int limit, string name);
    int waited;
    waited = 0;
    while (layer_order.size() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (layer_order.size() > 0) begin
      fail($sformatf(
           "%s: %0d layers still outstanding after %0d cycles", name, layer_order.size(), limit));
    end
  endtask

  task automatic run_layers(string name, int count, int max_pixels, int max_channels,
                            int cluster_percent, int valid, int ready, int pool = 0);
    int done_before;
    done_before   = layers_done;
    valid_percent = valid;
    ready_percent = ready;
    $display("[%0d] %s: %0d layers", cycle, name, count);
    for (int layer = 0; layer < count; layer++) begin
      make_layer(max_pixels, max_channels, cluster_percent, 0, '0, pool);
    end
    wait_idle(60000, name);
    $display("[%0d] %s: %0d layers retired", cycle, name, layers_done - done_before);
  endtask

  // Run one layer fed by group 0 only; a group with no cluster in the layer has nothing to read
  task automatic quiet_groups(string name);
    longint reads_before[GROUPS];
    int done_before;
    done_before   = layers_done;
    valid_percent = 80;
    ready_percent = 70;
    $display("[%0d] %s: one 32-channel layer from cluster 0", cycle, name);
    foreach (group_reads[group]) reads_before[group] = group_reads[group];
    make_layer(8, 32, 100, 32, NC'(1));
    wait_idle(20000, name);
    repeat (40) @(posedge clk);
    for (int group = 1; group < GROUPS; group++) begin
      if (group_reads[group] != reads_before[group]) begin
        fail($sformatf(
             "%s: group %0d made %0d buffer reads with no cluster in the layer",
             name,
             group,
             group_reads[group] - reads_before[group]
             ));
      end else begin
        passed++;
      end
    end
    $display("[%0d] %s: %0d layers retired, group 0 made %0d reads", cycle, name,
             layers_done - done_before, group_reads[0] - reads_before[0]);
  endtask

  // Run pooled layers of fixed odd and even shapes in both modes
  task automatic pooled_shapes(string name);
    int done_before;
    done_before   = layers_done;
    valid_percent = 70;
    ready_percent = 60;
    $display("[%0d] %s: odd and even heights and widths", cycle, name);
    for (int shape = 0; shape < 8; shape++) begin
      make_layer(0, 24, 40, 0, '0, 1 + shape % 2, 2 + (shape / 2) % 2 + 2 * (shape / 4),
                 3 + 4 * (shape % 2) + shape / 2);
    end
    wait_idle(60000, name);
    $display("[%0d] %s: %0d layers retired", cycle, name, layers_done - done_before);
  endtask

  // Open a number of words in one cluster before any of them completes
  task automatic gather_open(string name, int words, int pool);
    int done_before;
    done_before   = layers_done;
    valid_percent = 90;
    ready_percent = 50;
    $display("[%0d] %s: %0d words open at once in cluster 0", cycle, name, words);
    if (pool == 0) make_layer(0, 8, 100, 8, NC'(1), 0, 1, words, 1'b1);
    else make_layer(0, 8, 100, 8, NC'(1), pool, 2, 2 * words, 1'b1);
    wait_idle(20000, name);
    $display("[%0d] %s: %0d layers retired", cycle, name, layers_done - done_before);
  endtask

  // Past the gather's limit the pair stalls until a flush, which is why validation refuses it
  task automatic gather_past_limit(string name);
    int waited;
    bit stalled;
    valid_percent = 90;
    ready_percent = 50;
    $display("[%0d] %s: %0d words open at once in cluster 0", cycle, name, GATHER_LIMIT + 1);
    make_layer(0, 8, 100, 8, NC'(1), 0, 1, GATHER_LIMIT + 1, 1'b1);
    stalled = 1'b0;
    for (waited = 0; waited < 4000 && !stalled; waited++) begin
      @(posedge clk);
      stalled = (cluster_queue[0].size() > 0) && (layer_order.size() == 1)
          && u_post.gen_group[0].u_group.gen_pair[0].u_pair.u_gather.in_valid
          && !u_post.gen_group[0].u_group.gen_pair[0].u_pair.u_gather.in_ready;
    end
    repeat (1999) @(posedge clk);
    flush_early <= 1'b1;
    @(posedge clk);
    if (!stalled || layer_order.size() != 1 || cluster_queue[0].size() == 0) begin
      fail($sformatf("%s: expected the gather to stall with %0d words open", name, GATHER_LIMIT + 1
           ));
    end else begin
      passed++;
    end
    $display("[%0d] %s: stalled %0d, flushing", cycle, name, stalled);
    hold_flush();
    @(posedge clk);
  endtask

  // Flag words on live residual and parameter reads, in layers of one channel block at full rate
  // and in mixed layers under backpressure
  task automatic buffer_errors(string name);
    int first_layer;
    first_layer = next_layer_id;
    residual_error_percent = 5;
    param_error_percent = 5;
    run_layers({name, " full rate"}, 6, 24, 16, 100, 100, 100);
    run_layers({name, " backpressure"}, 8, 20, 40, 60, 70, 50, -1);
    residual_error_percent = 0;
    param_error_percent = 0;
    repeat (4) @(posedge clk);
    check_param_reports(first_layer, next_layer_id);
  endtask

  // Flush while flagged words are in flight. Every read the flush catches is flagged and must
  // stay silent.
  task automatic flush_with_errors(string name);
    int discarded_before;
    $display("[%0d] %s: traffic with flagged words, then flush", cycle, name);
    discarded_before = ecc_discarded;
    valid_percent = 80;
    ready_percent = 70;
    residual_error_percent = 5;
    param_error_percent = 5;
    flush_flags_all = 1'b1;
    for (int layer = 0; layer < 4; layer++) make_layer(20, 40, 50, 0, '0, -1);
    repeat ($urandom_range(20, 150) - 1) @(posedge clk);
    flush_on_read <= 1'b1;
    @(posedge clk);
    for (int waited = 0; waited < 2000 && layer_order.size() > 0; waited++) begin
      if ((post_gbuf_read_valid & gbuf_post_read_ready) != '0) break;
      @(posedge clk);
    end

    // Start the flush a cycle later when the wait ended without a read, because the early flush
    // was not raised in the last cycle
    if (!cmd_flush_next) begin
      flush_on_read <= 1'b0;
      flush_early   <= 1'b1;
      @(posedge clk);
    end
    hold_flush();
    flush_flags_all = 1'b0;
    residual_error_percent = 0;
    param_error_percent = 0;
    @(posedge clk);
    $display("[%0d] %s: %0d flagged words dropped", cycle, name, ecc_discarded - discarded_before);
  endtask

  // One layer of three channel blocks: cluster 0 takes blocks 0 and 1 and cluster 15 block 2,
  // so cluster 0's pair prefetches block 2 and never uses it. Every word of that prefetch is
  // flagged. With a slow read port in group 0 the release cancels the prefetch, which must stay
  // silent, and with a fast one the prefetch completes first and must be reported.
  task automatic prefetch_errors(string name, int group_ready);
    int layer_id;
    int release_at;
    bit complete;
    hn_gb_location_t locations[$];
    $display("[%0d] %s: group 0 reads at %0d%%", cycle, name, group_ready);
    valid_percent = 90;
    ready_percent = 90;
    group_ready_percent[0] = group_ready;
    layer_id = next_layer_id;
    flag_layer = layer_id;
    flag_group = 0;
    flag_block = 2;
    flag_returns = 0;
    flag_last_return = 0;
    make_layer(0, 48, 100, 48, NC'(1) | (NC'(1) << (NC - 1)), 0, 1, 4, 1'b0, NC - 1);
    wait_idle(40000, name);
    repeat (10) @(posedge clk);
    group_ready_percent[0] = -1;
    flag_layer = -1;
    for (int half = 0; half < 2; half++) begin
      for (int word = 0; word < PARAM_GROUP_WORDS; word++) begin
        int address;
        hn_gb_location_t location;
        address = locate(layer_param_region[layer_id], 2 * 32 + half * 16 + word);
        location.bank = GB_BANK_W'(address / GB_ROWS);
        location.row = GB_ROW_W'(address % GB_ROWS);
        locations.push_back(location);
      end
    end
    if (!release_cycle.exists(layer_id) || flag_returns == 0) begin
      fail($sformatf("%s: layer %0d made no prefetch of block 2 in group 0", name, layer_id));
      return;
    end
    release_at = release_cycle[layer_id];
    complete   = (flag_returns == 2 * PARAM_GROUP_WORDS) && (flag_last_return < release_at);
    $display("[%0d] %s: %0d prefetched words returned, the last at %0d, release at %0d", cycle,
             name, flag_returns, flag_last_return, release_at);
    if (complete) begin
      prefetch_completed_seen = 1'b1;
      if (!reported_in(layer_id, locations, 0, release_at + 2)) begin
        fail($sformatf("%s: completed prefetch with flagged words not reported", name));
      end else begin
        passed++;
      end
    end else begin
      prefetch_cancelled_seen = 1'b1;
      if (reported_in(layer_id, locations, 0, cycle)) begin
        fail($sformatf("%s: cancelled prefetch reported a flagged word", name));
      end else begin
        passed++;
      end
    end
  endtask

  // Drop everything the model holds, as the design does on a flush
  task automatic model_clear();
    for (int cluster = 0; cluster < NC; cluster++) cluster_queue[cluster].delete();
    cfg_queue.delete();
    layer_order.delete();
    ecc_order.delete();
    expected_word.delete();
    expected_layer.delete();
    expected_detail.delete();
    written.delete();
    next_parity = 1'b0;
  endtask

  // Hold the flush for FLUSH_CYCLES cycles from this edge and empty the model. The early flush is
  // already high, and it falls a cycle before the flush.
  task automatic hold_flush();
    cmd_flush <= 1'b1;
    flush_early <= 1'b1;
    flush_on_read <= 1'b0;
    @(posedge clk);
    model_clear();
    repeat (FLUSH_CYCLES - 2) @(posedge clk);
    flush_early <= 1'b0;
    @(posedge clk);
    cmd_flush <= 1'b0;
  endtask

  task automatic flush_under_traffic();
    $display("[%0d] flush: traffic then flush", cycle);
    valid_percent = 80;
    ready_percent = 70;
    for (int layer = 0; layer < 4; layer++) make_layer(20, 40, 50);
    repeat ($urandom_range(40, 400) - 1) @(posedge clk);
    flush_early <= 1'b1;
    @(posedge clk);
    hold_flush();
    @(posedge clk);
    if (post_cmd_cfg_ready !== 1'b1) fail("flush: configuration not ready after flush");
    else passed++;
  endtask

  task automatic reset_under_traffic();
    $display("[%0d] reset: traffic then reset", cycle);
    valid_percent = 80;
    ready_percent = 70;
    for (int layer = 0; layer < 3; layer++) make_layer(20, 40, 50);
    repeat ($urandom_range(40, 300)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    model_clear();
    repeat (4) @(posedge clk);
    if (post_cmd_cfg_ready !== 1'b0) fail("reset: configuration ready in reset");
    else passed++;
    if (post_cluster_ready !== '0)
      fail($sformatf("reset: psum inputs ready in reset (%b)", post_cluster_ready));
    else passed++;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    next_layer_id = 0;
    next_row = 0;
    next_parity = 1'b0;
    layers_done = 0;
    traffic_stop = 1'b0;
    valid_percent = 100;
    ready_percent = 100;
    cmd_flush = 1'b0;
    flush_early = 1'b0;
    flush_on_read = 1'b0;
    rst_n = 1'b0;
    foreach (group_reads[group]) group_reads[group] = 0;
    foreach (group_ready_percent[group]) group_ready_percent[group] = -1;
    residual_error_percent = 0;
    param_error_percent = 0;
    flush_flags_all = 1'b0;
    flag_layer = -1;
    flag_group = -1;
    flag_block = -1;
    flag_returns = 0;
    flag_last_return = 0;
    ecc_discarded = 0;
    prefetch_cancelled_seen = 1'b0;
    prefetch_completed_seen = 1'b0;
    for (int word = 0; word < MEM_WORDS; word++) memory[word] = {$urandom, $urandom};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    quiet_groups("quiet groups after reset");
    run_layers("single", 1, 4, 8, 30, 100, 100);
    run_layers("full rate", 6, 24, 48, 100, 100, 100);
    run_layers("backpressure", 8, 20, 40, 60, 60, 40);
    run_layers("sparse", 6, 12, 20, 15, 30, 90);
    run_layers("wide", 3, 16, 128, 100, 90, 80);
    flush_under_traffic();
    quiet_groups("quiet groups after flush");
    run_layers("after flush", 6, 20, 40, 60, 80, 60);
    reset_under_traffic();
    quiet_groups("quiet groups after reset under traffic");
    run_layers("after reset", 6, 20, 40, 60, 80, 60);
    run_layers("long", 20, 24, 40, 50, 70, 70);
    run_layers("pooled full rate", 6, 30, 40, 100, 100, 100, -1);
    run_layers("pooled backpressure", 10, 30, 40, 50, 60, 40, -1);
    run_layers("pooled wide", 3, 24, 128, 100, 90, 80, -1);
    pooled_shapes("pooled shapes");
    gather_open("gather at the limit", GATHER_LIMIT, 0);
    gather_open("pooled gather at the limit", GATHER_LIMIT, 1);
    gather_open("average gather at the limit", GATHER_LIMIT, 2);
    gather_past_limit("gather past the limit");
    quiet_groups("quiet groups after the stalled layer");
    run_layers("mixed after the stall", 12, 24, 40, 50, 70, 70, -1);
    buffer_errors("buffer errors");
    flush_with_errors("flush with errors");
    quiet_groups("quiet groups after the flush with errors");
    for (int group_ready = 10; group_ready <= 100; group_ready += 3) begin
      prefetch_errors("prefetch", group_ready);
    end
    run_layers("after the errors", 4, 20, 40, 60, 80, 60, -1);

    // Every kind of error must have been seen
    $display("post: %0d error reports, %0d flagged words on live reads, %0d dropped",
             reports.size(), flagged_reads.size(), ecc_discarded);
    if (reports.size() == 0 || ecc_discarded == 0) begin
      fail("expected error reports and flagged words dropped by a flush");
    end
    if (!prefetch_cancelled_seen || !prefetch_completed_seen) begin
      fail($sformatf(
           "expected a cancelled and a completed prefetch, saw %0d and %0d",
           prefetch_cancelled_seen,
           prefetch_completed_seen
           ));
    end

    // Every expected word must have been written
    foreach (expected_word[address]) begin
      if (!written.exists(address)) begin
        fail($sformatf("layer %0d word at %0d never written", expected_layer[address], address));
      end
    end

    $display("post: %0d layers retired", layers_done);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
