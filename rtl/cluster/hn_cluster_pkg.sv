// Cluster internal types

package hn_cluster_pkg;

  import hn_pkg::*;

  // Consumers of a configuration slot: the PEs, then the output stage
  localparam int CONSUMERS = PES_PER_CLUSTER + 1;
  localparam int CONSUMER_OUT = PES_PER_CLUSTER;
  localparam int PE_INDEX_W = $clog2(PES_PER_CLUSTER);

  // PE loop widths
  localparam int TAP_W = 2;
  localparam int STRIDE_W = 2;
  localparam int GROUP_LOG2_W = 2;
  localparam int FILTER_W = 5;
  localparam int COUNT_W = 16;
  localparam int POSITION_W = COUNT_W + 1;
  localparam int PAIR_W = 4;
  localparam int WEIGHT_WORDS = PE_WEIGHT_BYTES / WORD_BYTES;
  localparam int WEIGHT_HALF_WORDS = WEIGHT_WORDS / 2;
  localparam int WEIGHT_WORD_W = $clog2(WEIGHT_WORDS);
  localparam int WEIGHT_BYTE_W = $clog2(PE_WEIGHT_BYTES);
  localparam int ACT_BYTE_W = $clog2(PE_ACT_BYTES);
  localparam int PSUM_INDEX_W = $clog2(PE_PSUM_ENTRIES);
  localparam int PSUM_BANK_ENTRIES = PE_PSUM_ENTRIES / 2;
  localparam int PRODUCT_W = 16;
  localparam int WINDOW_AHEAD_W = 5;
  localparam int LAYER_SEQ_W = 3;
  localparam int FMAP_W = 2;
  localparam int WINDOW_GROUP_W = 2;

  // Per-layer PE configuration, copied into the PE when it switches layers
  typedef struct packed {
    logic layer_parity;
    logic enabled;
    logic chain_start;
    logic chain_end;
    logic depthwise;
    logic int4;
    logic act_half;
    logic act_port;
    logic q8;
    logic [GROUP_LOG2_W-1:0] group_log2;
    logic [FMAP_W-1:0] fmap_last;
    logic [PSUM_INDEX_W:0] fmap_psum_stride;
    logic [TAP_W-1:0] taps;
    logic [STRIDE_W-1:0] stride;
    logic [FILTER_W-1:0] filters;
    logic [COUNT_W-1:0] outputs;
    logic [COUNT_W-1:0] passes;
    logic [POSITION_W-1:0] positions;
    logic [WEIGHT_WORD_W:0] weight_flits;
    logic weight_double;
    logic psum_double;
    logic [PAIR_W-1:0] pairs;
    logic [1:0] slot_log2;
    logic [ACT_BYTE_W-1:0] pixel_step;
  } hn_pe_cfg_t;

  // Fields shared by every PE of a layer
  typedef struct packed {
    logic layer_parity;
    logic depthwise;
    logic int4;
    logic q8;
    logic [GROUP_LOG2_W-1:0] group_log2;
    logic [FMAP_W-1:0] fmap_last;
    logic [PSUM_INDEX_W:0] fmap_psum_stride;
    logic [TAP_W-1:0] taps;
    logic [STRIDE_W-1:0] stride;
    logic [FILTER_W-1:0] filters;
    logic [COUNT_W-1:0] outputs;
    logic [COUNT_W-1:0] passes;
    logic [POSITION_W-1:0] positions;
    logic [WEIGHT_WORD_W:0] weight_flits;
    logic weight_double;
    logic psum_double;
    logic [PAIR_W-1:0] pairs;
    logic [1:0] slot_log2;
    logic [ACT_BYTE_W-1:0] pixel_step;
    logic [TAG_ID_W-1:0] act_row_mask;
    logic [TAG_ID_W-1:0] act_col_mask;
    logic [TAG_ID_W-1:0] w_row_mask;
    logic [TAG_ID_W-1:0] w_col_mask;
    hn_psum_dest_e dest;
    logic chain_in;
    logic reload_in;
    logic [15:0] out_ch_pass_step;
    logic [15:0] out_row_pass_step;
    logic [15:0] out_col_pass_step;
    logic [15:0] fmap_out_row_step;
    logic [COUNT_W-1:0] channel_passes;
  } hn_layer_common_t;

  // Match key: a tag field matches when (field & mask) == key and ok is set
  typedef struct packed {
    logic ok;
    logic [TAG_ID_W-1:0] key;
  } hn_match_key_t;

  // Identifiers of one PE for one layer
  typedef struct packed {
    logic enabled;
    logic chain_start;
    logic chain_end;
    logic act_half;
    logic act_port;
    hn_match_key_t act_row;
    hn_match_key_t act_col;
    hn_match_key_t w_row;
    hn_match_key_t w_col;
    logic [OUT_CH_W-1:0] out_ch;
    logic [OUT_ROW_W-1:0] out_row;
    logic [OUT_COL_W-1:0] out_col;
  } hn_pe_ids_t;

  // One pixel waiting to drain from a PE
  typedef struct packed {
    logic bank;
    logic single;
    logic [PAIR_W-1:0] pairs;
    logic [FMAP_W-1:0] fmap_last;
    logic [PSUM_INDEX_W-1:0] fmap_psum_stride;
    logic odd;
    logic last;
    logic parity;
    logic chain_start;
    logic chain_end;
  } hn_pe_drain_t;

  // Operands of one PE issue slot, registered after the scratchpad read
  typedef struct packed {
    logic [MULTS_PER_PE-1:0][ACT_W-1:0] act;
    logic [MULTS_PER_PE-1:0][WEIGHT_W-1:0] weight;
    logic [LANES_PER_PE-1:0] adders;
    logic [PSUM_INDEX_W-3:0] group;
    logic lanes4;
    logic upper;
    logic int4;
    logic last;
  } hn_pe_operand_t;

  // Build a PE configuration from the shared fields and its identifiers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hn_pe_cfg_t pe_cfg_build(hn_layer_common_t common, hn_pe_ids_t ids);
    hn_pe_cfg_t pe_cfg;
    pe_cfg.layer_parity = common.layer_parity;
    pe_cfg.enabled = ids.enabled;
    pe_cfg.chain_start = ids.chain_start;
    pe_cfg.chain_end = ids.chain_end;
    pe_cfg.depthwise = common.depthwise;
    pe_cfg.int4 = common.int4;
    pe_cfg.act_half = ids.act_half;
    pe_cfg.act_port = ids.act_port;
    pe_cfg.q8 = common.q8;
    pe_cfg.group_log2 = common.group_log2;
    pe_cfg.fmap_last = common.fmap_last;
    pe_cfg.fmap_psum_stride = common.fmap_psum_stride;
    pe_cfg.taps = common.taps;
    pe_cfg.stride = common.stride;
    pe_cfg.filters = common.filters;
    pe_cfg.outputs = common.outputs;
    pe_cfg.passes = common.passes;
    pe_cfg.positions = common.positions;
    pe_cfg.weight_flits = common.weight_flits;
    pe_cfg.weight_double = common.weight_double;
    pe_cfg.psum_double = common.psum_double;
    pe_cfg.pairs = common.pairs;
    pe_cfg.slot_log2 = common.slot_log2;
    pe_cfg.pixel_step = common.pixel_step;
    return pe_cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
