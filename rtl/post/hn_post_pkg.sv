// Post-processing definitions

package hn_post_pkg;

  import hn_pkg::*;

  // Lane arithmetic
  localparam int SHIFT_W = 6;
  localparam int PRODUCT_W = 2 * PSUM_W;
  localparam int LANE_CLAMP_W = 10;
  localparam int LANE_LATENCY = 7;
  localparam int POOL_SUM_W = ACT_W + 2;

  // Channel blocks and groups
  localparam int PARAM_BLOCK_CHANNELS = 16;
  localparam int BLOCK_W = OUT_CH_W - 4;
  localparam int GROUP_W = OUT_CH_W - 3;
  localparam int PARAM_USED_WORDS = 9;
  localparam int PARAM_SHIFT_WORD = 8;

  // Buffering per lane pair
  localparam int RESULT_DEPTH = 10;
  localparam int RESIDUAL_DEPTH = 4;
  localparam int GATHER_ENTRIES = 9;
  localparam int GATHER_COUNT_W = 6;
  localparam int WORD_QUEUE_DEPTH = 2;

  // Per-layer settings the lanes and packer use
  typedef struct packed {
    logic [15:0] out_channels;
    logic [GB_INDEX_W-1:0] out_width;
    logic [GB_INDEX_W-1:0] out_w_eff;
    logic [15:0] pooled_rows;
    logic pooled;
    logic average;
    logic [GB_INDEX_W-1:0] cgroups;
    hn_act_mode_e act_mode;
    logic [ACT_W-1:0] act_max;
    logic residual_enable;
    hn_region_t output_region;
    hn_region_t residual_region;
    hn_region_t param_region;
  } hn_post_layer_t;

  // Parameters of one output channel
  typedef struct packed {
    logic [PSUM_W-1:0]  scale;
    logic [PSUM_W-1:0]  bias;
    logic [SHIFT_W-1:0] shift;
  } hn_post_param_t;

  // Pair at the admission point, with its output word
  typedef struct packed {
    logic parity;
    logic end_marker;
    logic [1:0] lane_valid;
    logic [OUT_CH_W-1:0] channel;
    logic [BLOCK_W-1:0] block;
    logic [GB_INDEX_W-1:0] index;
    logic [GB_INDEX_W-1:0] residual_index;
    logic [WORD_BYTES-1:0] need_mask;
    logic [1:0][PSUM_W-1:0] value;
  } hn_post_head_t;

  // Pair bookkeeping that travels beside the lanes
  typedef struct packed {
    logic parity;
    logic end_marker;
    logic [1:0] lane_valid;
    logic [2:0] position;
    logic [GB_INDEX_W-1:0] index;
    logic [WORD_BYTES-1:0] need_mask;
    logic pooled;
    logic average;
    logic need_residual;
    logic residual_new;
  } hn_post_meta_t;

  // Lane results waiting for the residual
  typedef struct packed {
    hn_post_meta_t meta;
    logic [1:0][LANE_CLAMP_W-1:0] value;
  } hn_post_result_t;

  // Finished bytes on their way to the packer
  typedef struct packed {
    hn_post_meta_t meta;
    logic [1:0][ACT_W-1:0] value;
  } hn_post_byte_pair_t;

  // Completed output word
  typedef struct packed {
    logic parity;
    logic [GB_INDEX_W-1:0] index;
    logic [WORD_W-1:0] data;
  } hn_post_word_t;

endpackage
