/* Hutton-NPU software interface */

#ifndef HN_REGS_H
#define HN_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Identification */
#define HN_ID_VALUE 0x484E5055u
#define HN_VERSION_VALUE 0x00010001u

/* Register offsets on the AXI4-Lite port */
#define HN_REG_ID 0x000u
#define HN_REG_VERSION 0x004u
#define HN_REG_CTRL 0x008u
#define HN_REG_STATUS 0x00Cu
#define HN_REG_IRQ_STATUS 0x010u
#define HN_REG_IRQ_ENABLE 0x014u
#define HN_REG_DOORBELL 0x018u
#define HN_REG_ERROR_CLEAR 0x01Cu
#define HN_REG_RING_BASE_LO 0x020u
#define HN_REG_RING_BASE_HI 0x024u
#define HN_REG_RING_SIZE 0x028u
#define HN_REG_RING_HEAD 0x02Cu
#define HN_REG_RING_TAIL 0x030u
#define HN_REG_CQ_BASE_LO 0x040u
#define HN_REG_CQ_BASE_HI 0x044u
#define HN_REG_CQ_SIZE 0x048u
#define HN_REG_CQ_HEAD 0x04Cu
#define HN_REG_CQ_TAIL 0x050u
#define HN_REG_ABORT 0x060u
#define HN_REG_COUNTER_CTRL 0x080u
#define HN_REG_CYCLES_LO 0x090u
#define HN_REG_CYCLES_HI 0x094u
#define HN_REG_MAC_ACTIVE_LO 0x098u
#define HN_REG_MAC_ACTIVE_HI 0x09Cu
#define HN_REG_STALL_LO 0x0A0u
#define HN_REG_STALL_HI 0x0A4u
#define HN_REG_GB_ACCESS_LO 0x0A8u
#define HN_REG_GB_ACCESS_HI 0x0ACu
#define HN_REG_POWER_STATUS 0x0C0u
#define HN_REG_ECC_CTRL 0x0D0u
#define HN_REG_ECC_CAPTURE 0x0D4u
#define HN_REG_ECC_COUNT 0x0D8u
#define HN_REG_ECC_CLEAR 0x0DCu
#define HN_REG_ECC_INJECT 0x0E0u

/* CTRL */
#define HN_CTRL_ENABLE_SHIFT 0
#define HN_CTRL_ENABLE (1u << HN_CTRL_ENABLE_SHIFT)

/* STATUS */
#define HN_STATUS_IDLE_SHIFT 0
#define HN_STATUS_IDLE (1u << HN_STATUS_IDLE_SHIFT)
#define HN_STATUS_OVERFLOW_SHIFT 1
#define HN_STATUS_OVERFLOW (1u << HN_STATUS_OVERFLOW_SHIFT)
#define HN_STATUS_RECORD_ERROR_SHIFT 2
#define HN_STATUS_RECORD_ERROR (1u << HN_STATUS_RECORD_ERROR_SHIFT)
#define HN_STATUS_GB_CLEAR_SHIFT 3
#define HN_STATUS_GB_CLEAR (1u << HN_STATUS_GB_CLEAR_SHIFT)
#define HN_STATUS_JOBS_SHIFT 8
#define HN_STATUS_JOBS_MASK (0x7u << HN_STATUS_JOBS_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define HN_IRQ_COMPLETION_SHIFT 0
#define HN_IRQ_COMPLETION (1u << HN_IRQ_COMPLETION_SHIFT)
#define HN_IRQ_FAULT_SHIFT 1
#define HN_IRQ_FAULT (1u << HN_IRQ_FAULT_SHIFT)
#define HN_IRQ_OVERFLOW_SHIFT 2
#define HN_IRQ_OVERFLOW (1u << HN_IRQ_OVERFLOW_SHIFT)
#define HN_IRQ_RECORD_ERROR_SHIFT 3
#define HN_IRQ_RECORD_ERROR (1u << HN_IRQ_RECORD_ERROR_SHIFT)
#define HN_IRQ_ECC_CORRECTED_SHIFT 4
#define HN_IRQ_ECC_CORRECTED (1u << HN_IRQ_ECC_CORRECTED_SHIFT)
#define HN_IRQ_ECC_UNCORRECTABLE_SHIFT 5
#define HN_IRQ_ECC_UNCORRECTABLE (1u << HN_IRQ_ECC_UNCORRECTABLE_SHIFT)
#define HN_IRQ_CAUSES 6
#define HN_IRQ_ALL ((1u << HN_IRQ_CAUSES) - 1u)

/* DOORBELL, RING_HEAD, RING_TAIL, CQ_HEAD, CQ_TAIL */
#define HN_RING_INDEX_MASK 0xFFFFu

/* ERROR_CLEAR */
#define HN_ERROR_CLEAR_OVERFLOW_SHIFT 0
#define HN_ERROR_CLEAR_OVERFLOW (1u << HN_ERROR_CLEAR_OVERFLOW_SHIFT)
#define HN_ERROR_CLEAR_RECORD_SHIFT 1
#define HN_ERROR_CLEAR_RECORD (1u << HN_ERROR_CLEAR_RECORD_SHIFT)

/* RING_BASE_HI and CQ_BASE_HI hold address bits 39:32 */
#define HN_BASE_HI_MASK 0xFFu
#define HN_RING_BASE_ALIGN 1024u
#define HN_CQ_BASE_ALIGN 32u
#define HN_RING_SIZE_MAX 32768u

/* ABORT */
#define HN_ABORT_REQUEST 1u

/* COUNTER_CTRL */
#define HN_COUNTER_CLEAR_SHIFT 0
#define HN_COUNTER_CLEAR (1u << HN_COUNTER_CLEAR_SHIFT)
#define HN_COUNTER_FREEZE_SHIFT 1
#define HN_COUNTER_FREEZE (1u << HN_COUNTER_FREEZE_SHIFT)

/* POWER_STATUS */
#define HN_POWER_CLUSTERS_SHIFT 0
#define HN_POWER_CLUSTERS_MASK (0xFFFFu << HN_POWER_CLUSTERS_SHIFT)
#define HN_POWER_BANKS_SHIFT 16
#define HN_POWER_BANKS_MASK (0xFFu << HN_POWER_BANKS_SHIFT)

/* ECC_CTRL */
#define HN_ECC_CTRL_ENABLE_SHIFT 0
#define HN_ECC_CTRL_ENABLE (1u << HN_ECC_CTRL_ENABLE_SHIFT)

/* ECC_CAPTURE */
#define HN_ECC_CAPTURE_VALID_SHIFT 0
#define HN_ECC_CAPTURE_VALID (1u << HN_ECC_CAPTURE_VALID_SHIFT)
#define HN_ECC_CAPTURE_UNCORRECTABLE_SHIFT 1
#define HN_ECC_CAPTURE_UNCORRECTABLE (1u << HN_ECC_CAPTURE_UNCORRECTABLE_SHIFT)
#define HN_ECC_CAPTURE_BANK_SHIFT 4
#define HN_ECC_CAPTURE_BANK_MASK (0x7u << HN_ECC_CAPTURE_BANK_SHIFT)
#define HN_ECC_CAPTURE_ROW_SHIFT 8
#define HN_ECC_CAPTURE_ROW_MASK (0x7FFu << HN_ECC_CAPTURE_ROW_SHIFT)
#define HN_ECC_CAPTURE_SYNDROME_SHIFT 24
#define HN_ECC_CAPTURE_SYNDROME_MASK (0xFFu << HN_ECC_CAPTURE_SYNDROME_SHIFT)

/* ECC_COUNT saturates at its mask */
#define HN_ECC_COUNT_MASK 0xFFFFu

/* ECC_CLEAR */
#define HN_ECC_CLEAR_CAPTURE_SHIFT 0
#define HN_ECC_CLEAR_CAPTURE (1u << HN_ECC_CLEAR_CAPTURE_SHIFT)
#define HN_ECC_CLEAR_COUNT_SHIFT 1
#define HN_ECC_CLEAR_COUNT (1u << HN_ECC_CLEAR_COUNT_SHIFT)

/* ECC_INJECT: stored bit positions 0 to 71, data in 63:0 and check bits in 71:64 */
#define HN_ECC_INJECT_ARM_SHIFT 0
#define HN_ECC_INJECT_ARM (1u << HN_ECC_INJECT_ARM_SHIFT)
#define HN_ECC_INJECT_BANK_SHIFT 4
#define HN_ECC_INJECT_BANK_MASK (0x7u << HN_ECC_INJECT_BANK_SHIFT)
#define HN_ECC_INJECT_BIT0_SHIFT 8
#define HN_ECC_INJECT_BIT0_MASK (0x7Fu << HN_ECC_INJECT_BIT0_SHIFT)
#define HN_ECC_INJECT_SECOND_SHIFT 15
#define HN_ECC_INJECT_SECOND (1u << HN_ECC_INJECT_SECOND_SHIFT)
#define HN_ECC_INJECT_BIT1_SHIFT 16
#define HN_ECC_INJECT_BIT1_MASK (0x7Fu << HN_ECC_INJECT_BIT1_SHIFT)
#define HN_GB_CODE_BITS 72

/* Build an armed ECC_INJECT word; second flips bit1 as well */
static inline uint32_t hn_ecc_inject(uint32_t bank, uint32_t bit0, uint32_t second, uint32_t bit1)
{
    return HN_ECC_INJECT_ARM |
           ((bank << HN_ECC_INJECT_BANK_SHIFT) & HN_ECC_INJECT_BANK_MASK) |
           ((bit0 << HN_ECC_INJECT_BIT0_SHIFT) & HN_ECC_INJECT_BIT0_MASK) |
           (second ? HN_ECC_INJECT_SECOND : 0u) |
           ((bit1 << HN_ECC_INJECT_BIT1_SHIFT) & HN_ECC_INJECT_BIT1_MASK);
}

/* Geometry and limits */
#define HN_MESH_DIM_MAX 4
#define HN_CLUSTERS_MAX 16
#define HN_FEEDERS_MAX 8
#define HN_PE_DIM 4
#define HN_WORD_BYTES 8
#define HN_CHANNELS_PER_WORD 8
#define HN_GB_BANKS 8
#define HN_GB_ROWS 2048
#define HN_WRING_BYTES 8192
#define HN_JOB_QUEUE_DEPTH 4
#define HN_SEM_POLL_INTERVAL 64
#define HN_PE_ACT_BYTES 16
#define HN_PE_WEIGHT_BYTES 96
#define HN_PE_WEIGHT_HALF_BYTES 48
#define HN_PE_PSUM_ENTRIES 16
#define HN_RUN_LIMIT_INT8 511
#define HN_RUN_LIMIT_INT4 8191
#define HN_ADDR_BITS 40

/* Descriptor */
#define HN_DESC_BYTES 1024u
#define HN_DESC_MAGIC 0xA5u

#define HN_DESC_OFF_WEIGHT_ADDR 0x000u
#define HN_DESC_OFF_WEIGHT_BYTES 0x008u
#define HN_DESC_OFF_FLAGS 0x00Cu
#define HN_DESC_OFF_SEM_WAIT_ADDR 0x010u
#define HN_DESC_OFF_SEM_WAIT_VALUE 0x018u
#define HN_DESC_OFF_SEM_SIGNAL_VALUE 0x01Cu
#define HN_DESC_OFF_SEM_SIGNAL_ADDR 0x020u
#define HN_DESC_OFF_XFER_INPUT 0x030u
#define HN_DESC_OFF_XFER_RESIDUAL 0x060u
#define HN_DESC_OFF_XFER_PARAM 0x090u
#define HN_DESC_OFF_XFER_STORE 0x0C0u
#define HN_DESC_OFF_LAYER 0x100u
#define HN_DESC_OFF_MAPPING 0x140u
#define HN_DESC_OFF_PLACEMENT 0x1C0u
#define HN_DESC_OFF_FEEDERS 0x200u
#define HN_DESC_OFF_ACT_ROUTES 0x300u
#define HN_DESC_OFF_WEIGHT_ROUTES 0x340u

#define HN_DESC_XFER_BYTES 48u
#define HN_DESC_LAYER_BYTES 64u
#define HN_DESC_MAPPING_BYTES 128u
#define HN_DESC_PLACEMENT_BYTES 4u
#define HN_DESC_FEEDER_BYTES 32u
#define HN_DESC_ROUTE_BYTES 4u

/* Descriptor flags word */
#define HN_DESC_FLAG_SEM_WAIT (1u << 0)
#define HN_DESC_FLAG_SEM_SIGNAL (1u << 1)
#define HN_DESC_FLAG_RECORD (1u << 2)
#define HN_DESC_FLAG_LOAD_INPUT (1u << 3)
#define HN_DESC_FLAG_LOAD_RESIDUAL (1u << 4)
#define HN_DESC_FLAG_LOAD_PARAM (1u << 5)
#define HN_DESC_FLAG_STORE (1u << 6)
#define HN_DESC_FLAG_COMPUTE (1u << 7)
#define HN_DESC_FLAG_WEIGHTS (1u << 8)
#define HN_DESC_FLAG_MAGIC_SHIFT 24
#define HN_DESC_FLAG_MAGIC_MASK (0xFFu << HN_DESC_FLAG_MAGIC_SHIFT)
#define HN_DESC_FLAG_MAGIC (HN_DESC_MAGIC << HN_DESC_FLAG_MAGIC_SHIFT)

/* Buffer region word */
#define HN_REGION_FIRST_BANK_SHIFT 0
#define HN_REGION_FIRST_BANK_MASK (0x7u << HN_REGION_FIRST_BANK_SHIFT)
#define HN_REGION_BANK_LOG2_SHIFT 3
#define HN_REGION_BANK_LOG2_MASK (0x3u << HN_REGION_BANK_LOG2_SHIFT)
#define HN_REGION_BASE_ROW_SHIFT 5
#define HN_REGION_BASE_ROW_MASK (0x7FFu << HN_REGION_BASE_ROW_SHIFT)
#define HN_REGION_ROW_COUNT_SHIFT 16
#define HN_REGION_ROW_COUNT_MASK (0xFFFu << HN_REGION_ROW_COUNT_SHIFT)

/* Build a region word */
static inline uint32_t hn_region(uint32_t first_bank, uint32_t bank_log2, uint32_t base_row,
                                 uint32_t row_count)
{
    return ((first_bank << HN_REGION_FIRST_BANK_SHIFT) & HN_REGION_FIRST_BANK_MASK) |
           ((bank_log2 << HN_REGION_BANK_LOG2_SHIFT) & HN_REGION_BANK_LOG2_MASK) |
           ((base_row << HN_REGION_BASE_ROW_SHIFT) & HN_REGION_BASE_ROW_MASK) |
           ((row_count << HN_REGION_ROW_COUNT_SHIFT) & HN_REGION_ROW_COUNT_MASK);
}

/* Layer kinds, activation and pooling modes */
enum hn_layer_kind {
    HN_LAYER_CONV = 0,
    HN_LAYER_DEPTHWISE = 1
};

enum hn_act_mode {
    HN_ACT_NONE = 0,
    HN_ACT_RELU = 1,
    HN_ACT_RELU6 = 2
};

enum hn_pool_mode {
    HN_POOL_NONE = 0,
    HN_POOL_MAX = 1,
    HN_POOL_AVG = 2
};

/* Psum destinations in a placement */
enum hn_psum_dest {
    HN_PSUM_DEST_POST = 0,
    HN_PSUM_DEST_CHAIN = 1,
    HN_PSUM_DEST_SPILL = 2,
    HN_PSUM_DEST_NONE = 3
};

#define HN_PLACEMENT_CHAIN_IN (1u << 0)
#define HN_PLACEMENT_RELOAD_IN (1u << 1)

/* Feeder program flags byte */
#define HN_FEEDER_ENABLE (1u << 0)
#define HN_FEEDER_ROW_ALL (1u << 1)
#define HN_FEEDER_COL_ALL (1u << 2)
#define HN_FEEDER_WEST(row) (row)
#define HN_FEEDER_EAST(row) (HN_MESH_DIM_MAX + (row))

/* Route table entry: one selection per router output */
enum hn_route_sel {
    HN_ROUTE_NONE = 0,
    HN_ROUTE_FROM_WEST = 1,
    HN_ROUTE_FROM_EAST = 2,
    HN_ROUTE_FROM_NORTH = 3,
    HN_ROUTE_FROM_SOUTH = 4
};

#define HN_ROUTE_SEL_MASK 0x7u
#define HN_ROUTE_NORTH_SHIFT 0
#define HN_ROUTE_SOUTH_SHIFT 3
#define HN_ROUTE_EAST_SHIFT 6
#define HN_ROUTE_WEST_SHIFT 9
#define HN_ROUTE_LOCAL0_SHIFT 12
#define HN_ROUTE_LOCAL1_SHIFT 15
#define HN_ROUTE(north, south, east, west, local0, local1)   \
    (((uint32_t)(north) << HN_ROUTE_NORTH_SHIFT) |            \
     ((uint32_t)(south) << HN_ROUTE_SOUTH_SHIFT) |            \
     ((uint32_t)(east) << HN_ROUTE_EAST_SHIFT) |              \
     ((uint32_t)(west) << HN_ROUTE_WEST_SHIFT) |              \
     ((uint32_t)(local0) << HN_ROUTE_LOCAL0_SHIFT) |          \
     ((uint32_t)(local1) << HN_ROUTE_LOCAL1_SHIFT))

/* Cluster, router and route indices use the 4x4 layout in every build */
#define HN_CLUSTER_INDEX(row, col) ((row) * HN_MESH_DIM_MAX + (col))

/* Weight packet header word */
#define HN_WHDR_WORDS_SHIFT 0
#define HN_WHDR_WORDS_MASK (0xFFFFull << HN_WHDR_WORDS_SHIFT)
#define HN_WHDR_ROW_SHIFT 16
#define HN_WHDR_ROW_MASK (0xFFull << HN_WHDR_ROW_SHIFT)
#define HN_WHDR_COL_SHIFT 24
#define HN_WHDR_COL_MASK (0xFFull << HN_WHDR_COL_SHIFT)
#define HN_WHDR_ROW_ALL (1ull << 32)
#define HN_WHDR_COL_ALL (1ull << 33)
#define HN_WHDR_PASS_PARITY (1ull << 34)
#define HN_WHDR_LAST_PACKET (1ull << 35)

/* Parameter region: 16 words per group of 8 output channels */
#define HN_PARAM_GROUP_WORDS 16
#define HN_PARAM_SHIFT_WORD 8
#define HN_PARAM_SCALE_SHIFT 32
#define HN_PARAM_SHIFT_MAX 63

/* Records */
#define HN_RECORD_BYTES 32u

enum hn_record_type {
    HN_RECORD_COMPLETION = 1,
    HN_RECORD_FAULT = 2
};

enum hn_fault_code {
    HN_FAULT_NONE = 0,
    HN_FAULT_READ_SLVERR = 1,
    HN_FAULT_READ_DECERR = 2,
    HN_FAULT_WRITE_SLVERR = 3,
    HN_FAULT_WRITE_DECERR = 4,
    HN_FAULT_ILLEGAL_DESC = 5,
    HN_FAULT_ABORT = 6,
    HN_FAULT_GB_ECC = 7
};

/* Detail word of an HN_FAULT_GB_ECC record: the uncorrectable word's row and bank */
#define HN_FAULT_GB_ROW_SHIFT 0
#define HN_FAULT_GB_ROW_MASK (0x7FFu << HN_FAULT_GB_ROW_SHIFT)
#define HN_FAULT_GB_BANK_SHIFT 16
#define HN_FAULT_GB_BANK_MASK (0x7u << HN_FAULT_GB_BANK_SHIFT)

/* Illegal descriptor field identifiers, in the record's detail word */
enum hn_fault_field {
    HN_FIELD_MAGIC = 1,
    HN_FIELD_WEIGHT_STREAM = 2,
    HN_FIELD_SEMAPHORE = 3,
    HN_FIELD_XFER_INPUT = 4,
    HN_FIELD_XFER_RESIDUAL = 5,
    HN_FIELD_XFER_PARAM = 6,
    HN_FIELD_XFER_STORE = 7,
    HN_FIELD_LAYER_SHAPE = 8,
    HN_FIELD_REGION = 9,
    HN_FIELD_SCRATCHPAD = 10,
    HN_FIELD_RUN_LIMIT = 11, /* reserved, never reported */
    HN_FIELD_ROUTE = 12,
    HN_FIELD_CHANNEL_BLOCK = 13,
    HN_FIELD_OUTPUT_GROUP = 14,
    HN_FIELD_POOL_WINDOW = 15,
    HN_FIELD_FEEDER = 16,
    HN_FIELD_UNSUPPORTED = 17,
    HN_FIELD_GATHER = 18,
    HN_FIELD_LOOK_AHEAD = 19
};

/* Tile transfer, 48 bytes */
typedef struct {
    uint64_t address;
    uint32_t region;
    uint16_t run_bytes;
    uint16_t count1;
    uint16_t count2;
    uint16_t count3;
    uint32_t stride1;
    uint32_t stride2;
    uint32_t stride3;
    uint8_t pad_before1;
    uint8_t pad_after1;
    uint8_t pad_before2;
    uint8_t pad_after2;
    uint8_t reserved[12];
} hn_xfer_t;

/* Layer section, 64 bytes */
typedef struct {
    uint16_t in_height;
    uint16_t in_width;
    uint16_t in_channels;
    uint16_t out_channels;
    uint16_t out_height;
    uint16_t out_width;
    uint8_t kind;
    uint8_t filter_rows;
    uint8_t filter_cols;
    uint8_t stride;
    uint8_t pad_top;
    uint8_t pad_left;
    uint8_t int4;
    uint8_t act_mode;
    uint8_t act_max;
    uint8_t pool_mode;
    uint8_t residual_enable;
    uint8_t reserved0;
    uint32_t input_region;
    uint32_t output_region;
    uint32_t residual_region;
    uint32_t param_region;
    uint32_t spill_region;
    uint8_t reserved1[20];
} hn_layer_t;

/* Identifier formula, 8 bytes */
typedef struct {
    uint8_t row_shift;
    uint8_t row_mask;
    uint8_t row_mult;
    uint8_t col_shift;
    uint8_t col_mask;
    uint8_t col_mult;
    uint16_t offset;
} hn_formula_t;

/* Mapping section, 128 bytes */
typedef struct {
    uint8_t filters;
    uint8_t channels_per_flit;
    uint8_t group_log2;
    uint8_t fmaps;
    uint16_t outputs_per_pass;
    uint16_t passes;
    uint8_t chain_start_rows;
    uint8_t chain_end_rows;
    uint16_t cluster_enable;
    uint8_t pe_row_enable;
    uint8_t pe_col_enable;
    uint16_t channel_passes;
    hn_formula_t act_row;
    hn_formula_t act_col;
    hn_formula_t act_half;
    hn_formula_t w_row;
    hn_formula_t w_col;
    hn_formula_t out_ch;
    hn_formula_t out_row;
    hn_formula_t out_col;
    uint8_t act_row_match_shift;
    uint8_t act_col_match_shift;
    uint8_t w_row_match_shift;
    uint8_t w_col_match_shift;
    uint16_t out_ch_pass_step;
    uint16_t out_row_pass_step;
    uint16_t out_col_pass_step;
    uint16_t spill_words;
    hn_formula_t act_port;
    uint16_t fmap_out_row_step;
    uint8_t reserved0[26];
} hn_mapping_t;

/* Cluster placement, 4 bytes */
typedef struct {
    uint8_t lrow;
    uint8_t lcol;
    uint8_t dest;
    uint8_t flags;
} hn_placement_t;

/* Activation feeder program, 32 bytes */
typedef struct {
    uint16_t base;
    uint8_t flags;
    uint8_t reserved;
    uint16_t count0;
    uint16_t count1;
    uint16_t count2;
    uint16_t count3;
    int16_t stride0;
    int16_t stride1;
    int16_t stride2;
    int16_t stride3;
    int16_t x_start;
    int16_t y_start;
    int16_t y_pass_step;
    int16_t x_pass_step;
    uint8_t tag_row_base;
    uint8_t tag_col_base;
    uint8_t tag_row_select;
    uint8_t tag_col_select;
} hn_feeder_prog_t;

/* Descriptor, 1 KiB */
typedef struct {
    uint64_t weight_addr;
    uint32_t weight_bytes;
    uint32_t flags;
    uint64_t sem_wait_addr;
    uint32_t sem_wait_value;
    uint32_t sem_signal_value;
    uint64_t sem_signal_addr;
    uint8_t reserved0[8];
    hn_xfer_t xfer_input;
    hn_xfer_t xfer_residual;
    hn_xfer_t xfer_param;
    hn_xfer_t xfer_store;
    uint8_t reserved1[16];
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_placement_t placement[HN_CLUSTERS_MAX];
    hn_feeder_prog_t feeders[HN_FEEDERS_MAX];
    uint32_t act_routes[HN_CLUSTERS_MAX];
    uint32_t weight_routes[HN_CLUSTERS_MAX];
    uint8_t reserved2[128];
} hn_desc_t;

/* Completion or fault record, 32 bytes */
typedef struct {
    uint8_t kind;
    uint8_t code;
    uint16_t job;
    uint16_t ring_index;
    uint16_t reserved0;
    uint32_t detail;
    uint32_t detail_hi;
    uint64_t timestamp;
    uint32_t descriptors;
    uint32_t reserved1;
} hn_record_t;

/* Check sizes at compile time */
typedef char hn_check_xfer_size[(sizeof(hn_xfer_t) == HN_DESC_XFER_BYTES) ? 1 : -1];
typedef char hn_check_layer_size[(sizeof(hn_layer_t) == HN_DESC_LAYER_BYTES) ? 1 : -1];
typedef char hn_check_formula_size[(sizeof(hn_formula_t) == 8) ? 1 : -1];
typedef char hn_check_mapping_size[(sizeof(hn_mapping_t) == HN_DESC_MAPPING_BYTES) ? 1 : -1];
typedef char hn_check_placement_size[(sizeof(hn_placement_t) == HN_DESC_PLACEMENT_BYTES) ? 1 : -1];
typedef char hn_check_feeder_size[(sizeof(hn_feeder_prog_t) == HN_DESC_FEEDER_BYTES) ? 1 : -1];
typedef char hn_check_desc_size[(sizeof(hn_desc_t) == HN_DESC_BYTES) ? 1 : -1];
typedef char hn_check_record_size[(sizeof(hn_record_t) == HN_RECORD_BYTES) ? 1 : -1];
typedef char hn_check_desc_layer[(offsetof(hn_desc_t, layer) == HN_DESC_OFF_LAYER) ? 1 : -1];
typedef char hn_check_desc_routes[(offsetof(hn_desc_t, weight_routes) == HN_DESC_OFF_WEIGHT_ROUTES) ? 1 : -1];

#endif /* HN_REGS_H */
