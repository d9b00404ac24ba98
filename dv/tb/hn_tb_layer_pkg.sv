// Row-stationary layer cases

package hn_tb_layer_pkg;
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_ref_model_pkg::*;
  import hn_mapping_model_pkg::*;
  import hn_tb_case_pkg::*;

  typedef enum bit [1:0] {
    MODE_HIGH_BANDWIDTH = 0,
    MODE_HIGH_REUSE = 1,
    MODE_GROUPED_MULTICAST = 2,
    MODE_INTERLEAVED_MULTICAST = 3
  } hn_tb_mode_e;

  typedef enum bit [1:0] {
    SHAPE_POINTWISE = 0,
    SHAPE_CONV = 1,
    SHAPE_DEPTHWISE = 2,
    SHAPE_FULLY_CONNECTED = 3
  } hn_tb_shape_e;

  typedef enum bit {
    PASS_ROWS = 0,
    PASS_FILTERS = 1
  } hn_tb_pass_kind_e;

  typedef enum bit [1:0] {
    FOLD_NONE = 0,
    FOLD_CHAIN = 1,
    FOLD_CHANNEL_PASSES = 2,
    FOLD_BOTH = 3
  } hn_tb_fold_e;

  function automatic int log2_of(int value);
    int result;
    result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Layer kinds the tests ask for by number
  typedef enum int {
    KIND_ANY = -1,
    KIND_POINTWISE = 0,
    KIND_CONV3_STRIDE1 = 1,
    KIND_CONV3_STRIDE2 = 2,
    KIND_DEPTHWISE3_STRIDE1 = 3,
    KIND_DEPTHWISE3_STRIDE2 = 4,
    KIND_FULLY_CONNECTED = 5
  } hn_tb_kind_e;

  localparam int RS_KINDS = 6;

  // Layer kind, shape, mapping, folds and delivery modes, solved together
  class hn_tb_rs_choice;
    int mesh_dim = 4;
    int fixed_height;
    int fixed_width;
    int fixed_channels;
    bit allow_folds;
    bit require_folds;
    bit allow_pool;
    bit fallback;
    int height_wanted;
    int width_wanted;
    int int4_wanted = -1;
    bit dma_wanted;
    int kind_wanted = -1;
    int act_wanted = -1;
    int weight_wanted = -1;
    int pool_wanted = -1;
    int fold_wanted = -1;
    int max_rows = 28;
    int max_width = 28;
    int max_channels = 96;
    int next_channels = 96;
    int wide_channels = 32;
    int mac_budget = 1500000;
    int buffer_budget = 8192;
    int spill_budget = 4096;
    int slots_chain1;
    int slots_chain2;
    int slots_chain3;
    int slots_chain4;
    bit settled;
    string reason;

    // Solve statistics over every layer of the run
    static int solve_calls;
    static int unsolved_calls;
    static int rejected_calls;
    static int plan_failures;
    static int layers_first_solve;
    static int layers_retried;
    static int layers_fallback;
    static int layers_missing;

    // Rand fields are only as wide as their ranges, because the solver steers every free bit in
    // a round of its own and 32-bit fields made a solve take seconds. Every product in the
    // constraints holds an int operand or an int'() cast, so the narrow fields cannot wrap.

    // Layer
    rand hn_tb_shape_e shape;
    rand bit [1:0] filter_size;
    rand bit [1:0] stride;
    rand bit [1:0] pad;
    rand bit dma_pad;
    rand bit int4;
    rand bit [1:0] act_mode;
    rand bit [1:0] pool_mode;
    rand bit residual;
    rand hn_tb_fold_e fold;
    rand hn_tb_mode_e act_net;
    rand hn_tb_mode_e weight_net;

    // Tensor sizes
    rand bit [5:0] in_height;
    rand bit [5:0] in_width;
    rand bit [6:0] in_channels;
    rand bit [4:0] out_height;
    rand bit [4:0] out_width;
    rand bit [6:0] out_channels;
    rand bit [4:0] result_height;
    rand bit [4:0] result_width;
    rand bit row_rest;
    rand bit col_rest;
    rand bit [2:0] trim;

    // Mapping
    rand bit [3:0] q;
    rand bit [2:0] groups;
    rand bit [4:0] filters;
    rand bit [4:0] filters_padded;
    rand bit [2:0] col_blocks;
    rand bit [2:0] rows_per_cluster;
    rand bit [2:0] splits;
    rand bit [2:0] chain;
    rand bit [2:0] channel_passes;
    rand bit [6:0] split_total;
    rand bit [5:0] split_half;
    rand bit [6:0] capacity;
    rand bit [2:0] outer_passes;
    rand bit [2:0] row_passes;
    rand bit [2:0] filter_passes;
    rand hn_tb_pass_kind_e pass_kind;
    rand bit [4:0] row_groups;
    rand bit [4:0] filter_groups;
    rand bit [3:0] feeder_groups;
    rand bit reload_at_top;

    constraint c_kind {
      shape inside {SHAPE_POINTWISE, SHAPE_CONV, SHAPE_DEPTHWISE, SHAPE_FULLY_CONNECTED};
      filter_size >= 1 && filter_size <= 3;
      stride >= 1 && stride <= 2;
      pad >= 0 && pad <= 2;
      shape == SHAPE_POINTWISE -> filter_size == 1;
      shape == SHAPE_CONV -> filter_size >= 2;
      shape == SHAPE_DEPTHWISE -> filter_size >= 2;
      shape == SHAPE_FULLY_CONNECTED -> filter_size == 1 && stride == 1;
      pad < filter_size;
      dma_pad -> pad > 0;
      fixed_height > 0 -> !dma_pad;
    }

    // Wanted choices are soft, so the solver drops those the input rules out, and the later ones
    // win, so a wanted kind beats a wanted fold and a wanted fold beats wanted modes. The output size, weight width and DMA padding are drawn here too, because the solutions
    // favour small tensors, INT4 and feeder padding.
    constraint c_wanted {
      soft out_height >= height_wanted;
      soft out_width >= width_wanted;
      soft (int4_wanted < 0 || int4 == int4_wanted);
      soft (!dma_wanted || dma_pad);
      soft (act_wanted < 0 || act_net == act_wanted);
      soft (weight_wanted < 0 || weight_net == weight_wanted);
      soft (pool_wanted < 0 || pool_mode == pool_wanted);
      soft (fold_wanted < 0 || fold == fold_wanted);
      soft (kind_wanted != KIND_POINTWISE || shape == SHAPE_POINTWISE);
      soft (kind_wanted != KIND_CONV3_STRIDE1 ||
            (shape == SHAPE_CONV && filter_size == 3 && stride == 1));
      soft (kind_wanted != KIND_CONV3_STRIDE2 ||
            (shape == SHAPE_CONV && filter_size == 3 && stride == 2));
      soft (kind_wanted != KIND_DEPTHWISE3_STRIDE1 ||
            (shape == SHAPE_DEPTHWISE && filter_size == 3 && stride == 1));
      soft (kind_wanted != KIND_DEPTHWISE3_STRIDE2 ||
            (shape == SHAPE_DEPTHWISE && filter_size == 3 && stride == 2));
      soft (kind_wanted != KIND_FULLY_CONNECTED || shape == SHAPE_FULLY_CONNECTED);
    }

    // A depthwise 3x3 layer at stride 1 and padding 1 keeps the incoming shape, and the output
    // limits below keep it legal for any tensor the previous layer leaves
    constraint c_fallback {
      fallback -> shape == SHAPE_DEPTHWISE && filter_size == 3 && stride == 1 && pad == 1;
      fallback -> pool_mode == 0;
    }

    constraint c_post {
      act_mode >= 0 && act_mode <= 2;
      pool_mode >= 0 && pool_mode <= 2;
      !allow_pool -> pool_mode == 0;
      residual dist {
        0 := 3,
        1 := 1
      };
    }

    // Input tiles are square, because the feeders walk the rows inside the columns through the
    // column loop, which pads against the tile width (see make_feeder)
    constraint c_geometry {
      in_height >= 1 && in_height <= 60;
      in_width == in_height;
      out_width == out_height;
      col_rest == row_rest;
      result_width == result_height;
      out_height >= 1 && out_height <= max_rows;
      out_width >= 1 && out_width <= max_width;
      row_rest >= 0 && row_rest < stride;
      col_rest >= 0 && col_rest < stride;
      in_height + 2 * pad == (out_height - 1) * stride + filter_size + row_rest;
      in_width + 2 * pad == (out_width - 1) * stride + filter_size + col_rest;
      fixed_height > 0 -> in_height == fixed_height && in_width == fixed_width;
      shape == SHAPE_FULLY_CONNECTED -> in_height == 1 && in_width == 1;
      pool_mode == 0 -> result_height == out_height && result_width == out_width;
      pool_mode != 0 -> out_height == 2 * result_height && out_width == 2 * result_width;
      pool_mode != 0 -> rows_per_cluster >= 2;
      result_height inside {1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 14, 16, 20, 24, 28};
      result_height > 14 -> out_channels <= wide_channels;
    }

    // Buffer words of the input, output and residual tiles, and of the spill region. The result
    // must leave room for the fallback, whose input, output and residual are each that size.
    constraint c_buffer {
      dma_pad -> 8 * int'(in_height + 2 * pad) * int'(in_width + 2 * pad) * feeder_groups +
          2 * int'(out_height) * int'(out_width) * (int'(out_channels) + 7) <= 8 * buffer_budget;
      !dma_pad -> 8 * int'(in_height) * int'(in_width) * feeder_groups +
          2 * int'(out_height) * int'(out_width) * (int'(out_channels) + 7) <= 8 * buffer_budget;
      3 * int'(result_height) * int'(result_width) * (int'(out_channels) + 7) <= 8 * buffer_budget;
      channel_passes > 1 -> int'(out_width) * rows_per_cluster * col_blocks *
          (int'(filters) + 1) * mesh_dim * mesh_dim <= 2 * spill_budget;
    }

    // PE window: filter rows on PE rows, output rows and filter blocks on PE columns
    constraint c_window {
      q inside {4, 8};
      groups inside {1, 2, 4};
      col_blocks inside {1, 2, 4};
      rows_per_cluster inside {1, 2, 4};
      splits >= 1 && splits <= 4;
      filters inside {2, 4, 8, 16};
      filter_size == 3 -> q == 4 && groups == 1 && splits == 1;
      filter_size == 2 -> splits <= 2 && groups <= 2;
      filter_size == 2 && q == 8 -> groups == 1;
      q == 8 -> groups <= 2;
      col_blocks == 4 -> rows_per_cluster == 1;
      col_blocks == 2 -> rows_per_cluster <= 2;
      shape != SHAPE_DEPTHWISE && col_blocks == 1 -> filters >= 8;
      shape != SHAPE_DEPTHWISE && col_blocks == 2 -> filters inside {4, 8};
      shape != SHAPE_DEPTHWISE && col_blocks == 4 -> filters <= 4;
      shape == SHAPE_DEPTHWISE -> filters == int'(q) * groups;
      int4 && filters == 2 -> filters_padded == 4;
      !int4 || filters != 2 -> filters_padded == filters;
    }

    constraint c_folds {
      chain >= 1 && chain <= mesh_dim;
      channel_passes >= 1 && channel_passes <= 4;
      fold == FOLD_NONE -> chain == 1 && channel_passes == 1;
      fold == FOLD_CHAIN -> chain > 1 && channel_passes == 1;
      fold == FOLD_CHANNEL_PASSES -> chain == 1 && channel_passes > 1;
      fold == FOLD_BOTH -> chain > 1 && channel_passes > 1;
      !allow_folds -> fold == FOLD_NONE;
      require_folds -> fold != FOLD_NONE;
      shape == SHAPE_DEPTHWISE -> fold == FOLD_NONE;
      q == 4 && channel_passes > 1 -> chain * splits inside {2, 4, 6, 8, 12, 16};
    }

    constraint c_passes {
      outer_passes >= 1 && outer_passes <= 7;
      channel_passes > 1 -> outer_passes == 1;
      pass_kind == PASS_ROWS -> row_passes == outer_passes && filter_passes == 1;
      pass_kind == PASS_FILTERS -> row_passes == 1 && filter_passes == outer_passes;
      row_groups >= 1 && row_groups <= 16;
      filter_groups >= 1 && filter_groups <= 16;
      shape != SHAPE_DEPTHWISE -> filter_groups <= 8;
      out_height == int'(row_groups) * rows_per_cluster * row_passes;
      shape == SHAPE_FULLY_CONNECTED -> row_groups == 1 && rows_per_cluster == 1;
      shape == SHAPE_FULLY_CONNECTED -> outer_passes == 1;
    }

    // Channels over splits, chains, channel passes and groups, with the last feeder group partial
    constraint c_channels {
      feeder_groups >= 1 && feeder_groups <= 12;
      in_channels >= 1 && in_channels <= max_channels;
      out_channels >= 1 && out_channels <= max_channels;
      out_channels <= next_channels;
      in_channels <= feeder_groups * 8;
      in_channels > feeder_groups * 8 - 8;
      fixed_channels > 0 -> in_channels == fixed_channels;
      trim >= 0 && trim <= 7;
      split_total == int'(splits) * chain * channel_passes;
      split_half >= 0 && split_half <= 32;
      shape == SHAPE_DEPTHWISE -> capacity == 0 && split_half == 0 && trim == 0;
      shape == SHAPE_DEPTHWISE && q == 4 -> groups == 1 && splits * col_blocks inside {2, 4};
      shape == SHAPE_DEPTHWISE && q == 8 -> splits * col_blocks * groups <= 2;
      shape == SHAPE_DEPTHWISE -> splits * col_blocks * q * groups inside {8, 16};
      shape == SHAPE_DEPTHWISE ->
          feeder_groups * 8 == filter_groups * splits * col_blocks * q * groups * filter_passes;
      shape == SHAPE_DEPTHWISE -> out_channels == in_channels;
      shape != SHAPE_DEPTHWISE -> capacity == int'(split_total) * groups * q;
      shape != SHAPE_DEPTHWISE -> feeder_groups * 8 >= capacity && feeder_groups * 8 < capacity + 8;
      shape != SHAPE_DEPTHWISE -> in_channels <= capacity;
      shape != SHAPE_DEPTHWISE && q == 4 && groups == 1 -> in_channels > capacity - 4;
      shape != SHAPE_DEPTHWISE && q == 4 && groups > 1 -> split_total == 2 * split_half;
      shape != SHAPE_DEPTHWISE && !(q == 4 && groups > 1) -> split_half == 0;
      shape != SHAPE_DEPTHWISE ->
          out_channels == int'(filter_groups) * col_blocks * filters * filter_passes - trim;
      shape != SHAPE_DEPTHWISE && !int4 -> groups * filter_size * q * filters_padded <= 96;
      shape != SHAPE_DEPTHWISE && int4 -> groups * filter_size * q * filters_padded <= 192;
    }

    constraint c_mesh {
      row_groups * filter_groups * chain <= mesh_dim * mesh_dim;
      chain == 1 -> row_groups * filter_groups <= slots_chain1;
      chain == 2 -> row_groups * filter_groups <= slots_chain2;
      chain == 3 -> row_groups * filter_groups <= slots_chain3;
      chain == 4 -> row_groups * filter_groups <= slots_chain4;
      shape == SHAPE_DEPTHWISE ->
          out_height * out_width * out_channels * filter_size * filter_size <= mac_budget;
      shape != SHAPE_DEPTHWISE -> out_height * out_width * out_channels * filter_size *
          filter_size * in_channels <= mac_budget;
    }

    constraint c_modes {
      act_net == MODE_HIGH_REUSE -> row_groups == 1 && filter_groups * chain >= 2;
      act_net == MODE_HIGH_BANDWIDTH -> filter_groups == 1;
      act_net == MODE_INTERLEAVED_MULTICAST -> row_groups >= 2;
      act_net == MODE_GROUPED_MULTICAST -> filter_groups * chain >= 2;
      act_net == MODE_HIGH_BANDWIDTH || act_net == MODE_GROUPED_MULTICAST ->
          row_groups <= 2 * mesh_dim;
      weight_net == MODE_HIGH_REUSE -> filter_groups == 1 && col_blocks == 1;
      weight_net == MODE_HIGH_BANDWIDTH -> filter_groups <= 3;
      weight_net == MODE_HIGH_BANDWIDTH -> row_groups * rows_per_cluster * col_blocks <= 64;
    }

    function new(int dim);
      mesh_dim = dim;
      slots_chain1 = dim * dim;
      slots_chain2 = dim * (dim / 2);
      slots_chain3 = dim * (dim / 3);
      slots_chain4 = dim * (dim / 4);
    endfunction

    function void post_randomize();
      settled = check_rules();
    endfunction

    function bit fail(string why);
      reason = why;
      return 1'b0;
    endfunction

    // Check the solved layer against the mapping rules, written out apart from the constraints
    function bit check_rules();
      bit depthwise;
      int row_pass_count;
      int filter_pass_count;
      int units;
      int need;
      depthwise = shape == SHAPE_DEPTHWISE;
      row_pass_count = pass_kind == PASS_ROWS ? outer_passes : 1;
      filter_pass_count = pass_kind == PASS_FILTERS ? outer_passes : 1;

      // Shape
      if (in_height + 2 * pad < filter_size || in_width + 2 * pad < filter_size)
        return fail("input smaller than the filter");
      if ((in_height + 2 * pad - filter_size) / stride + 1 != out_height) return fail("height");
      if ((in_width + 2 * pad - filter_size) / stride + 1 != out_width) return fail("width");
      if (fixed_height != 0 && (in_height != fixed_height || in_width != fixed_width))
        return fail("input shape");
      if (fixed_channels != 0 && in_channels != fixed_channels) return fail("input channels");
      if (shape == SHAPE_FULLY_CONNECTED && (in_height != 1 || in_width != 1))
        return fail("fully connected needs a 1x1 input");
      if (out_height > max_rows || out_width > max_width) return fail("output too large");
      if (in_height != in_width) return fail("input tile not square");
      if (pool_mode != 0 && (out_width % 2 != 0 || out_height % 2 != 0 || rows_per_cluster < 2))
        return fail("pool window");
      if (out_height != row_groups * rows_per_cluster * row_pass_count) return fail("rows");
      if (!depthwise && filter_groups > 8) return fail("filter groups past the row identifier");
      if (rows_per_cluster * col_blocks > 4) return fail("PE columns");

      // Channels
      if (feeder_groups != (in_channels + 7) / 8) return fail("feeder groups");
      if (depthwise) begin
        int cluster_channels;
        cluster_channels = splits * col_blocks * q * groups;
        if (cluster_channels != 8 && cluster_channels != 16) return fail("cluster channels");
        if (q == 4 && (groups != 1 || !(splits * col_blocks inside {2, 4})))
          return fail("depthwise half flits");
        if (q == 8 && splits * col_blocks * groups > 2) return fail("depthwise full flits");
        if (feeder_groups * 8 != filter_groups * cluster_channels * filter_pass_count)
          return fail("depthwise channel cover");
        if (out_channels != in_channels) return fail("depthwise output channels");
        if (fold != FOLD_NONE) return fail("depthwise fold");
      end else begin
        int total;
        int lowest;
        total = splits * chain * channel_passes;
        if (q == 4 && channel_passes > 1 && (chain * splits) % 2 != 0)
          return fail("half splits per pass");
        if (q == 4 && total % 2 != 0 && groups != 1) return fail("odd half split");
        if (feeder_groups != (q == 8 ? total * groups : (total + 1) / 2 * groups))
          return fail("group split");
        lowest = q == 4 && groups == 1 ? total * 4 - 3 : feeder_groups * 8 - 7;
        if (in_channels > total * groups * q || in_channels < lowest) return fail("split channels");
        if (out_channels != filter_groups * col_blocks * filters * filter_pass_count - trim)
          return fail("output channels");
        if (groups * filter_size * q * (int4 ? (filters + 3) / 4 * 4 : filters) / (int4 ? 2 : 1) > 96)
          return fail("weight scratchpad");
      end
      if (in_channels < 1 || out_channels < 1) return fail("no channels");
      if (in_channels > max_channels || out_channels > max_channels) return fail("too many channels");

      // Folds
      if (!allow_folds && (chain != 1 || channel_passes != 1)) return fail("fold not allowed");
      if (require_folds && chain == 1 && channel_passes == 1) return fail("no fold");
      if (chain > mesh_dim || channel_passes > 4) return fail("fold split");
      if (channel_passes > 1 && outer_passes != 1) return fail("outer passes with folds");

      // Mesh capacity and delivery modes
      units = row_groups * filter_groups;
      if (units * chain > mesh_dim * mesh_dim) return fail("clusters");
      if (units > mesh_dim * (mesh_dim / chain)) return fail("chain slots");
      if (outer_passes > 7 || channel_passes > 4) return fail("passes");
      if (act_net == MODE_HIGH_REUSE && row_groups != 1) return fail("reuse needs one row group");
      if (act_net == MODE_HIGH_REUSE && units * chain < 2) return fail("reuse needs two clusters");
      if (act_net == MODE_HIGH_BANDWIDTH && filter_groups != 1)
        return fail("bandwidth mode with filter groups");
      if (act_net == MODE_INTERLEAVED_MULTICAST && row_groups < 2)
        return fail("interleaving needs row groups");
      if (act_net == MODE_GROUPED_MULTICAST && filter_groups * chain < 2)
        return fail("grouping needs shared clusters");
      if (act_net != MODE_HIGH_REUSE && act_net != MODE_INTERLEAVED_MULTICAST &&
          row_groups > 2 * mesh_dim)
        return fail("feeders");
      if (weight_net == MODE_HIGH_REUSE && (filter_groups != 1 || col_blocks != 1))
        return fail("broadcast weights need one filter group");
      if (weight_net == MODE_HIGH_BANDWIDTH && filter_groups > 3)
        return fail("unicast column tags");
      if (weight_net == MODE_HIGH_BANDWIDTH && row_groups * rows_per_cluster * col_blocks > 64)
        return fail("unicast identifiers");
      need = out_height * out_width * out_channels * filter_size * filter_size *
          (depthwise ? 1 : in_channels);
      if (need > mac_budget) return fail("product budget");
      return 1'b1;
    endfunction
  endclass

  // Identity of one enabled PE in the layer's logical array
  typedef struct {
    int cluster;
    int pr;
    int pc;
    int row_group;
    int filter_group;
    int chain_position;
    int block;
    int filter_row;
    int out_row;
    int col_block;
  } hn_tb_pe_place_t;

  // A row-stationary layer with its mapping, placements, feeders, routes and weight stream
  class hn_tb_rs_case extends hn_tb_conv_case;
    hn_tb_rs_choice choice;
    hn_tb_rs_case source;

    // Layer
    hn_tb_shape_e shape;
    bit depthwise;
    int filter_size;
    int stride;
    int pad;
    bit dma_pad;
    int pool_mode;
    int out_height;
    int out_width;
    int result_height;
    int result_width;
    int buffer_height;
    int buffer_width;
    int pad_eff;

    // Mapping
    int row_block;
    int row_bits;
    int col_bits;
    int splits;
    int chain;
    int channel_passes;
    int outer_passes;
    int total_passes;
    hn_tb_pass_kind_e pass_kind;
    int row_groups;
    int filter_groups;
    int rows_per_cluster;
    int col_blocks;
    int feeder_groups;
    int groups_per_pass;
    int rows_per_pass;
    bit reload_at_top;
    hn_tb_mode_e act_net;
    hn_tb_mode_e weight_net;

    // Mesh plan
    int unit_top[int];
    int unit_col[int];
    int range_first[$];
    int range_last[$];
    int range_feeder[$];
    hn_route_t act_routes[MAX_CLUSTERS];
    int route_owner[MAX_CLUSTERS][ROUTER_OUTPUTS];
    hn_route_t weight_routes[MAX_CLUSTERS];
    hn_placement_t placements[MAX_CLUSTERS];
    bit [15:0] cluster_mask;
    hn_tb_pe_place_t pe_places[$];

    // Spill
    hn_region_t spill_region;
    int spill_words;
    int spill_clusters;

    // Buffer rows this layer's regions end at
    int region_end;
    bit [7:0] descriptor_copy[];
    int plan_attempts;

    function new(string case_name);
      super.new(case_name);
    endfunction

    // Take the solved choice
    function void adopt(hn_tb_rs_choice solved);
      choice = solved;
      mesh_dim = solved.mesh_dim;
      shape = solved.shape;
      depthwise = shape == SHAPE_DEPTHWISE;
      filter_size = int'(solved.filter_size);
      stride = int'(solved.stride);
      pad = int'(solved.pad);
      dma_pad = solved.dma_pad && source == null;
      int4 = solved.int4;
      act_mode = int'(solved.act_mode);
      act_max = 0;
      pool_mode = int'(solved.pool_mode);
      residual_enable = solved.residual;
      q = int'(solved.q);
      group_log2 = log2_of(int'(solved.groups));
      filters = int'(solved.filters);
      col_blocks = int'(solved.col_blocks);
      rows_per_cluster = int'(solved.rows_per_cluster);
      splits = int'(solved.splits);
      chain = int'(solved.chain);
      channel_passes = int'(solved.channel_passes);
      outer_passes = int'(solved.outer_passes);
      pass_kind = solved.pass_kind;
      row_groups = int'(solved.row_groups);
      filter_groups = int'(solved.filter_groups);
      height = solved.in_height;
      width = solved.in_width;
      out_height = solved.out_height;
      out_width = int'(solved.out_width);
      in_channels = solved.in_channels;
      out_channels = solved.out_channels;
      feeder_groups = solved.feeder_groups;
      reload_at_top = solved.reload_at_top;
      act_net = solved.act_net;
      weight_net = solved.weight_net;
      derive_rs();
    endfunction

    function void derive_rs();
      groups = 1 << group_log2;
      in_groups = (in_channels + 7) / 8;
      out_groups = (out_channels + 7) / 8;
      row_block = filter_size == 1 ? 1 : (filter_size == 2 ? 2 : 4);
      row_bits = log2_of(row_block);
      col_bits = log2_of(col_blocks);
      if (depthwise) filters = q * groups;
      if (int4) filters_padded = (filters + 3) / 4 * 4;
      else filters_padded = (filters + 1) / 2 * 2;
      total_passes = outer_passes * channel_passes;
      passes = total_passes;
      rows_per_pass = row_groups * rows_per_cluster;
      groups_per_pass = feeder_groups / (channel_passes > 1 ? channel_passes :
          (pass_kind == PASS_FILTERS && depthwise ? outer_passes : 1));
      pad_eff = dma_pad ? 0 : pad;
      buffer_height = dma_pad ? height + 2 * pad : height;
      buffer_width = dma_pad ? width + 2 * pad : width;
      result_height = pool_mode != 0 ? out_height / 2 : out_height;
      result_width = pool_mode != 0 ? out_width / 2 : out_width;
    endfunction

    function hn_tb_fold_e fold_kind();
      if (chain > 1 && channel_passes > 1) return FOLD_BOTH;
      if (chain > 1) return FOLD_CHAIN;
      if (channel_passes > 1) return FOLD_CHANNEL_PASSES;
      return FOLD_NONE;
    endfunction

    // Input channel of a split, group index and slot in a channel pass
    function int conv_channel(int split, int group_index, int slot, int channel_pass);
      int base;
      base = channel_pass * groups_per_pass * 8;
      if (q == 8) return base + (split * groups + group_index) * 8 + slot;
      return base + ((split >> 1) * groups + group_index) * 8 + (split & 1) * 4 + slot;
    endfunction

    // Channel of a depthwise channel block, group index and slot
    function int depthwise_channel(int block, int group_index, int slot);
      if (q == 8) return (block * groups + group_index) * 8 + slot;
      return block * 4 + slot;
    endfunction

    // Logical row of a cluster's PE row 0
    function int cluster_lrow(int filter_group, int chain_position);
      if (depthwise) return filter_group * splits * row_block;
      return filter_group * 32 + chain_position * splits * row_block;
    endfunction

    function int cluster_lcol(int row_group);
      return row_group * rows_per_cluster * col_blocks;
    endfunction

    // Set one router output of a feeder's tree; a different owner is a conflict
    function bit claim(int router, int port, hn_route_sel_e select, int owner);
      hn_route_sel_e current;
      if (route_owner[router][port] >= 0 && route_owner[router][port] != owner) return 1'b0;
      unique case (port)
        ROUTER_OUT_NORTH: current = act_routes[router].north;
        ROUTER_OUT_SOUTH: current = act_routes[router].south;
        ROUTER_OUT_EAST: current = act_routes[router].east;
        ROUTER_OUT_WEST: current = act_routes[router].west;
        default: current = act_routes[router].local0;
      endcase
      if (route_owner[router][port] == owner && current != select) return 1'b0;
      route_owner[router][port] = owner;
      unique case (port)
        ROUTER_OUT_NORTH: act_routes[router].north = select;
        ROUTER_OUT_SOUTH: act_routes[router].south = select;
        ROUTER_OUT_EAST: act_routes[router].east = select;
        ROUTER_OUT_WEST: act_routes[router].west = select;
        default: act_routes[router].local0 = select;
      endcase
      return 1'b1;
    endfunction

    // Tree from a feeder along its mesh row, then up or down each destination column
    function bit add_tree(int feeder, int row, int col);
      int feeder_row;
      bit west;
      hn_route_sel_e along;
      bit good;
      feeder_row = feeder % 4;
      west = feeder < 4;
      along = west ? ROUTE_FROM_WEST : ROUTE_FROM_EAST;
      good = 1'b1;
      if (west) begin
        for (int c = 0; c < col; c++)
        good &= claim(feeder_row * 4 + c, ROUTER_OUT_EAST, ROUTE_FROM_WEST, feeder);
      end else begin
        for (int c = mesh_dim - 1; c > col; c--)
        good &= claim(feeder_row * 4 + c, ROUTER_OUT_WEST, ROUTE_FROM_EAST, feeder);
      end
      if (row == feeder_row) begin
        good &= claim(row * 4 + col, ROUTER_OUT_LOCAL0, along, feeder);
      end else if (row < feeder_row) begin
        good &= claim(feeder_row * 4 + col, ROUTER_OUT_NORTH, along, feeder);
        for (int r = feeder_row - 1; r > row; r--)
        good &= claim(r * 4 + col, ROUTER_OUT_NORTH, ROUTE_FROM_SOUTH, feeder);
        good &= claim(row * 4 + col, ROUTER_OUT_LOCAL0, ROUTE_FROM_SOUTH, feeder);
      end else begin
        good &= claim(feeder_row * 4 + col, ROUTER_OUT_SOUTH, along, feeder);
        for (int r = feeder_row + 1; r < row; r++)
        good &= claim(r * 4 + col, ROUTER_OUT_SOUTH, ROUTE_FROM_NORTH, feeder);
        good &= claim(row * 4 + col, ROUTER_OUT_LOCAL0, ROUTE_FROM_NORTH, feeder);
      end
      return good;
    endfunction

    // Split the row groups into the ranges that one feeder each walks
    function void choose_ranges(hn_tb_rng rng);
      range_first.delete();
      range_last.delete();
      if (act_net == MODE_HIGH_REUSE) begin
        range_first.push_back(0);
        range_last.push_back(row_groups - 1);
      end else if (act_net == MODE_INTERLEAVED_MULTICAST) begin
        int first;
        first = 0;
        while (first < row_groups) begin
          int length;
          length = rng.range(2, 3);
          if (first + length > row_groups) length = row_groups - first;
          range_first.push_back(first);
          range_last.push_back(first + length - 1);
          first += length;
        end
      end else begin
        for (int g = 0; g < row_groups; g++) begin
          range_first.push_back(g);
          range_last.push_back(g);
        end
      end
    endfunction

    // Place the chain unit_count on the mesh and find conflict-free feeder trees
    function bit plan_mesh(hn_tb_rng rng);
      int slots_top  [$];
      int slots_col  [$];
      int unit_count;
      choose_ranges(rng);
      unit_count = row_groups * filter_groups;
      for (int attempt = 0; attempt < 60; attempt++) begin
        int order[$];
        int feeders[$];
        bit good;
        bit structured;
        structured = attempt < 20;
        slots_top.delete();
        slots_col.delete();

        // Slots of chain height, by row band then column
        for (int band = 0; band + chain <= mesh_dim; band += chain) begin
          for (int c = 0; c < mesh_dim; c++) begin
            slots_top.push_back(band);
            slots_col.push_back(c);
          end
        end
        if (slots_top.size() < unit_count) return 1'b0;
        if (attempt < 10 && row_groups * chain <= mesh_dim && filter_groups <= mesh_dim) begin
          int shift;

          // One band of mesh rows per row group
          shift = rng.range(0, mesh_dim - filter_groups);
          for (int g = 0; g < row_groups; g++) begin
            for (int f = 0; f < filter_groups; f++) begin
              unit_top[g*filter_groups+f] = g * chain;
              unit_col[g*filter_groups+f] = f + shift;
            end
          end
        end else begin
          for (int i = 0; i < slots_top.size(); i++) order.push_back(i);
          if (attempt >= 20) begin
            for (int i = order.size() - 1; i > 0; i--) begin
              int j;
              int swap;
              j = rng.range(0, i);
              swap = order[i];
              order[i] = order[j];
              order[j] = swap;
            end
          end
          for (int u = 0; u < unit_count; u++) begin
            unit_top[u] = slots_top[order[u]];
            unit_col[u] = slots_col[order[u]];
          end
        end

        // Feeder of each range, from the row of its first unit or at random
        foreach (act_routes[i]) act_routes[i] = '0;
        foreach (route_owner[i, j]) route_owner[i][j] = -1;
        range_feeder.delete();
        good = 1'b1;
        foreach (range_first[i]) begin
          int feeder;
          int row;
          bit fresh;
          row = unit_top[range_first[i]*filter_groups] + rng.range(0, chain - 1);
          feeder = (structured ? row : rng.range(0, mesh_dim - 1)) + (rng.chance(50) ? 4 : 0);
          fresh = 1'b1;
          foreach (range_feeder[j]) if (range_feeder[j] == feeder) fresh = 1'b0;
          if (!fresh) begin
            feeder = (feeder + 4) % 8;
            foreach (range_feeder[j]) if (range_feeder[j] == feeder) good = 1'b0;
          end
          range_feeder.push_back(feeder);
          for (int g = range_first[i]; g <= range_last[i]; g++) begin
            for (int f = 0; f < filter_groups; f++) begin
              for (int k = 0; k < chain; k++) begin
                good &=
                    add_tree(feeder, unit_top[g*filter_groups+f] + k, unit_col[g*filter_groups+f]);
              end
            end
          end
        end
        plan_attempts = attempt + 1;
        if (good) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Placements, enabled clusters and the weight tree
    function void plan_clusters();
      int rows_used[4];
      cluster_mask = '0;
      foreach (placements[i]) placements[i] = '0;
      foreach (weight_routes[i]) weight_routes[i] = '0;
      pe_places.delete();
      spill_clusters = 0;
      for (int g = 0; g < row_groups; g++) begin
        for (int f = 0; f < filter_groups; f++) begin
          for (int k = 0; k < chain; k++) begin
            int index;
            hn_placement_t placement;
            index = (unit_top[g*filter_groups+f] + k) * 4 + unit_col[g*filter_groups+f];
            cluster_mask[index] = 1'b1;
            placement = '0;
            placement.lrow = 8'(cluster_lrow(f, k));
            placement.lcol = 8'(cluster_lcol(g));
            placement.chain_in = k > 0;
            if (k < chain - 1) placement.dest = PSUM_DEST_CHAIN;
            else if (channel_passes > 1) placement.dest = PSUM_DEST_SPILL;
            else placement.dest = PSUM_DEST_POST;
            if (channel_passes > 1) begin
              if ((reload_at_top && k == 0) || (!reload_at_top && k == chain - 1))
                placement.reload_in = 1'b1;
              if (k == chain - 1 && index + 1 > spill_clusters) spill_clusters = index + 1;
            end
            placements[index] = placement;

            // Every enabled PE of the cluster
            for (int pr = 0; pr < splits * row_block; pr++) begin
              if (pr % row_block >= filter_size) continue;
              for (int pc = 0; pc < rows_per_cluster * col_blocks; pc++) begin
                hn_tb_pe_place_t place;
                place.cluster = index;
                place.pr = pr;
                place.pc = pc;
                place.row_group = g;
                place.filter_group = f;
                place.chain_position = k;
                place.block = pr / row_block;
                place.filter_row = pr % row_block;
                place.out_row = g * rows_per_cluster + pc / col_blocks;
                place.col_block = pc % col_blocks;
                pe_places.push_back(place);
              end
            end
          end
        end
      end

      // Weights run east along mesh row 0, then south down each used column
      foreach (rows_used[c]) rows_used[c] = -1;
      for (int index = 0; index < MAX_CLUSTERS; index++) begin
        if (cluster_mask[index]) rows_used[index%4] = index / 4;
      end
      for (int c = 0; c < mesh_dim; c++) begin
        bit further;
        further = 1'b0;
        for (int other = c + 1; other < mesh_dim; other++)
        if (rows_used[other] >= 0) further = 1'b1;
        if (rows_used[c] < 0 && !further) continue;
        if (further) weight_routes[c].east = ROUTE_FROM_WEST;
        if (cluster_mask[c]) weight_routes[c].local0 = ROUTE_FROM_WEST;
        if (rows_used[c] > 0) weight_routes[c].south = ROUTE_FROM_WEST;
        for (int r = 1; r <= rows_used[c]; r++) begin
          if (cluster_mask[r*4+c]) weight_routes[r*4+c].local0 = ROUTE_FROM_NORTH;
          if (r < rows_used[c]) weight_routes[r*4+c].south = ROUTE_FROM_NORTH;
        end
      end
    endfunction

    // Solve a layer and plan its mesh; false when no plan was found
    function bit generate_layer(hn_tb_rng rng, hn_tb_rs_choice solved);
      adopt(solved);
      if (!plan_mesh(rng)) return 1'b0;
      plan_clusters();
      return 1'b1;
    endfunction

    // Random tensors and parameters, or the source layer's result as input
    virtual function void fill(hn_tb_rng rng);
      model = new();
      model.in_height = height;
      model.in_width = width;
      model.in_channels = in_channels;
      model.out_channels = out_channels;
      model.out_height = out_height;
      model.out_width = out_width;
      model.kind = depthwise ? KIND_DEPTHWISE : KIND_CONV;
      model.filter_rows = filter_size;
      model.filter_cols = filter_size;
      model.stride = stride;
      model.pad_top = pad;
      model.pad_left = pad;
      act_max = rng.range(1, 127);
      model.act_mode = act_mode;
      model.act_max = act_max;
      model.pool_mode = pool_mode;
      model.residual_enable = residual_enable;
      if (source != null) begin
        model.activation = source.model.result;
        model.input_from = source.name;
      end else begin
        model.activation = new[height * width * in_channels];
        foreach (model.activation[i])
        model.activation[i] = rng.chance(15) ? 8'sd0 : byte'(rng.range(-128, 127));
      end
      model.weight = new[depthwise ? out_channels * filter_size * filter_size :
          out_channels * filter_size * filter_size * in_channels];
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
        model.shift[m] = rng.chance(5) ? 0 : rng.range(int4 ? 8 : 12, int4 ? 20 : 24);
      end
      model.residual = new[out_height * out_width * out_channels];
      foreach (model.residual[i]) model.residual[i] = byte'(rng.range(-128, 127));
      model.run();

      // Buffer image of the input tile, with the DMA's zero border when it pads
      input_words = new[buffer_height * buffer_width * in_groups * 8];
      foreach (input_words[i]) input_words[i] = 8'h00;
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          for (int c = 0; c < in_channels; c++) begin
            int pixel;
            pixel = (y + (dma_pad ? pad : 0)) * buffer_width + x + (dma_pad ? pad : 0);
            input_words[pixel*in_groups*8+c] = model.activation[(y*width+x)*in_channels+c];
          end
        end
      end
    endfunction

    // Weight of one PE slot in a pass, or 0 outside the layer
    function int slot_weight(hn_tb_pe_place_t place, int pass, int slot);
      int outer;
      int inner;
      int tap;
      int group_index;
      int c;
      outer = pass / channel_passes;
      inner = pass % channel_passes;
      if (depthwise) begin
        int block;
        int channel;
        c = slot % q;
        tap = (slot / q) % filter_size;
        group_index = slot / (q * filter_size);
        block = ((place.filter_group * splits + place.block) * col_blocks + place.col_block);
        if (pass_kind == PASS_FILTERS) block += outer * filter_groups * splits * col_blocks;
        channel = depthwise_channel(block, group_index, c);
        if (channel >= out_channels) return 0;
        return int'(model.weight[(channel*filter_size+place.filter_row)*filter_size+tap]);
      end else begin
        int f;
        int filter;
        int channel;
        int split;
        f = slot % filters_padded;
        c = (slot / filters_padded) % q;
        tap = (slot / (filters_padded * q)) % filter_size;
        group_index = slot / (filters_padded * q * filter_size);
        split = place.chain_position * splits + place.block;
        channel = conv_channel(split, group_index, c, inner);
        filter = (place.filter_group * col_blocks + place.col_block) * filters + f;
        if (pass_kind == PASS_FILTERS) filter += outer * filter_groups * col_blocks * filters;
        if (f >= filters || filter >= out_channels || channel >= in_channels) return 0;
        return int'(model.weight[((filter*filter_size+place.filter_row)*filter_size+tap)*in_channels+channel]);
      end
    endfunction

    function int pe_weight_bytes();
      int slots;
      slots = depthwise ? groups * filter_size * q : groups * filter_size * q * filters_padded;
      return int4 ? (slots + 1) / 2 : slots;
    endfunction

    function void pe_pass_words(hn_tb_pe_place_t place, int pass, ref bit [63:0] words[$]);
      int slots;
      int count;
      bit [7:0] bytes[];
      slots = depthwise ? groups * filter_size * q : groups * filter_size * q * filters_padded;
      count = (pe_weight_bytes() + 7) / 8;
      bytes = new[count * 8];
      foreach (bytes[i]) bytes[i] = 8'h00;
      for (int i = 0; i < slots; i++) begin
        int value;
        value = slot_weight(place, pass, i);
        if (int4) begin
          if (i % 2 == 0) bytes[i/2][3:0] = value[3:0];
          else bytes[i/2][7:4] = value[3:0];
        end else bytes[i] = value[7:0];
      end
      words.delete();
      for (int w = 0; w < count; w++) begin
        bit [63:0] word;
        for (int b = 0; b < 8; b++) word[8*b+:8] = bytes[8*w+b];
        words.push_back(word);
      end
    endfunction

    // Weight packets: one per distinct PE address and pass, in the order of the weight mode
    virtual function void build_weights(hn_tb_rng rng);
      hn_mapping_t mapping;
      bit [63:0] stream[$];
      bit [63:0] last_header;
      int last_header_index;
      mapping = make_mapping();
      last_header_index = -1;
      for (int pass = 0; pass < total_passes; pass++) begin
        bit [63:0] contents[string][$];
        hn_weight_header_t headers[string];
        string keys[$];
        foreach (pe_places[i]) begin
          hn_weight_header_t header;
          logic [7:0] lr;
          logic [7:0] lc;
          bit [63:0] words[$];
          string key;
          lr = placements[pe_places[i].cluster].lrow + 8'(pe_places[i].pr);
          lc = placements[pe_places[i].cluster].lcol + 8'(pe_places[i].pc);
          header = '0;
          header.row = TAG_ID_W'(formula_eval(mapping.w_row, lr, lc));
          header.col = weight_net == MODE_HIGH_REUSE ? '0 :
              TAG_ID_W'(formula_eval(mapping.w_col, lr, lc));
          header.col_all = weight_net == MODE_HIGH_REUSE;
          header.pass_parity = pass[0];
          pe_pass_words(pe_places[i], pass, words);
          key = $sformatf("%0d_%0d_%0d", header.row, header.col, header.col_all);
          if (contents.exists(key)) begin
            if (contents[key] != words)
              $error("%s: PEs with weight address %s need different weights", name, key);
          end else begin
            contents[key] = words;
            headers[key]  = header;
            keys.push_back(key);
          end
        end

        // Shuffle the packets of the pass
        for (int i = keys.size() - 1; i > 0; i--) begin
          int j;
          string swap;
          j = rng.range(0, i);
          swap = keys[i];
          keys[i] = keys[j];
          keys[j] = swap;
        end

        // Interleaved weights go out one word a packet, round robin over the addresses
        if (weight_net == MODE_INTERLEAVED_MULTICAST) begin
          int longest;
          longest = 0;
          foreach (keys[i])
          if (contents[keys[i]].size() > longest) longest = contents[keys[i]].size();
          for (int w = 0; w < longest; w++) begin
            foreach (keys[i]) begin
              if (w < contents[keys[i]].size()) begin
                hn_weight_header_t header;
                header = headers[keys[i]];
                header.words = 16'd1;
                last_header_index = stream.size();
                stream.push_back(64'(header));
                stream.push_back(contents[keys[i]][w]);
              end
            end
          end
        end else begin
          foreach (keys[i]) begin
            hn_weight_header_t header;
            header = headers[keys[i]];
            header.words = 16'(contents[keys[i]].size());
            last_header_index = stream.size();
            stream.push_back(64'(header));
            foreach (contents[keys[i]][w]) stream.push_back(contents[keys[i]][w]);
          end
        end
      end

      // Split the first long packet when the stream has an odd word count
      if (stream.size() % 2 != 0) begin
        int at;
        at = 0;
        while (at < stream.size()) begin
          hn_weight_header_t header;
          header = hn_weight_header_t'(stream[at]);
          if (header.words >= 2) begin
            hn_weight_header_t second;
            second = header;
            second.words = header.words - 16'd1;
            header.words = 16'd1;
            stream[at] = 64'(header);
            stream.insert(at + 2, 64'(second));
            if (at < last_header_index) last_header_index++;
            if (at == last_header_index) last_header_index = at + 2;
            break;
          end
          at += 1 + int'(header.words);
        end
      end
      if (stream.size() % 2 != 0) $error("%s: weight stream has an odd word count", name);
      if (last_header_index >= 0) begin
        hn_weight_header_t header;
        header = hn_weight_header_t'(stream[last_header_index]);
        header.last_packet = 1'b1;
        stream[last_header_index] = 64'(header);
      end
      weight_stream = new[stream.size() * 8];
      foreach (stream[w]) for (int b = 0; b < 8; b++) weight_stream[8*w+b] = stream[w][8*b+:8];
    endfunction

    // Region at the cursor, skipping the rows of the input it must not overlap
    function hn_region_t take_region(hn_tb_rng rng, int words, ref int cursor, input int force_k);
      hn_region_t region;
      int k;
      int rows;
      k = force_k >= 0 ? force_k : rng.range(0, 3);
      rows = (words + (1 << k) - 1) >> k;
      if (rows > 512) begin
        k = 3;
        rows = (words + 7) >> 3;
      end
      for (int attempt = 0; attempt < 3; attempt++) begin
        if (cursor + rows > GB_ROWS) cursor = 0;
        if (source != null && cursor < int'(source.output_region.base_row) +
            int'(source.output_region.row_count) && cursor + rows > int'(source.output_region.base_row))
          cursor = int'(source.output_region.base_row) + int'(source.output_region.row_count);
      end
      region = '0;
      region.bank_log2 = 2'(k);
      region.first_bank = GB_BANK_W'(rng.range(0, (8 >> k) - 1) << k);
      region.base_row = GB_ROW_W'(cursor);
      region.row_count = 12'(rows);
      cursor += rows;
      return region;
    endfunction

    virtual function void place_regions(hn_tb_rng rng, int first_row, bit wide);
      int cursor;
      int spill_total;
      cursor = source != null ? source.region_end : first_row;
      if (source != null) input_region = source.output_region;
      else input_region = take_region(rng, buffer_height * buffer_width * in_groups, cursor, -1);
      output_region = take_region(rng, result_height * result_width * out_groups, cursor, -1);
      param_region = take_region(rng, out_groups * 16, cursor, -1);
      residual_region = residual_enable ?
          take_region(rng, out_height * out_width * out_groups, cursor, -1) : '0;
      spill_region = '0;
      spill_words = 0;
      if (channel_passes > 1) begin
        spill_words  = out_width * rows_per_cluster * col_blocks * ((filters + 1) / 2);
        spill_total  = spill_clusters * spill_words;
        spill_region = take_region(rng, spill_total, cursor, -1);
      end
      region_end = cursor;
    endfunction

    virtual function void place_memory(hn_tb_rng rng, ref longint unsigned arena);
      arena = (arena + 4095) & ~64'(4095);
      input_pitch = width * in_groups * 8 + (rng.chance(40) ? 8 * rng.range(1, 4) : 0);
      input_address = arena + 8 * rng.range(0, 63);
      arena = input_address + height * input_pitch + 64;
      weight_address = (arena + 15) & ~64'(15);
      arena = weight_address + weight_stream.size() + 64;
      param_address = arena + 8 * rng.range(0, 8);
      arena = param_address + out_groups * 128 + 64;
      residual_pitch = out_width * out_groups * 8 + (rng.chance(40) ? 8 * rng.range(1, 4) : 0);
      residual_address = arena + 8 * rng.range(0, 8);
      arena = residual_address + out_height * residual_pitch + 64;
      output_pitch = result_width * out_groups * 8 + (rng.chance(40) ? 8 * rng.range(1, 4) : 0);
      output_address = arena + 8 * rng.range(0, 63);
      arena = output_address + result_height * output_pitch + 64;
    endfunction

    virtual function hn_mapping_t make_mapping();
      hn_mapping_t mapping;
      int channel_step;
      mapping = '0;
      mapping.filters = 8'(filters);
      mapping.channels_per_flit = 8'(q);
      mapping.group_log2 = 8'(group_log2);
      mapping.fmaps = 8'd1;
      mapping.outputs_per_pass = 16'(out_width);
      mapping.passes = 16'(total_passes);
      mapping.channel_passes = 16'(channel_passes > 1 ? channel_passes : 0);
      mapping.spill_words = 16'(spill_words);
      mapping.cluster_enable = cluster_mask;
      mapping.pe_col_enable = 8'((1 << (rows_per_cluster * col_blocks)) - 1);
      mapping.pe_row_enable = '0;
      mapping.chain_start_rows = '0;
      mapping.chain_end_rows = '0;
      for (int block = 0; block < splits; block++) begin
        for (int r = 0; r < filter_size; r++) mapping.pe_row_enable[block*row_block+r] = 1'b1;
        if (depthwise || block == 0) mapping.chain_start_rows[block*row_block] = 1'b1;
        if (depthwise || block == splits - 1)
          mapping.chain_end_rows[block*row_block+filter_size-1] = 1'b1;
      end

      // Activation identifiers: input row from the filter row and output row, channels by split
      mapping.act_row = formula(0, row_block - 1, 1, col_bits, 255, stride, 0);
      mapping.act_row_match_shift = 8'd0;
      mapping.act_col_match_shift = 8'(group_log2);
      mapping.act_port = '0;
      if (!depthwise) begin
        if (q == 8) begin
          mapping.act_col  = formula(row_bits, 31 >> row_bits, 1, 0, 0, 0, 0);
          mapping.act_half = '0;
        end else begin
          mapping.act_col  = formula(row_bits + 1, 31 >> (row_bits + 1), 1, 0, 0, 0, 0);
          mapping.act_half = formula(row_bits, 1, 1, 0, 0, 0, 0);
        end
      end else if (q == 8) begin
        mapping.act_col  = formula(row_bits, 255, col_blocks, 0, col_blocks - 1, 1, 0);
        mapping.act_half = '0;
      end else if (col_blocks >= 2) begin
        mapping.act_col  = formula(row_bits, 255, col_blocks / 2, 1, col_blocks / 2 - 1, 1, 0);
        mapping.act_half = formula(0, 0, 0, 0, 1, 1, 0);
      end else begin
        mapping.act_col  = formula(row_bits + 1, 255, 1, 0, 0, 0, 0);
        mapping.act_half = formula(row_bits, 1, 1, 0, 0, 0, 0);
      end

      // Weight identifiers by delivery mode
      mapping.w_row = depthwise ? formula(0, 255, 1, 0, 0, 0, 0) : formula(0, 31, 1, 0, 0, 0, 0);
      mapping.w_row_match_shift = 8'd0;
      mapping.w_col_match_shift = 8'd0;
      if (weight_net == MODE_HIGH_BANDWIDTH)
        mapping.w_col = depthwise ? formula(
            0, 0, 0, 0, 255, 1, 0
        ) : formula(
            5, 7, 64, 0, 255, 1, 0
        );
      else if (weight_net == MODE_HIGH_REUSE) mapping.w_col = '0;
      else
        mapping.w_col = depthwise ? formula(
            0, 0, 0, 0, col_blocks - 1, 1, 0
        ) : formula(
            5, 7, col_blocks, 0, col_blocks - 1, 1, 0
        );

      // Output coordinates
      if (depthwise) begin
        mapping.out_ch =
            formula(row_bits, 255, col_blocks * q * groups, 0, col_blocks - 1, q * groups, 0);
        channel_step = filter_groups * splits * col_blocks * q * groups;
      end else begin
        mapping.out_ch = formula(5, 7, col_blocks * filters, 0, col_blocks - 1, filters, 0);
        channel_step   = filter_groups * col_blocks * filters;
      end
      mapping.out_row = formula(0, 0, 0, col_bits, 255, 1, 0);
      mapping.out_col = '0;
      mapping.out_ch_pass_step = pass_kind == PASS_FILTERS ? 16'(channel_step) : 16'd0;
      mapping.out_row_pass_step = pass_kind == PASS_ROWS ? 16'(rows_per_pass) : 16'd0;
      mapping.out_col_pass_step = 16'd0;
      return mapping;
    endfunction

    virtual function hn_layer_t make_layer();
      hn_layer_t layer;
      layer = '0;
      layer.in_height = 16'(buffer_height);
      layer.in_width = 16'(buffer_width);
      layer.in_channels = 16'(in_channels);
      layer.out_channels = 16'(out_channels);
      layer.out_height = 16'(out_height);
      layer.out_width = 16'(out_width);
      layer.kind = depthwise ? LAYER_DEPTHWISE : LAYER_CONV;
      layer.filter_rows = 8'(filter_size);
      layer.filter_cols = 8'(filter_size);
      layer.stride = 8'(stride);
      layer.pad_top = 8'(pad_eff);
      layer.pad_left = 8'(pad_eff);
      layer.int4 = 8'(int4);
      layer.act_mode = hn_act_mode_e'(act_mode);
      layer.act_max = 8'(act_max);
      layer.pool_mode = hn_pool_mode_e'(pool_mode);
      layer.residual_enable = 8'(residual_enable);
      layer.input_region = input_region;
      layer.output_region = output_region;
      layer.residual_region = residual_region;
      layer.param_region = param_region;
      layer.spill_region = spill_region;
      return layer;
    endfunction

    // Feeder program of one range of row groups. The program walks the channel groups in l0, the
    // input rows of every PE of the range in l1 and the input columns in l2, so each column
    // position reaches every PE before the next one reaches any, which keeps every PE within its
    // look-ahead at any width. The feeder pads l1 against the tile width and l2 against its
    // height, which is exact because the generator keeps input tiles square.
    function hn_feeder_prog_t make_feeder(int first, int last);
      hn_feeder_prog_t feeder;
      int row_start;
      int col_start;
      feeder = '0;
      row_start = first * rows_per_cluster * stride - pad_eff;
      col_start = -pad_eff;
      feeder.enable = 1'b1;
      feeder.base = 16'((row_start * buffer_width + col_start) * in_groups);
      feeder.count0 = 16'(groups_per_pass);
      feeder.count1 = 16'(((last - first + 1) * rows_per_cluster - 1) * stride + filter_size);
      feeder.count2 = 16'((out_width - 1) * stride + filter_size);
      feeder.count3 = 16'(total_passes);
      feeder.stride0 = 16'd1;
      feeder.stride1 = 16'(buffer_width * in_groups);
      feeder.stride2 = 16'(in_groups);
      if (channel_passes > 1 || (depthwise && pass_kind == PASS_FILTERS))
        feeder.stride3 = 16'(groups_per_pass);
      else if (pass_kind == PASS_ROWS)
        feeder.stride3 = 16'(rows_per_pass * stride * buffer_width * in_groups);
      else feeder.stride3 = 16'd0;
      feeder.x_start = 16'(row_start);
      feeder.y_start = 16'(col_start);
      feeder.x_pass_step = pass_kind == PASS_ROWS && channel_passes == 1 ?
          16'(rows_per_pass * stride) : 16'd0;
      feeder.y_pass_step = 16'd0;
      feeder.tag_row_base = 8'(first * rows_per_cluster * stride);
      feeder.tag_row_select = 8'b0010;
      feeder.tag_col_select = 8'b0001;
      return feeder;
    endfunction

    virtual function void build_descriptor(ref bit [7:0] d[]);
      hn_desc_flags_t flags;
      d = new[DESC_BYTES];
      foreach (d[i]) d[i] = 8'h00;
      load_input = source == null;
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

      // Input tile, with the DMA writing the zero border when it pads
      if (load_input) begin
        hn_xfer_t xfer;
        xfer = tile_xfer(
            input_address,
            input_pitch,
            in_groups,
            input_region,
            dma_pad ? 0 : input_xfer_variant,
            height,
            width
        );
        if (dma_pad) begin
          xfer.pad_before1 = 8'(pad);
          xfer.pad_after1  = 8'(pad);
          xfer.pad_before2 = 8'(pad);
          xfer.pad_after2  = 8'(pad);
        end
        hn_tb_put(d, DESC_OFF_XFER_INPUT, 1024'(xfer), DESC_XFER_BYTES);
      end
      if (residual_enable) begin
        hn_tb_put(
            d, DESC_OFF_XFER_RESIDUAL, 1024'(tile_xfer(
            residual_address, residual_pitch, out_groups, residual_region, 0, out_height, out_width
            )), DESC_XFER_BYTES);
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
        hn_tb_put(d, DESC_OFF_XFER_STORE, 1024'(tile_xfer(
                  output_address,
                  output_pitch,
                  out_groups,
                  output_region,
                  output_xfer_variant,
                  result_height,
                  result_width
                  )), DESC_XFER_BYTES);
      end
      hn_tb_put(d, DESC_OFF_LAYER, 1024'(make_layer()), 64);
      hn_tb_put(d, DESC_OFF_MAPPING, 1024'(make_mapping()), 128);

      // Placements, feeders and both route tables
      for (int i = 0; i < MAX_CLUSTERS; i++) begin
        if (cluster_mask[i])
          hn_tb_put(d, DESC_OFF_PLACEMENT + i * DESC_PLACEMENT_BYTES, 1024'(placements[i]), 4);
        hn_tb_put(d, DESC_OFF_ACT_ROUTES + i * DESC_ROUTE_BYTES, 1024'(act_routes[i]), 4);
        hn_tb_put(d, DESC_OFF_WEIGHT_ROUTES + i * DESC_ROUTE_BYTES, 1024'(weight_routes[i]), 4);
      end
      foreach (range_first[i]) begin
        hn_tb_put(d, DESC_OFF_FEEDERS + range_feeder[i] * DESC_FEEDER_BYTES, 1024'(make_feeder(
                  range_first[i], range_last[i])), DESC_FEEDER_BYTES);
      end
      descriptor_copy = d;
    endfunction

    virtual function void write_memory(hn_tb_memory memory);
      if (load_input) begin
        for (int y = 0; y < height; y++) begin
          for (int x = 0; x < width; x++) begin
            for (int b = 0; b < in_groups * 8; b++) begin
              memory.write8(input_address + y * input_pitch + x * in_groups * 8 + b,
                            b < in_channels ? model.activation[(y*width+x)*in_channels+b] : 8'h00);
            end
          end
        end
      end
      memory.write_array(weight_address, weight_stream);
      for (int g = 0; g < out_groups; g++) begin
        for (int j = 0; j < 8; j++) begin
          int m;
          m = 8 * g + j;
          memory.write32(param_address + g * 128 + j * 8, m < out_channels ? model.bias[m] : 0);
          memory.write32(param_address + g * 128 + j * 8 + 4,
                         m < out_channels ? model.scale[m] : 0);
          memory.write8(param_address + g * 128 + 64 + j,
                        m < out_channels ? 8'(model.shift[m]) : 8'h00);
        end
        for (int j = 72; j < 128; j++) memory.write8(param_address + g * 128 + j, 8'h00);
      end
      if (residual_enable) begin
        for (int y = 0; y < out_height; y++) begin
          for (int x = 0; x < out_width; x++) begin
            for (int m = 0; m < out_groups * 8; m++) begin
              memory.write8(
                  residual_address + y * residual_pitch + x * out_groups * 8 + m,
                  m < out_channels ? model.residual[(y*out_width+x)*out_channels+m] : 8'h00);
            end
          end
        end
      end
      memory.poison(output_address - 8, int'(result_height * output_pitch) + 16, 8'hEE);
      if (hn_tb_globals::knobs != null)
        hn_tb_globals::knobs.add_window(output_address,
                                        output_address + result_height * output_pitch);
    endfunction

    // Flits of every PE from the mapping interpreter, which reads only the descriptor
    virtual function void predict_flits(hn_tb_flit_board board);
      hn_mapping_model interpreter;
      interpreter = new();
      interpreter.run(descriptor_copy, input_words, weight_stream, mesh_dim);
      foreach (interpreter.pe_acts[key]) begin
        int index;
        int cluster;
        index   = key / PES_PER_CLUSTER;
        cluster = (index / 4) * mesh_dim + index % 4;
        foreach (interpreter.pe_acts[key][i])
        board.expect_act(cluster, key % PES_PER_CLUSTER, interpreter.pe_acts[key][i].data,
                         interpreter.pe_acts[key][i].tag);
        foreach (interpreter.pe_weights[key][i])
        board.expect_weight(cluster, key % PES_PER_CLUSTER, interpreter.pe_weights[key][i].data,
                            interpreter.pe_weights[key][i].tag);
      end
    endfunction

    virtual function int check_output(hn_tb_memory memory, int max_report);
      int errors;
      errors = 0;
      for (int y = 0; y < result_height; y++) begin
        for (int x = 0; x < result_width; x++) begin
          for (int m = 0; m < out_groups * 8; m++) begin
            bit [7:0] expected;
            bit [7:0] seen;
            expected = m < out_channels ? model.result[(y*result_width+x)*out_channels+m] : 8'h00;
            seen = memory.read8(output_address + y * output_pitch + x * out_groups * 8 + m);
            if (seen !== expected) begin
              if (errors < max_report) begin
                $display("OUTPUT ERROR %s: y %0d x %0d channel %0d expected %0d seen %0d", name, y,
                         x, m, $signed(expected), $signed(seen));
              end
              errors++;
            end
          end
        end
        for (longint unsigned b = result_width * out_groups * 8; b < output_pitch; b++) begin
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
      string shape_name;
      string mode_names [4] = '{"bandwidth", "reuse", "grouped", "interleaved"};
      shape_name = shape == SHAPE_POINTWISE ? "pointwise" : (shape == SHAPE_CONV ? "conv" :
          (shape == SHAPE_DEPTHWISE ? "depthwise" : "fc"));
      return $sformatf(
          "%s: %s %0dx%0d s%0d p%0d%s %0dx%0dx%0d->%0dx%0dx%0d %s q%0d G%0d P%0d splits%0d chain%0d cpasses%0d passes%0d(%s) groups %0dx%0d rows%0d cols%0d act %s weights %s act%0d pool%0d res%0d%s",
          name,
          shape_name,
          filter_size,
          filter_size,
          stride,
          pad,
          dma_pad ? "dma" : "",
          height,
          width,
          in_channels,
          out_height,
          out_width,
          out_channels,
          int4 ? "int4" : "int8",
          q,
          groups,
          filters,
          splits,
          chain,
          channel_passes,
          total_passes,
          pass_kind == PASS_ROWS ? "rows" : "filters",
          row_groups,
          filter_groups,
          rows_per_cluster,
          col_blocks,
          mode_names[act_net],
          mode_names[weight_net],
          act_mode,
          pool_mode,
          residual_enable,
          source != null ? " resident" : ""
      );
    endfunction
  endclass

  // Layer coverage of the random tests, with the mode changes between consecutive layers of a job
  class hn_tb_rs_coverage;
    int offset;
    bit sample_groups = 1'b1;

    // Sampled values
    int kind;
    int int4;
    int act_net;
    int weight_net;
    int act_from;
    int weight_from;
    int fold;
    int pool_mode;
    int act_mode;
    int stride;
    int padding;
    int residual;
    int resident;
    int odd_width;

    // Counts kept beside the covergroups, because the simulator reports no coverage at run time
    int layers;
    int kind_width_count[RS_KINDS][2];
    int act_count[4];
    int weight_count[4];
    int act_changes[4][4];
    int weight_changes[4][4];
    int fold_count[4];
    int pool_count[3];
    int act_mode_count[3];
    int stride_count[3];
    int padding_count[3];
    int residual_count[2];
    int resident_count[2];
    int width_count[2];
    int widest[RS_KINDS];
    int tallest[RS_KINDS];

    // Kinds that the layers of an added job must have, from its first layer on
    int added_kinds[$];

    // Required layer kinds by weight width
    covergroup cg_rs_kind;
      coverpoint kind {
        bins pointwise = {KIND_POINTWISE};
        bins conv3_stride1 = {KIND_CONV3_STRIDE1};
        bins conv3_stride2 = {KIND_CONV3_STRIDE2};
        bins depthwise3_stride1 = {KIND_DEPTHWISE3_STRIDE1};
        bins depthwise3_stride2 = {KIND_DEPTHWISE3_STRIDE2};
        bins fully_connected = {KIND_FULLY_CONNECTED};
      }
      coverpoint int4 {bins int8 = {0}; bins int4 = {1};}
      kind_by_width: cross kind, int4;
    endgroup

    // Delivery mode of each network
    covergroup cg_rs_mode;
      coverpoint act_net {
        bins high_bandwidth = {MODE_HIGH_BANDWIDTH};
        bins high_reuse = {MODE_HIGH_REUSE};
        bins grouped = {MODE_GROUPED_MULTICAST};
        bins interleaved = {MODE_INTERLEAVED_MULTICAST};
      }
      coverpoint weight_net {
        bins high_bandwidth = {MODE_HIGH_BANDWIDTH};
        bins high_reuse = {MODE_HIGH_REUSE};
        bins grouped = {MODE_GROUPED_MULTICAST};
        bins interleaved = {MODE_INTERLEAVED_MULTICAST};
      }
    endgroup

    // Mode change from a layer to the next layer of its job, on each network
    covergroup cg_rs_mode_change;
      coverpoint act_from {
        bins high_bandwidth = {MODE_HIGH_BANDWIDTH};
        bins high_reuse = {MODE_HIGH_REUSE};
        bins grouped = {MODE_GROUPED_MULTICAST};
        bins interleaved = {MODE_INTERLEAVED_MULTICAST};
      }
      coverpoint act_net {
        bins high_bandwidth = {MODE_HIGH_BANDWIDTH};
        bins high_reuse = {MODE_HIGH_REUSE};
        bins grouped = {MODE_GROUPED_MULTICAST};
        bins interleaved = {MODE_INTERLEAVED_MULTICAST};
      }
      coverpoint weight_from {
        bins high_bandwidth = {MODE_HIGH_BANDWIDTH};
        bins high_reuse = {MODE_HIGH_REUSE};
        bins grouped = {MODE_GROUPED_MULTICAST};
        bins interleaved = {MODE_INTERLEAVED_MULTICAST};
      }
      coverpoint weight_net {
        bins high_bandwidth = {MODE_HIGH_BANDWIDTH};
        bins high_reuse = {MODE_HIGH_REUSE};
        bins grouped = {MODE_GROUPED_MULTICAST};
        bins interleaved = {MODE_INTERLEAVED_MULTICAST};
      }
      act_change: cross act_from, act_net;
      weight_change: cross weight_from, weight_net;
    endgroup

    // Folds, post-processing and input placement
    covergroup cg_rs_layer;
      coverpoint fold {
        bins none = {FOLD_NONE};
        bins chain = {FOLD_CHAIN};
        bins channel_passes = {FOLD_CHANNEL_PASSES};
        bins both = {FOLD_BOTH};
      }
      coverpoint pool_mode {bins none = {0}; bins max = {1}; bins average = {2};}
      coverpoint act_mode {bins none = {0}; bins relu = {1}; bins relu6 = {2};}
      coverpoint stride {bins one = {1}; bins two = {2};}
      coverpoint padding {bins none = {0}; bins feeder = {1}; bins dma = {2};}
      coverpoint residual {bins off = {0}; bins on = {1};}
      coverpoint resident {bins loaded = {0}; bins resident = {1};}
      coverpoint odd_width {bins even = {0}; bins odd = {1};}
    endgroup

    function new(int start = 0);
      offset = start;
      cg_rs_kind = new();
      cg_rs_mode = new();
      cg_rs_mode_change = new();
      cg_rs_layer = new();
    endfunction

    // Sample a layer; previous is the layer before it in the same job, or null
    function void sample(hn_tb_rs_case layer_case, hn_tb_rs_case previous);
      kind = int'(kind_of(layer_case));
      int4 = layer_case.int4;
      act_net = int'(layer_case.act_net);
      weight_net = int'(layer_case.weight_net);
      act_from = previous == null ? -1 : int'(previous.act_net);
      weight_from = previous == null ? -1 : int'(previous.weight_net);
      fold = int'(layer_case.fold_kind());
      pool_mode = layer_case.pool_mode;
      act_mode = layer_case.act_mode;
      stride = layer_case.stride;
      padding = layer_case.pad == 0 ? 0 : (layer_case.dma_pad ? 2 : 1);
      residual = layer_case.residual_enable;
      resident = layer_case.source != null;
      odd_width = layer_case.width % 2;
      if (sample_groups) begin
        if (kind != KIND_ANY) cg_rs_kind.sample();
        cg_rs_mode.sample();
        if (previous != null) cg_rs_mode_change.sample();
        cg_rs_layer.sample();
      end

      // Tally the same points
      layers++;
      if (kind != KIND_ANY) begin
        kind_width_count[kind][int4]++;
        if (layer_case.out_width > widest[kind]) widest[kind] = layer_case.out_width;
        if (layer_case.out_height > tallest[kind]) tallest[kind] = layer_case.out_height;
      end
      act_count[act_net]++;
      weight_count[weight_net]++;
      if (previous != null) begin
        act_changes[act_from][act_net]++;
        weight_changes[weight_from][weight_net]++;
      end
      fold_count[fold]++;
      pool_count[pool_mode]++;
      act_mode_count[act_mode]++;
      stride_count[stride]++;
      padding_count[padding]++;
      residual_count[residual]++;
      resident_count[resident]++;
      width_count[odd_width]++;
    endfunction

    static function hn_tb_kind_e kind_of(hn_tb_rs_case layer_case);
      if (layer_case.shape == SHAPE_POINTWISE) return KIND_POINTWISE;
      if (layer_case.shape == SHAPE_FULLY_CONNECTED) return KIND_FULLY_CONNECTED;
      if (layer_case.filter_size != 3) return KIND_ANY;
      if (layer_case.shape == SHAPE_CONV)
        return layer_case.stride == 1 ? KIND_CONV3_STRIDE1 : KIND_CONV3_STRIDE2;
      return layer_case.stride == 1 ? KIND_DEPTHWISE3_STRIDE1 : KIND_DEPTHWISE3_STRIDE2;
    endfunction

    // Plan a job for the required kinds that the jobs so far left out; returns 0 when none is
    // missing. A 3x3 convolution takes at most four input channels without folds and a fully
    // connected layer a 1x1 input, so only one of them fits a job, as its first layer. The 1x1
    // and depthwise kinds take any input and follow it.
    function bit plan_added_job();
      hn_tb_kind_e first_only[3] = '{KIND_CONV3_STRIDE1, KIND_CONV3_STRIDE2, KIND_FULLY_CONNECTED};
      hn_tb_kind_e any_input[3] = '{
          KIND_DEPTHWISE3_STRIDE1,
          KIND_DEPTHWISE3_STRIDE2,
          KIND_POINTWISE
      };
      added_kinds.delete();
      foreach (first_only[k]) begin
        if (added_kinds.size() == 0 && kind_count(first_only[k]) == 0)
          added_kinds.push_back(first_only[k]);
      end
      foreach (any_input[k]) if (kind_count(any_input[k]) == 0) added_kinds.push_back(any_input[k]);
      return added_kinds.size() > 0;
    endfunction

    // Kind of layer i of an added job: the planned kind, which the layer must have, or else a
    // kind chosen for coverage. Returns whether the kind is planned.
    function bit choose_added_kind(int i, output int kind_wanted, output int int4_wanted);
      if (i >= added_kinds.size()) begin
        choose_kind(i == 0, kind_wanted, int4_wanted);
        return 1'b0;
      end
      kind_wanted = added_kinds[i];
      int4_wanted = (offset + layers) % 2;
      return 1'b1;
    endfunction

    function int kind_count(int kind);
      return kind_width_count[kind][0] + kind_width_count[kind][1];
    endfunction

    // Kind that no layer has had yet, else a kind and weight width that no layer has had yet. The
    // first layer of a job has a free input, and a 3x3 convolution takes at most four input
    // channels without folds and a fully connected layer a 1x1 input, so these come first there.
    function void choose_kind(bit first_layer, output int kind_wanted, output int int4_wanted);
      hn_tb_kind_e order[RS_KINDS] = '{
          KIND_CONV3_STRIDE1,
          KIND_CONV3_STRIDE2,
          KIND_FULLY_CONNECTED,
          KIND_DEPTHWISE3_STRIDE1,
          KIND_DEPTHWISE3_STRIDE2,
          KIND_POINTWISE
      };
      kind_wanted = KIND_ANY;
      int4_wanted = -1;
      for (int round = 0; round < 2 && kind_wanted == KIND_ANY; round++) begin
        for (int k = 0; k < RS_KINDS && kind_wanted == KIND_ANY; k++) begin
          int candidate;
          candidate = first_layer ? order[k] : (offset + layers + k) % RS_KINDS;
          for (int w = 0; w < 2; w++) begin
            int width;
            int seen;
            width = (w + offset + layers) % 2;
            seen = round == 0 ? kind_width_count[candidate][0] + kind_width_count[candidate][1] :
                kind_width_count[candidate][width];
            if (kind_wanted == KIND_ANY && seen == 0) begin
              kind_wanted = candidate;
              int4_wanted = width;
            end
          end
        end
      end
    endfunction

    // Modes of the next layer. Each network takes the mode that scores best: a change from the
    // previous layer that no layer has made yet, changes still open from the new mode, and a mode
    // not used yet. Ties go by a rotation that differs between the tests. Each of the three random
    // targets also favours its own third of the 16 changes, so that their runs together reach
    // changes that none of them would reach alone.
    function void choose_modes(hn_tb_rs_case previous, output int act_wanted,
                               output int weight_wanted);
      int best_act;
      int best_weight;
      act_wanted = -1;
      weight_wanted = -1;
      best_act = -1;
      best_weight = -1;
      for (int m = 0; m < 4; m++) begin
        int mode;
        int act_score;
        int weight_score;
        mode = (m + offset + layers) % 4;
        act_score = act_count[mode] == 0 ? 4 : 0;
        weight_score = weight_count[mode] == 0 ? 4 : 0;
        if (previous != null && act_changes[previous.act_net][mode] == 0) begin
          act_score += 8;
          if (owned_change(int'(previous.act_net), mode)) act_score += 16;
        end
        if (previous != null && weight_changes[previous.weight_net][mode] == 0) begin
          weight_score += 8;
          if (owned_change(int'(previous.weight_net), mode)) weight_score += 16;
        end
        for (int to = 0; to < 4; to++) begin
          if (act_changes[mode][to] == 0) act_score++;
          if (weight_changes[mode][to] == 0) weight_score++;
        end
        if (act_score > best_act) begin
          best_act   = act_score;
          act_wanted = mode;
        end
        if (weight_score > best_weight) begin
          best_weight   = weight_score;
          weight_wanted = mode;
        end
      end
    endfunction

    // Fold that no layer has had yet, channel passes first because only a pointwise or fully
    // connected layer can take them without a chain
    function int choose_fold(bit allow_folds);
      hn_tb_fold_e order[4] = '{FOLD_CHANNEL_PASSES, FOLD_BOTH, FOLD_CHAIN, FOLD_NONE};
      if (!allow_folds) return -1;
      foreach (order[k]) if (fold_count[order[k]] == 0) return int'(order[k]);
      return -1;
    endfunction

    function bit owned_change(int from, int to);
      return (from * 4 + to) % 3 == offset % 3;
    endfunction

    function int kinds_missing();
      int missing;
      missing = 0;
      foreach (kind_width_count[k]) if (kind_width_count[k][0] + kind_width_count[k][1] == 0) missing++;
      return missing;
    endfunction

    function int modes_missing();
      int missing;
      missing = 0;
      for (int m = 0; m < 4; m++) begin
        if (act_count[m] == 0) missing++;
        if (weight_count[m] == 0) missing++;
      end
      return missing;
    endfunction

    function int changes_seen(bit weights);
      int seen;
      seen = 0;
      for (int from = 0; from < 4; from++) begin
        for (int to = 0; to < 4; to++) begin
          if ((weights ? weight_changes[from][to] : act_changes[from][to]) > 0) seen++;
        end
      end
      return seen;
    endfunction

    function void report(string prefix);
      string mode_names[4] = '{"high bandwidth", "high reuse", "grouped", "interleaved"};
      string kind_names[RS_KINDS] = '{
          "1x1",
          "3x3 stride 1",
          "3x3 stride 2",
          "depthwise 3x3 stride 1",
          "depthwise 3x3 stride 2",
          "fully connected"
      };
      string line;
      $display("%s coverage over %0d layers", prefix, layers);
      foreach (kind_names[k]) begin
        $display("%s   %-23s int8 %3d  int4 %3d  largest output %0dx%0d", prefix, kind_names[k],
                 kind_width_count[k][0], kind_width_count[k][1], tallest[k], widest[k]);
      end
      for (int m = 0; m < 4; m++) begin
        $display("%s   %-15s activations %3d  weights %3d", prefix, mode_names[m], act_count[m],
                 weight_count[m]);
      end
      for (int net = 0; net < 2; net++) begin
        line = "";
        for (int from = 0; from < 4; from++) begin
          for (int to = 0; to < 4; to++) begin
            line = {line, $sformatf(" %0d", net == 0 ? act_changes[from][to] :
                weight_changes[from][to])};
          end
        end
        $display("%s   %s mode changes %0d of 16 seen, counts from-to:%s", prefix,
                 net == 0 ? "activation" : "weight", changes_seen(net), line);
      end
      $display("%s   folds none %0d chain %0d channel passes %0d both %0d", prefix, fold_count[0],
               fold_count[1], fold_count[2], fold_count[3]);
      $display("%s   pool none %0d max %0d average %0d, activation none %0d relu %0d relu6 %0d",
               prefix, pool_count[0], pool_count[1], pool_count[2], act_mode_count[0],
               act_mode_count[1], act_mode_count[2]);
      $display("%s   stride 1 %0d 2 %0d, padding none %0d feeder %0d dma %0d, residual %0d", prefix,
               stride_count[1], stride_count[2], padding_count[0], padding_count[1],
               padding_count[2], residual_count[1]);
      $display("%s   input loaded %0d resident %0d, width even %0d odd %0d", prefix,
               resident_count[0], resident_count[1], width_count[0], width_count[1]);
    endfunction
  endclass

  localparam int SOLVE_ATTEMPTS = 4;
  localparam int FALLBACK_ATTEMPTS = 3;

  // Solve one layer for the tensor the source layer left and plan its mesh. A solve whose mesh plan
  // fails is retried without the wanted choices, and the last attempts solve the shape-keeping
  // fallback, so a chained position always gets a layer. A required kind stays wanted through
  // the retries, and a layer of another kind is solved again, so that only the fallback can
  // replace it.
  function automatic hn_tb_rs_case hn_tb_rs_new_layer(
      string name, hn_tb_rng rng, int mesh_dim, bit allow_folds, bit require_folds,
      hn_tb_rs_case source, int act_wanted = -1, int weight_wanted = -1, int pool_wanted = -1,
      int kind_wanted = -1, int int4_wanted = -1, int fold_wanted = -1,
      bit kind_required = 1'b0);
    hn_tb_rs_choice choice;
    hn_tb_rs_case   layer_case;
    bit             relaxed;
    choice = new(mesh_dim);
    choice.allow_folds = allow_folds;
    choice.require_folds = require_folds;

    // Limit the output channels so the next layer's fallback fits the mesh
    choice.next_channels = mesh_dim < 4 ? 32 : 96;
    choice.wide_channels = mesh_dim < 4 ? 16 : 32;
    if (source != null) begin
      choice.fixed_height = source.result_height;
      choice.fixed_width = source.result_width;
      choice.fixed_channels = source.out_channels;
    end
    relaxed = 1'b0;
    for (int attempt = 0; attempt < SOLVE_ATTEMPTS + FALLBACK_ATTEMPTS; attempt++) begin
      bit solved;

      // Set the wanted choices, or drop them
      choice.allow_pool = !relaxed && pool_wanted >= 0;
      choice.pool_wanted = relaxed ? -1 : pool_wanted;
      choice.act_wanted = relaxed ? -1 : act_wanted;
      choice.weight_wanted = relaxed ? -1 : weight_wanted;
      choice.kind_wanted = relaxed && !kind_required ? -1 : kind_wanted;
      choice.fold_wanted = relaxed ? -1 : fold_wanted;
      choice.fallback = attempt >= SOLVE_ATTEMPTS && source != null;
      choice.height_wanted = rng.chance(80) ? rng.range(14, choice.max_rows) :
          rng.range(1, choice.max_rows);
      choice.width_wanted = choice.height_wanted;
      choice.int4_wanted = relaxed || int4_wanted < 0 ? rng.range(0, 1) : int4_wanted;
      choice.dma_wanted = source == null && rng.chance(50);

      // Solve
      choice.srandom(rng.next32());
      hn_tb_rs_choice::solve_calls++;
      solved = choice.randomize() == 1;
      if (!solved) begin
        hn_tb_rs_choice::unsolved_calls++;
        $display("%s: no solution%s", name, relaxed ? "" : " with the wanted kind and modes");
        relaxed = 1'b1;
        continue;
      end
      if (!choice.settled) begin
        hn_tb_rs_choice::rejected_calls++;
        $display("%s: solution breaks a mapping rule: %s", name, choice.reason);
        continue;
      end

      // Plan the mesh
      layer_case = new(name);
      layer_case.source = source;
      if (layer_case.generate_layer(rng, choice)) begin
        if (kind_required && !choice.fallback &&
            int'(hn_tb_rs_coverage::kind_of(layer_case)) != kind_wanted) begin
          hn_tb_rs_choice::rejected_calls++;
          $display("%s: solution lacks the required kind %0d", name, kind_wanted);
          continue;
        end
        if (kind_required && choice.fallback)
          $display("%s: the fallback replaced the required kind %0d", name, kind_wanted);
        layer_case.input_xfer_variant  = rng.range(0, 2);
        layer_case.output_xfer_variant = rng.range(0, 2);
        if (choice.fallback) hn_tb_rs_choice::layers_fallback++;
        else if (relaxed) hn_tb_rs_choice::layers_retried++;
        else if (attempt == 0) hn_tb_rs_choice::layers_first_solve++;
        else hn_tb_rs_choice::layers_retried++;
        return layer_case;
      end
      hn_tb_rs_choice::plan_failures++;
      $display("%s: no conflict-free feeder trees for the solved layer", name);
      if (attempt >= 1) relaxed = 1'b1;
    end
    hn_tb_rs_choice::layers_missing++;
    $display("%s: no legal layer found, last reason: %s", name, choice.reason);
    return null;
  endfunction

  // Solve only the fallback on a layer's result, with as many attempts as a chained layer gets
  function automatic bit hn_tb_rs_fallback_fits(hn_tb_rng rng, int mesh_dim, hn_tb_rs_case source);
    hn_tb_rs_choice choice;
    hn_tb_rs_case   layer_case;
    choice = new(mesh_dim);
    choice.fallback = 1'b1;
    choice.next_channels = mesh_dim < 4 ? 32 : 96;
    choice.wide_channels = mesh_dim < 4 ? 16 : 32;
    choice.fixed_height = source.result_height;
    choice.fixed_width = source.result_width;
    choice.fixed_channels = source.out_channels;
    for (int attempt = 0; attempt < FALLBACK_ATTEMPTS; attempt++) begin
      choice.srandom(rng.next32());
      if (choice.randomize() != 1) begin
        $display("%s: no solution for the fallback", source.name);
        return 1'b0;
      end
      if (!choice.settled) begin
        $display("%s: fallback breaks a mapping rule: %s", source.name, choice.reason);
        return 1'b0;
      end
      layer_case = new({source.name, "_fallback"});
      layer_case.source = source;
      if (layer_case.generate_layer(rng, choice)) return 1'b1;
      $display("%s: no conflict-free feeder trees for the fallback", source.name);
    end
    return 1'b0;
  endfunction

  // Print the solve statistics
  function automatic void hn_tb_rs_report_solves(string prefix);
    $display("%s solves: %0d randomize() calls, %0d without solution, %0d rejected, %0d mesh plans failed",
             prefix, hn_tb_rs_choice::solve_calls, hn_tb_rs_choice::unsolved_calls,
             hn_tb_rs_choice::rejected_calls, hn_tb_rs_choice::plan_failures);
    $display("%s layers: %0d on the first solve, %0d on a later solve, %0d fallback, %0d missing", prefix,
             hn_tb_rs_choice::layers_first_solve, hn_tb_rs_choice::layers_retried,
             hn_tb_rs_choice::layers_fallback, hn_tb_rs_choice::layers_missing);
  endfunction

endpackage
