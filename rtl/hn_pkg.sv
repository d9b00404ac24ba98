// Hutton-NPU shared definitions

package hn_pkg;

  // Array geometry
  localparam int PE_DIM = 4;
  localparam int PES_PER_CLUSTER = PE_DIM * PE_DIM;
  localparam int MAX_MESH_DIM = 4;
  localparam int MAX_CLUSTERS = MAX_MESH_DIM * MAX_MESH_DIM;
  localparam int MAX_FEEDERS = 2 * MAX_MESH_DIM;
  localparam int LANES_PER_CLUSTER = 2;

  // Clusters that a build of mesh_dim x mesh_dim holds, numbered as in the 4x4 build
  function automatic logic [MAX_CLUSTERS-1:0] build_clusters(int mesh_dim);
    logic [MAX_CLUSTERS-1:0] mask;
    mask = '0;
    for (int row = 0; row < mesh_dim; row++) begin
      for (int col = 0; col < mesh_dim; col++) begin
        mask[row*MAX_MESH_DIM+col] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Data widths
  localparam int ACT_W = 8;
  localparam int WEIGHT_W = 8;
  localparam int PE_PSUM_W = 24;
  localparam int PSUM_W = 32;
  localparam int WORD_W = 64;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int CHANNELS_PER_WORD = WORD_BYTES;
  localparam int MULTS_PER_PE = 2;
  localparam int LANES_PER_PE = 4;
  localparam int MAC_COUNT_W = $clog2(LANES_PER_PE * PES_PER_CLUSTER + 1);

  // PE scratchpads
  localparam int PE_ACT_BYTES = 16;
  localparam int PE_WEIGHT_BYTES = 96;
  localparam int PE_WEIGHT_HALF_BYTES = PE_WEIGHT_BYTES / 2;
  localparam int PE_PSUM_ENTRIES = 16;

  // 24-bit run limits, in products per psum before it leaves the cluster
  localparam int RUN_LIMIT_INT8 = 511;
  localparam int RUN_LIMIT_INT4 = 8191;

  // Global buffer
  localparam int GB_BANKS = 8;
  localparam int GB_BANK_W = $clog2(GB_BANKS);
  localparam int GB_ROWS = 2048;
  localparam int GB_ROW_W = $clog2(GB_ROWS);
  localparam int GB_WORDS = GB_BANKS * GB_ROWS;
  localparam int GB_INDEX_W = $clog2(GB_WORDS);
  localparam int GB_READ_LATENCY = 4;

  // Buffer ECC: a (72,64) SECDED code, check bits stored above the data bits
  localparam int GB_CHECK_W = 8;
  localparam int GB_CODE_W = WORD_W + GB_CHECK_W;
  localparam int GB_CODE_BIT_W = $clog2(GB_CODE_W);
  localparam int GB_CLEAR_CYCLES = GB_ROWS;
  localparam int GB_ECC_COUNT_W = 16;

  // AXI4 manager
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 5;
  localparam int AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int DMA_READ_TAGS = 32;
  localparam int DMA_WRITE_TAGS = 16;
  localparam int DMA_READ_MAX_BEATS = 16;
  localparam int DMA_WRITE_MAX_BEATS = 32;

  // AXI4-Lite subordinate
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  // AXI responses
  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // Weight staging ring
  localparam int WRING_BYTES = 8192;
  localparam int WRING_SLOTS = WRING_BYTES / AXI_BEAT_BYTES;
  localparam int WRING_SLOT_W = $clog2(WRING_SLOTS);

  // Job and descriptor bookkeeping
  localparam int JOB_QUEUE_DEPTH = 4;
  localparam int FLUSH_CYCLES = 32;
  localparam int SEM_POLL_INTERVAL = 64;
  // A descriptor holds a slot from fetch to drain and a tail entry from drain to retire
  localparam int DESC_SLOTS = 4;
  localparam int DESC_IN_FLIGHT = 2 * DESC_SLOTS;
  localparam int JOB_SEQ_W = 16;
  localparam int DESC_SEQ_W = 8;
  localparam int RING_INDEX_W = 16;

  // ---------------------------------------------------------------------------
  // Buffer regions
  // ---------------------------------------------------------------------------

  // Word i lies at row base_row + (i >> k) in bank first_bank + (i[k-1:0] ^ i[2k-1:k])
  typedef struct packed {
    logic [3:0] reserved;
    logic [11:0] row_count;
    logic [GB_ROW_W-1:0] base_row;
    logic [1:0] bank_log2;
    logic [GB_BANK_W-1:0] first_bank;
  } hn_region_t;

  typedef struct packed {
    logic [GB_BANK_W-1:0] bank;
    logic [GB_ROW_W-1:0]  row;
  } hn_gb_location_t;

  // Buffer requester port
  typedef struct packed {
    logic write;
    hn_region_t region;
    logic [GB_INDEX_W-1:0] index;
    logic [WORD_W-1:0] wdata;
  } hn_gb_req_t;

  // Uncorrectable word that a requester used for a live layer, reported to the command processor
  typedef struct packed {
    logic layer_parity;
    hn_gb_location_t location;
  } hn_gb_ecc_fault_t;

  // Errors that the buffer found in one cycle, for the capture, count and interrupt registers. The
  // capture fields are those of the lowest-numbered bank with an error in that cycle.
  typedef struct packed {
    logic [GB_BANK_W:0] corrected;
    logic any_uncorrectable;
    logic detected;
    logic capture_uncorrectable;
    hn_gb_location_t location;
    logic [GB_CHECK_W-1:0] syndrome;
  } hn_gb_ecc_event_t;

  // Armed error injection: flip bit0, and bit1 too when second is set, of the next port write
  // granted to bank
  typedef struct packed {
    logic [GB_BANK_W-1:0] bank;
    logic [GB_CODE_BIT_W-1:0] bit0;
    logic second;
    logic [GB_CODE_BIT_W-1:0] bit1;
  } hn_gb_inject_t;

  // Requester ports, in crossbar order
  localparam int GB_PORT_DMA_WRITE0 = 0;
  localparam int GB_PORT_DMA_WRITE1 = 1;
  localparam int GB_PORT_DMA_READ0 = 2;
  localparam int GB_PORT_DMA_READ1 = 3;
  localparam int GB_PORT_SPILL0 = 4;

  function automatic int gb_port_spill(int row);
    return GB_PORT_SPILL0 + row;
  endfunction

  function automatic int gb_port_reload(int mesh_dim, int row);
    return GB_PORT_SPILL0 + mesh_dim + row;
  endfunction

  function automatic int gb_port_feeder(int mesh_dim, int feeder);
    return GB_PORT_SPILL0 + 2 * mesh_dim + feeder;
  endfunction

  function automatic int gb_port_post_write(int mesh_dim, int group);
    return GB_PORT_SPILL0 + 4 * mesh_dim + group;
  endfunction

  function automatic int gb_port_post_read(int mesh_dim, int group);
    return GB_PORT_SPILL0 + 5 * mesh_dim + group;
  endfunction

  function automatic int gb_port_count(int mesh_dim);
    return GB_PORT_SPILL0 + 6 * mesh_dim;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor layout (1 KiB, little-endian, byte offsets)
  // ---------------------------------------------------------------------------

  localparam int DESC_BYTES = 1024;
  localparam int DESC_BEATS = DESC_BYTES / AXI_BEAT_BYTES;
  localparam int DESC_BEAT_W = $clog2(DESC_BEATS);
  localparam logic [7:0] DESC_MAGIC = 8'hA5;

  localparam int DESC_OFF_WEIGHT_ADDR = 'h000;
  localparam int DESC_OFF_WEIGHT_BYTES = 'h008;
  localparam int DESC_OFF_FLAGS = 'h00C;
  localparam int DESC_OFF_SEM_WAIT_ADDR = 'h010;
  localparam int DESC_OFF_SEM_WAIT_VALUE = 'h018;
  localparam int DESC_OFF_SEM_SIGNAL_VALUE = 'h01C;
  localparam int DESC_OFF_SEM_SIGNAL_ADDR = 'h020;
  localparam int DESC_OFF_XFER_INPUT = 'h030;
  localparam int DESC_OFF_XFER_RESIDUAL = 'h060;
  localparam int DESC_OFF_XFER_PARAM = 'h090;
  localparam int DESC_OFF_XFER_STORE = 'h0C0;
  localparam int DESC_OFF_LAYER = 'h100;
  localparam int DESC_OFF_MAPPING = 'h140;
  localparam int DESC_OFF_PLACEMENT = 'h1C0;
  localparam int DESC_OFF_FEEDERS = 'h200;
  localparam int DESC_OFF_ACT_ROUTES = 'h300;
  localparam int DESC_OFF_WEIGHT_ROUTES = 'h340;

  localparam int DESC_XFER_BYTES = 48;
  localparam int DESC_PLACEMENT_BYTES = 4;
  localparam int DESC_FEEDER_BYTES = 32;
  localparam int DESC_ROUTE_BYTES = 4;

  // Descriptor flags word
  typedef struct packed {
    logic [7:0] magic;
    logic [14:0] reserved;
    logic weights;
    logic compute;
    logic store;
    logic load_param;
    logic load_residual;
    logic load_input;
    logic record;
    logic sem_signal;
    logic sem_wait;
  } hn_desc_flags_t;

  // Tile transfer, 48 bytes: address, region, 4-D shape, padding
  typedef struct packed {
    logic [95:0] reserved;
    logic [7:0]  pad_after2;
    logic [7:0]  pad_before2;
    logic [7:0]  pad_after1;
    logic [7:0]  pad_before1;
    logic [31:0] stride3;
    logic [31:0] stride2;
    logic [31:0] stride1;
    logic [15:0] count3;
    logic [15:0] count2;
    logic [15:0] count1;
    logic [15:0] run_bytes;
    hn_region_t  region;
    logic [63:0] address;
  } hn_xfer_t;

  typedef enum logic [7:0] {
    LAYER_CONV = 8'd0,
    LAYER_DEPTHWISE = 8'd1
  } hn_layer_kind_e;

  typedef enum logic [7:0] {
    ACT_NONE  = 8'd0,
    ACT_RELU  = 8'd1,
    ACT_RELU6 = 8'd2
  } hn_act_mode_e;

  typedef enum logic [7:0] {
    POOL_NONE = 8'd0,
    POOL_MAX  = 8'd1,
    POOL_AVG  = 8'd2
  } hn_pool_mode_e;

  // Layer section, 64 bytes
  typedef struct packed {
    logic [159:0] reserved;
    hn_region_t spill_region;
    hn_region_t param_region;
    hn_region_t residual_region;
    hn_region_t output_region;
    hn_region_t input_region;
    logic [7:0] reserved_1b;
    logic [7:0] residual_enable;
    hn_pool_mode_e pool_mode;
    logic [7:0] act_max;
    hn_act_mode_e act_mode;
    logic [7:0] int4;
    logic [7:0] pad_left;
    logic [7:0] pad_top;
    logic [7:0] stride;
    logic [7:0] filter_cols;
    logic [7:0] filter_rows;
    hn_layer_kind_e kind;
    logic [15:0] out_width;
    logic [15:0] out_height;
    logic [15:0] out_channels;
    logic [15:0] in_channels;
    logic [15:0] in_width;
    logic [15:0] in_height;
  } hn_layer_t;

  // Identifier formula, 8 bytes:
  // id = ((lrow >> row_shift) & row_mask) * row_mult + ((lcol >> col_shift) & col_mask) * col_mult + offset
  typedef struct packed {
    logic [15:0] offset;
    logic [7:0]  col_mult;
    logic [7:0]  col_mask;
    logic [7:0]  col_shift;
    logic [7:0]  row_mult;
    logic [7:0]  row_mask;
    logic [7:0]  row_shift;
  } hn_formula_t;

  // Mapping section, 128 bytes
  typedef struct packed {
    logic [207:0] reserved;
    logic [15:0]  fmap_out_row_step;
    hn_formula_t  act_port;
    logic [15:0]  spill_words;
    logic [15:0]  out_col_pass_step;
    logic [15:0]  out_row_pass_step;
    logic [15:0]  out_ch_pass_step;
    logic [7:0]   w_col_match_shift;
    logic [7:0]   w_row_match_shift;
    logic [7:0]   act_col_match_shift;
    logic [7:0]   act_row_match_shift;
    hn_formula_t  out_col;
    hn_formula_t  out_row;
    hn_formula_t  out_ch;
    hn_formula_t  w_col;
    hn_formula_t  w_row;
    hn_formula_t  act_half;
    hn_formula_t  act_col;
    hn_formula_t  act_row;
    logic [15:0]  channel_passes;
    logic [7:0]   pe_col_enable;
    logic [7:0]   pe_row_enable;
    logic [15:0]  cluster_enable;
    logic [7:0]   chain_end_rows;
    logic [7:0]   chain_start_rows;
    logic [15:0]  passes;
    logic [15:0]  outputs_per_pass;
    logic [7:0]   fmaps;
    logic [7:0]   group_log2;
    logic [7:0]   channels_per_flit;
    logic [7:0]   filters;
  } hn_mapping_t;

  typedef enum logic [7:0] {
    PSUM_DEST_POST  = 8'd0,
    PSUM_DEST_CHAIN = 8'd1,
    PSUM_DEST_SPILL = 8'd2,
    PSUM_DEST_NONE  = 8'd3
  } hn_psum_dest_e;

  // Cluster placement, 4 bytes
  typedef struct packed {
    logic [5:0] reserved;
    logic reload_in;
    logic chain_in;
    hn_psum_dest_e dest;
    logic [7:0] lcol;
    logic [7:0] lrow;
  } hn_placement_t;

  // Activation feeder program, 32 bytes
  typedef struct packed {
    logic [7:0] tag_col_select;
    logic [7:0] tag_row_select;
    logic [7:0] tag_col_base;
    logic [7:0] tag_row_base;
    logic [15:0] x_pass_step;
    logic [15:0] y_pass_step;
    logic [15:0] y_start;
    logic [15:0] x_start;
    logic [15:0] stride3;
    logic [15:0] stride2;
    logic [15:0] stride1;
    logic [15:0] stride0;
    logic [15:0] count3;
    logic [15:0] count2;
    logic [15:0] count1;
    logic [15:0] count0;
    logic [7:0] reserved;
    logic [4:0] reserved_flags;
    logic col_all;
    logic row_all;
    logic enable;
    logic [15:0] base;
  } hn_feeder_prog_t;

  // Router output selections
  typedef enum logic [2:0] {
    ROUTE_NONE = 3'd0,
    ROUTE_FROM_WEST = 3'd1,
    ROUTE_FROM_EAST = 3'd2,
    ROUTE_FROM_NORTH = 3'd3,
    ROUTE_FROM_SOUTH = 3'd4
  } hn_route_sel_e;

  localparam int ROUTER_IN_WEST = 0;
  localparam int ROUTER_IN_EAST = 1;
  localparam int ROUTER_IN_NORTH = 2;
  localparam int ROUTER_IN_SOUTH = 3;
  localparam int ROUTER_INPUTS = 4;

  localparam int ROUTER_OUT_NORTH = 0;
  localparam int ROUTER_OUT_SOUTH = 1;
  localparam int ROUTER_OUT_EAST = 2;
  localparam int ROUTER_OUT_WEST = 3;
  localparam int ROUTER_OUT_LOCAL0 = 4;
  localparam int ROUTER_OUT_LOCAL1 = 5;
  localparam int ROUTER_OUTPUTS = 6;

  // Route table entry, 4 bytes
  typedef struct packed {
    logic [13:0]   reserved;
    hn_route_sel_e local1;
    hn_route_sel_e local0;
    hn_route_sel_e west;
    hn_route_sel_e east;
    hn_route_sel_e south;
    hn_route_sel_e north;
  } hn_route_t;

  // ---------------------------------------------------------------------------
  // Network flits
  // ---------------------------------------------------------------------------

  localparam int TAG_ID_W = 8;

  typedef struct packed {
    logic layer_parity;
    logic pass_parity;
    logic last;
    logic row_all;
    logic col_all;
    logic [TAG_ID_W-1:0] row;
    logic [TAG_ID_W-1:0] col;
  } hn_tag_t;

  typedef struct packed {
    hn_tag_t tag;
    logic [WORD_W-1:0] data;
  } hn_flit_t;

  // Weight packet header word
  typedef struct packed {
    logic [27:0] reserved;
    logic last_packet;
    logic pass_parity;
    logic col_all;
    logic row_all;
    logic [TAG_ID_W-1:0] col;
    logic [TAG_ID_W-1:0] row;
    logic [15:0] words;
  } hn_weight_header_t;

  // Psums
  localparam int OUT_CH_W = 12;
  localparam int OUT_ROW_W = 10;
  localparam int OUT_COL_W = 16;

  // Two 24-bit psums on a PE column link
  typedef struct packed {
    logic layer_parity;
    logic end_marker;
    logic [1:0] lane_valid;
    logic [1:0][PE_PSUM_W-1:0] value;
  } hn_pe_psum_t;

  // Two 32-bit psums leaving a cluster, with their output coordinates
  typedef struct packed {
    logic layer_parity;
    logic end_marker;
    logic [1:0] lane_valid;
    logic [OUT_ROW_W-1:0] row;
    logic [OUT_COL_W-1:0] col;
    logic [OUT_CH_W-1:0] channel;
    logic [1:0][PSUM_W-1:0] value;
  } hn_psum_pair_t;

  // ---------------------------------------------------------------------------
  // Unit configurations, written into each unit's shadow
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic layer_parity;
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_placement_t placement;
  } hn_cluster_cfg_t;

  typedef struct packed {
    logic layer_parity;
    logic [MAX_CLUSTERS-1:0][$bits(hn_route_t)-1:0] routes;
  } hn_mesh_cfg_t;

  typedef struct packed {
    logic layer_parity;
    logic [15:0] in_height;
    logic [15:0] in_width;
    hn_region_t input_region;
    logic [MAX_FEEDERS-1:0][$bits(hn_feeder_prog_t)-1:0] programs;
  } hn_feeder_cfg_t;

  typedef struct packed {
    logic layer_parity;
    logic discard;
    logic [31:0] stream_bytes;
  } hn_wpath_cfg_t;

  typedef struct packed {
    logic layer_parity;
    hn_layer_t layer;
    logic [MAX_CLUSTERS-1:0] cluster_to_post;
  } hn_post_cfg_t;

  // Spill writers and reload readers, one pair per cluster row
  typedef struct packed {
    logic layer_parity;
    hn_region_t spill_region;
    logic [15:0] spill_words;
    logic [15:0] channel_passes;
    logic [15:0] passes;
    logic [MAX_CLUSTERS-1:0] spill_enable;
    logic [MAX_CLUSTERS-1:0] reload_enable;
    logic [MAX_CLUSTERS-1:0][$clog2(MAX_CLUSTERS)-1:0] reload_source;
  } hn_psum_cfg_t;

  // ---------------------------------------------------------------------------
  // DMA commands
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    DMA_READ_DESC = 3'd0,
    DMA_READ_TILE = 3'd1,
    DMA_READ_WEIGHTS = 3'd2,
    DMA_READ_SEM = 3'd3
  } hn_dma_read_kind_e;

  typedef enum logic [2:0] {
    DMA_WRITE_TILE = 3'd0,
    DMA_WRITE_RECORD = 3'd1,
    DMA_WRITE_SEM = 3'd2
  } hn_dma_write_kind_e;

  typedef struct packed {
    logic [JOB_SEQ_W-1:0]  job;
    logic [DESC_SEQ_W-1:0] desc;
  } hn_seq_t;

  typedef struct packed {
    hn_dma_read_kind_e kind;
    hn_seq_t seq;
    hn_xfer_t xfer;
    logic [31:0] bytes;
  } hn_dma_read_cmd_t;

  typedef struct packed {
    hn_dma_write_kind_e kind;
    hn_seq_t seq;
    hn_xfer_t xfer;
    logic [255:0] payload;
    logic [5:0] payload_bytes;
  } hn_dma_write_cmd_t;

  // A store burst that read an uncorrectable word reports it in ecc_error, which takes precedence
  // over its write response
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] address;
    logic error;
    axi_resp_e resp;
    logic ecc_error;
    hn_gb_location_t ecc_location;
    hn_seq_t seq;
  } hn_dma_rsp_t;

  typedef struct packed {
    hn_seq_t seq;
    logic [DESC_BEAT_W-1:0] beat;
    logic [AXI_DATA_W-1:0] data;
  } hn_desc_beat_t;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  localparam int RECORD_BYTES = 32;

  typedef enum logic [7:0] {
    RECORD_COMPLETION = 8'd1,
    RECORD_FAULT = 8'd2
  } hn_record_type_e;

  typedef enum logic [7:0] {
    FAULT_NONE = 8'd0,
    FAULT_READ_SLVERR = 8'd1,
    FAULT_READ_DECERR = 8'd2,
    FAULT_WRITE_SLVERR = 8'd3,
    FAULT_WRITE_DECERR = 8'd4,
    FAULT_ILLEGAL_DESC = 8'd5,
    FAULT_ABORT = 8'd6,
    FAULT_GB_ECC = 8'd7
  } hn_fault_code_e;

  // Detail word of a FAULT_GB_ECC record
  localparam int FAULT_GB_ROW_LSB = 0;
  localparam int FAULT_GB_BANK_LSB = 16;

  // Illegal descriptor field identifiers
  typedef enum logic [15:0] {
    FIELD_MAGIC = 16'd1,
    FIELD_WEIGHT_STREAM = 16'd2,
    FIELD_SEMAPHORE = 16'd3,
    FIELD_XFER_INPUT = 16'd4,
    FIELD_XFER_RESIDUAL = 16'd5,
    FIELD_XFER_PARAM = 16'd6,
    FIELD_XFER_STORE = 16'd7,
    FIELD_LAYER_SHAPE = 16'd8,
    FIELD_REGION = 16'd9,
    FIELD_SCRATCHPAD = 16'd10,
    // Reserved: no legal scratchpad exceeds a 24-bit psum run, so it is never reported
    FIELD_RUN_LIMIT = 16'd11,
    FIELD_ROUTE = 16'd12,
    FIELD_CHANNEL_BLOCK = 16'd13,
    FIELD_OUTPUT_GROUP = 16'd14,
    FIELD_POOL_WINDOW = 16'd15,
    FIELD_FEEDER = 16'd16,
    FIELD_UNSUPPORTED = 16'd17,
    FIELD_GATHER = 16'd18,
    FIELD_LOOK_AHEAD = 16'd19
  } hn_fault_field_e;

  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] descriptors;
    logic [63:0] timestamp;
    logic [31:0] detail_hi;
    logic [31:0] detail;
    logic [15:0] reserved_ring;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [JOB_SEQ_W-1:0] job;
    hn_fault_code_e code;
    hn_record_type_e kind;
  } hn_record_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets on the AXI4-Lite port)
  // ---------------------------------------------------------------------------

  localparam logic [31:0] HN_ID_VALUE = 32'h484E_5055;
  localparam logic [31:0] HN_VERSION_VALUE = 32'h0001_0001;

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DOORBELL = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR_CLEAR = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_BASE_LO = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_BASE_HI = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_SIZE = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_HEAD = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_TAIL = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTER_CTRL = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_CYCLES_LO = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_CYCLES_HI = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_MAC_ACTIVE_LO = 12'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_MAC_ACTIVE_HI = 12'h09C;
  localparam logic [AXIL_ADDR_W-1:0] REG_STALL_LO = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_STALL_HI = 12'h0A4;
  localparam logic [AXIL_ADDR_W-1:0] REG_GB_ACCESS_LO = 12'h0A8;
  localparam logic [AXIL_ADDR_W-1:0] REG_GB_ACCESS_HI = 12'h0AC;
  localparam logic [AXIL_ADDR_W-1:0] REG_POWER_STATUS = 12'h0C0;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_CTRL = 12'h0D0;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_CAPTURE = 12'h0D4;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_COUNT = 12'h0D8;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_CLEAR = 12'h0DC;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_INJECT = 12'h0E0;

  // CTRL fields
  localparam int CTRL_ENABLE_BIT = 0;

  // STATUS fields
  localparam int STATUS_IDLE_BIT = 0;
  localparam int STATUS_OVERFLOW_BIT = 1;
  localparam int STATUS_RECORD_ERROR_BIT = 2;
  localparam int STATUS_GB_CLEAR_BIT = 3;
  localparam int STATUS_JOBS_LSB = 8;
  localparam int STATUS_JOBS_W = 3;

  // IRQ causes, in IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_COMPLETION_BIT = 0;
  localparam int IRQ_FAULT_BIT = 1;
  localparam int IRQ_OVERFLOW_BIT = 2;
  localparam int IRQ_RECORD_ERROR_BIT = 3;
  localparam int IRQ_ECC_CORRECTED_BIT = 4;
  localparam int IRQ_ECC_UNCORRECTABLE_BIT = 5;
  localparam int IRQ_CAUSES = 6;

  // ERROR_CLEAR fields
  localparam int ERROR_CLEAR_OVERFLOW_BIT = 0;
  localparam int ERROR_CLEAR_RECORD_BIT = 1;

  // ECC register fields
  localparam int ECC_CTRL_ENABLE_BIT = 0;
  localparam int ECC_CAPTURE_VALID_BIT = 0;
  localparam int ECC_CAPTURE_UNCORRECTABLE_BIT = 1;
  localparam int ECC_CAPTURE_BANK_LSB = 4;
  localparam int ECC_CAPTURE_ROW_LSB = 8;
  localparam int ECC_CAPTURE_SYNDROME_LSB = 24;
  localparam int ECC_CLEAR_CAPTURE_BIT = 0;
  localparam int ECC_CLEAR_COUNT_BIT = 1;
  localparam int ECC_INJECT_ARM_BIT = 0;
  localparam int ECC_INJECT_BANK_LSB = 4;
  localparam int ECC_INJECT_BIT0_LSB = 8;
  localparam int ECC_INJECT_SECOND_BIT = 15;
  localparam int ECC_INJECT_BIT1_LSB = 16;

  // COUNTER_CTRL fields
  localparam int COUNTER_CLEAR_BIT = 0;
  localparam int COUNTER_FREEZE_BIT = 1;

  // ---------------------------------------------------------------------------
  // Command processor to registers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] ring_base;
    logic [RING_INDEX_W-1:0] ring_size;
    logic [AXI_ADDR_W-1:0] cq_base;
    logic [RING_INDEX_W-1:0] cq_size;
    logic [RING_INDEX_W-1:0] cq_head;
    logic enable;
  } hn_ring_cfg_t;

  typedef struct packed {
    logic idle;
    logic overflow_error;
    logic record_error;
    logic [STATUS_JOBS_W-1:0] jobs_queued;
    logic [RING_INDEX_W-1:0] ring_head;
    logic [RING_INDEX_W-1:0] ring_tail;
    logic [RING_INDEX_W-1:0] cq_tail;
  } hn_cmd_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Map word index to bank and row inside a region
  /* verilator lint_off UNUSEDSIGNAL */
  // Row count and reserved bits play no part in locating a word
  function automatic hn_gb_location_t region_locate(hn_region_t region,
                                                    logic [GB_INDEX_W-1:0] index);
    hn_gb_location_t location;
    logic [GB_BANK_W-1:0] low;
    logic [GB_BANK_W-1:0] high;
    logic [GB_BANK_W-1:0] lane;
    low  = '0;
    high = '0;
    case (region.bank_log2)
      2'd0: begin
        low  = '0;
        high = '0;
      end
      2'd1: begin
        low  = {2'b00, index[0]};
        high = {2'b00, index[1]};
      end
      2'd2: begin
        low  = {1'b0, index[1:0]};
        high = {1'b0, index[3:2]};
      end
      default: begin
        low  = index[2:0];
        high = index[5:3];
      end
    endcase
    lane = low ^ high;
    location.bank = region.first_bank | lane;
    location.row = region.base_row + GB_ROW_W'(index >> region.bank_log2);
    return location;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the size fields count words
  function automatic logic [GB_INDEX_W:0] region_words(hn_region_t region);
    return (GB_INDEX_W + 1)'(region.row_count) << region.bank_log2;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Evaluate an identifier formula for a logical PE position
  function automatic logic [15:0] formula_eval(hn_formula_t formula, logic [7:0] lrow,
                                               logic [7:0] lcol);
    logic [7:0] row_term;
    logic [7:0] col_term;
    row_term = (lrow >> formula.row_shift[2:0]) & formula.row_mask;
    col_term = (lcol >> formula.col_shift[2:0]) & formula.col_mask;
    return 16'(row_term * formula.row_mult) + 16'(col_term * formula.col_mult) + formula.offset;
  endfunction

endpackage
