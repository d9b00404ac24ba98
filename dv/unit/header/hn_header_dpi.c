/* Register header values for the header test */

#include <stddef.h>
#include <string.h>

#include "hn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int hn_header_value(const char *name, long long *value);
int hn_header_field(const char *name, int *lsb, int *width);

#ifdef __cplusplus
}
#endif

typedef struct {
    const char *name;
    long long value;
} hn_value_entry;

typedef struct {
    const char *name;
    int lsb;
    int width;
} hn_field_entry;

#define MAX_ENTRIES 512

static hn_value_entry value_table[MAX_ENTRIES];
static hn_field_entry field_table[MAX_ENTRIES];
static int value_count;
static int field_count;
static int tables_built;

/* Count trailing zero bits of a mask */
static int low_bit(unsigned long long mask)
{
    int bit = 0;
    if (mask == 0) {
        return -1;
    }
    while ((mask & 1ull) == 0) {
        mask >>= 1;
        bit++;
    }
    return bit;
}

/* Count set bits of a mask */
static int bit_count(unsigned long long mask)
{
    int count = 0;
    while (mask != 0) {
        count += (int)(mask & 1ull);
        mask >>= 1;
    }
    return count;
}

static void add_value(const char *name, long long value)
{
    if (value_count < MAX_ENTRIES) {
        value_table[value_count].name = name;
        value_table[value_count].value = value;
        value_count++;
    }
}

static void add_field(const char *name, int lsb, int width)
{
    if (field_count < MAX_ENTRIES) {
        field_table[field_count].name = name;
        field_table[field_count].lsb = lsb;
        field_table[field_count].width = width;
        field_count++;
    }
}

/* Field given by a mask inside a word at a byte offset */
static void add_mask(const char *name, size_t byte_offset, unsigned long long mask)
{
    add_field(name, (int)byte_offset * 8 + low_bit(mask), bit_count(mask));
}

#define VALUE(symbol) add_value(#symbol, (long long)(symbol))
#define MEMBER(prefix, type, member) \
    add_field(prefix "." #member, (int)offsetof(type, member) * 8, (int)sizeof(((type *)0)->member) * 8)
#define SIZE(prefix, type) add_value(prefix ".bytes", (long long)sizeof(type))

static void build_values(void)
{
    /* Identification and registers */
    VALUE(HN_ID_VALUE);
    VALUE(HN_VERSION_VALUE);
    VALUE(HN_REG_ID);
    VALUE(HN_REG_VERSION);
    VALUE(HN_REG_CTRL);
    VALUE(HN_REG_STATUS);
    VALUE(HN_REG_IRQ_STATUS);
    VALUE(HN_REG_IRQ_ENABLE);
    VALUE(HN_REG_DOORBELL);
    VALUE(HN_REG_ERROR_CLEAR);
    VALUE(HN_REG_RING_BASE_LO);
    VALUE(HN_REG_RING_BASE_HI);
    VALUE(HN_REG_RING_SIZE);
    VALUE(HN_REG_RING_HEAD);
    VALUE(HN_REG_RING_TAIL);
    VALUE(HN_REG_CQ_BASE_LO);
    VALUE(HN_REG_CQ_BASE_HI);
    VALUE(HN_REG_CQ_SIZE);
    VALUE(HN_REG_CQ_HEAD);
    VALUE(HN_REG_CQ_TAIL);
    VALUE(HN_REG_ABORT);
    VALUE(HN_REG_COUNTER_CTRL);
    VALUE(HN_REG_CYCLES_LO);
    VALUE(HN_REG_CYCLES_HI);
    VALUE(HN_REG_MAC_ACTIVE_LO);
    VALUE(HN_REG_MAC_ACTIVE_HI);
    VALUE(HN_REG_STALL_LO);
    VALUE(HN_REG_STALL_HI);
    VALUE(HN_REG_GB_ACCESS_LO);
    VALUE(HN_REG_GB_ACCESS_HI);
    VALUE(HN_REG_POWER_STATUS);
    VALUE(HN_REG_ECC_CTRL);
    VALUE(HN_REG_ECC_CAPTURE);
    VALUE(HN_REG_ECC_COUNT);
    VALUE(HN_REG_ECC_CLEAR);
    VALUE(HN_REG_ECC_INJECT);

    /* Register fields */
    VALUE(HN_CTRL_ENABLE);
    VALUE(HN_STATUS_IDLE);
    VALUE(HN_STATUS_OVERFLOW);
    VALUE(HN_STATUS_RECORD_ERROR);
    VALUE(HN_STATUS_GB_CLEAR);
    VALUE(HN_STATUS_JOBS_MASK);
    VALUE(HN_IRQ_COMPLETION);
    VALUE(HN_IRQ_FAULT);
    VALUE(HN_IRQ_OVERFLOW);
    VALUE(HN_IRQ_RECORD_ERROR);
    VALUE(HN_IRQ_ECC_CORRECTED);
    VALUE(HN_IRQ_ECC_UNCORRECTABLE);
    VALUE(HN_IRQ_CAUSES);
    VALUE(HN_IRQ_ALL);
    VALUE(HN_RING_INDEX_MASK);
    VALUE(HN_ERROR_CLEAR_OVERFLOW);
    VALUE(HN_ERROR_CLEAR_RECORD);
    VALUE(HN_BASE_HI_MASK);
    VALUE(HN_RING_SIZE_MAX);
    VALUE(HN_COUNTER_CLEAR);
    VALUE(HN_COUNTER_FREEZE);
    VALUE(HN_POWER_CLUSTERS_MASK);
    VALUE(HN_POWER_BANKS_MASK);
    VALUE(HN_ECC_CTRL_ENABLE);
    VALUE(HN_ECC_CAPTURE_VALID);
    VALUE(HN_ECC_CAPTURE_UNCORRECTABLE);
    VALUE(HN_ECC_COUNT_MASK);
    VALUE(HN_ECC_CLEAR_CAPTURE);
    VALUE(HN_ECC_CLEAR_COUNT);
    VALUE(HN_ECC_INJECT_ARM);
    VALUE(HN_ECC_INJECT_SECOND);
    VALUE(HN_GB_CODE_BITS);
    add_value("hn_ecc_inject", (long long)hn_ecc_inject(5u, 70u, 1u, 3u));

    /* Geometry and limits */
    VALUE(HN_MESH_DIM_MAX);
    VALUE(HN_CLUSTERS_MAX);
    VALUE(HN_FEEDERS_MAX);
    VALUE(HN_PE_DIM);
    VALUE(HN_WORD_BYTES);
    VALUE(HN_CHANNELS_PER_WORD);
    VALUE(HN_GB_BANKS);
    VALUE(HN_GB_ROWS);
    VALUE(HN_WRING_BYTES);
    VALUE(HN_JOB_QUEUE_DEPTH);
    VALUE(HN_SEM_POLL_INTERVAL);
    VALUE(HN_PE_ACT_BYTES);
    VALUE(HN_PE_WEIGHT_BYTES);
    VALUE(HN_PE_WEIGHT_HALF_BYTES);
    VALUE(HN_PE_PSUM_ENTRIES);
    VALUE(HN_RUN_LIMIT_INT8);
    VALUE(HN_RUN_LIMIT_INT4);
    VALUE(HN_ADDR_BITS);

    /* Descriptor offsets and sizes */
    VALUE(HN_DESC_BYTES);
    VALUE(HN_DESC_MAGIC);
    VALUE(HN_DESC_OFF_WEIGHT_ADDR);
    VALUE(HN_DESC_OFF_WEIGHT_BYTES);
    VALUE(HN_DESC_OFF_FLAGS);
    VALUE(HN_DESC_OFF_SEM_WAIT_ADDR);
    VALUE(HN_DESC_OFF_SEM_WAIT_VALUE);
    VALUE(HN_DESC_OFF_SEM_SIGNAL_VALUE);
    VALUE(HN_DESC_OFF_SEM_SIGNAL_ADDR);
    VALUE(HN_DESC_OFF_XFER_INPUT);
    VALUE(HN_DESC_OFF_XFER_RESIDUAL);
    VALUE(HN_DESC_OFF_XFER_PARAM);
    VALUE(HN_DESC_OFF_XFER_STORE);
    VALUE(HN_DESC_OFF_LAYER);
    VALUE(HN_DESC_OFF_MAPPING);
    VALUE(HN_DESC_OFF_PLACEMENT);
    VALUE(HN_DESC_OFF_FEEDERS);
    VALUE(HN_DESC_OFF_ACT_ROUTES);
    VALUE(HN_DESC_OFF_WEIGHT_ROUTES);
    VALUE(HN_DESC_XFER_BYTES);
    VALUE(HN_DESC_LAYER_BYTES);
    VALUE(HN_DESC_MAPPING_BYTES);
    VALUE(HN_DESC_PLACEMENT_BYTES);
    VALUE(HN_DESC_FEEDER_BYTES);
    VALUE(HN_DESC_ROUTE_BYTES);
    VALUE(HN_RECORD_BYTES);

    /* Descriptor layout seen through the C struct */
    add_value("desc.weight_addr", (long long)offsetof(hn_desc_t, weight_addr));
    add_value("desc.weight_bytes", (long long)offsetof(hn_desc_t, weight_bytes));
    add_value("desc.flags", (long long)offsetof(hn_desc_t, flags));
    add_value("desc.sem_wait_addr", (long long)offsetof(hn_desc_t, sem_wait_addr));
    add_value("desc.sem_wait_value", (long long)offsetof(hn_desc_t, sem_wait_value));
    add_value("desc.sem_signal_value", (long long)offsetof(hn_desc_t, sem_signal_value));
    add_value("desc.sem_signal_addr", (long long)offsetof(hn_desc_t, sem_signal_addr));
    add_value("desc.xfer_input", (long long)offsetof(hn_desc_t, xfer_input));
    add_value("desc.xfer_residual", (long long)offsetof(hn_desc_t, xfer_residual));
    add_value("desc.xfer_param", (long long)offsetof(hn_desc_t, xfer_param));
    add_value("desc.xfer_store", (long long)offsetof(hn_desc_t, xfer_store));
    add_value("desc.layer", (long long)offsetof(hn_desc_t, layer));
    add_value("desc.mapping", (long long)offsetof(hn_desc_t, mapping));
    add_value("desc.placement", (long long)offsetof(hn_desc_t, placement));
    add_value("desc.feeders", (long long)offsetof(hn_desc_t, feeders));
    add_value("desc.act_routes", (long long)offsetof(hn_desc_t, act_routes));
    add_value("desc.weight_routes", (long long)offsetof(hn_desc_t, weight_routes));
    add_value("desc.placement_stride", (long long)sizeof(((hn_desc_t *)0)->placement[0]));
    add_value("desc.feeder_stride", (long long)sizeof(((hn_desc_t *)0)->feeders[0]));
    add_value("desc.route_stride", (long long)sizeof(((hn_desc_t *)0)->act_routes[0]));
    add_value("desc.placement_entries", (long long)(sizeof(((hn_desc_t *)0)->placement) /
                                                    sizeof(((hn_desc_t *)0)->placement[0])));
    add_value("desc.feeder_entries", (long long)(sizeof(((hn_desc_t *)0)->feeders) /
                                                 sizeof(((hn_desc_t *)0)->feeders[0])));
    add_value("desc.route_entries", (long long)(sizeof(((hn_desc_t *)0)->act_routes) /
                                                sizeof(((hn_desc_t *)0)->act_routes[0])));
    SIZE("desc", hn_desc_t);
    SIZE("xfer", hn_xfer_t);
    SIZE("layer", hn_layer_t);
    SIZE("formula", hn_formula_t);
    SIZE("mapping", hn_mapping_t);
    SIZE("placement", hn_placement_t);
    SIZE("feeder", hn_feeder_prog_t);
    SIZE("record", hn_record_t);

    /* Enumerations */
    VALUE(HN_LAYER_CONV);
    VALUE(HN_LAYER_DEPTHWISE);
    VALUE(HN_ACT_NONE);
    VALUE(HN_ACT_RELU);
    VALUE(HN_ACT_RELU6);
    VALUE(HN_POOL_NONE);
    VALUE(HN_POOL_MAX);
    VALUE(HN_POOL_AVG);
    VALUE(HN_PSUM_DEST_POST);
    VALUE(HN_PSUM_DEST_CHAIN);
    VALUE(HN_PSUM_DEST_SPILL);
    VALUE(HN_PSUM_DEST_NONE);
    VALUE(HN_ROUTE_NONE);
    VALUE(HN_ROUTE_FROM_WEST);
    VALUE(HN_ROUTE_FROM_EAST);
    VALUE(HN_ROUTE_FROM_NORTH);
    VALUE(HN_ROUTE_FROM_SOUTH);
    VALUE(HN_RECORD_COMPLETION);
    VALUE(HN_RECORD_FAULT);
    VALUE(HN_FAULT_NONE);
    VALUE(HN_FAULT_READ_SLVERR);
    VALUE(HN_FAULT_READ_DECERR);
    VALUE(HN_FAULT_WRITE_SLVERR);
    VALUE(HN_FAULT_WRITE_DECERR);
    VALUE(HN_FAULT_ILLEGAL_DESC);
    VALUE(HN_FAULT_ABORT);
    VALUE(HN_FAULT_GB_ECC);
    VALUE(HN_FIELD_MAGIC);
    VALUE(HN_FIELD_WEIGHT_STREAM);
    VALUE(HN_FIELD_SEMAPHORE);
    VALUE(HN_FIELD_XFER_INPUT);
    VALUE(HN_FIELD_XFER_RESIDUAL);
    VALUE(HN_FIELD_XFER_PARAM);
    VALUE(HN_FIELD_XFER_STORE);
    VALUE(HN_FIELD_LAYER_SHAPE);
    VALUE(HN_FIELD_REGION);
    VALUE(HN_FIELD_SCRATCHPAD);
    VALUE(HN_FIELD_RUN_LIMIT);
    VALUE(HN_FIELD_ROUTE);
    VALUE(HN_FIELD_CHANNEL_BLOCK);
    VALUE(HN_FIELD_OUTPUT_GROUP);
    VALUE(HN_FIELD_POOL_WINDOW);
    VALUE(HN_FIELD_FEEDER);
    VALUE(HN_FIELD_UNSUPPORTED);
    VALUE(HN_FIELD_GATHER);
    VALUE(HN_FIELD_LOOK_AHEAD);
}

static void build_fields(void)
{
    /* Register fields */
    add_mask("status.idle", 0, HN_STATUS_IDLE);
    add_mask("status.jobs", 0, HN_STATUS_JOBS_MASK);
    add_mask("power.clusters", 0, HN_POWER_CLUSTERS_MASK);
    add_mask("power.banks", 0, HN_POWER_BANKS_MASK);
    add_mask("status.gb_clear", 0, HN_STATUS_GB_CLEAR);
    add_mask("ecc_capture.bank", 0, HN_ECC_CAPTURE_BANK_MASK);
    add_mask("ecc_capture.row", 0, HN_ECC_CAPTURE_ROW_MASK);
    add_mask("ecc_capture.syndrome", 0, HN_ECC_CAPTURE_SYNDROME_MASK);
    add_mask("ecc_count", 0, HN_ECC_COUNT_MASK);
    add_mask("ecc_inject.bank", 0, HN_ECC_INJECT_BANK_MASK);
    add_mask("ecc_inject.bit0", 0, HN_ECC_INJECT_BIT0_MASK);
    add_mask("ecc_inject.bit1", 0, HN_ECC_INJECT_BIT1_MASK);
    add_mask("fault_gb.row", 0, HN_FAULT_GB_ROW_MASK);
    add_mask("fault_gb.bank", 0, HN_FAULT_GB_BANK_MASK);

    /* Descriptor flags */
    add_mask("flags.sem_wait", 0, HN_DESC_FLAG_SEM_WAIT);
    add_mask("flags.sem_signal", 0, HN_DESC_FLAG_SEM_SIGNAL);
    add_mask("flags.record", 0, HN_DESC_FLAG_RECORD);
    add_mask("flags.load_input", 0, HN_DESC_FLAG_LOAD_INPUT);
    add_mask("flags.load_residual", 0, HN_DESC_FLAG_LOAD_RESIDUAL);
    add_mask("flags.load_param", 0, HN_DESC_FLAG_LOAD_PARAM);
    add_mask("flags.store", 0, HN_DESC_FLAG_STORE);
    add_mask("flags.compute", 0, HN_DESC_FLAG_COMPUTE);
    add_mask("flags.weights", 0, HN_DESC_FLAG_WEIGHTS);
    add_mask("flags.magic", 0, HN_DESC_FLAG_MAGIC_MASK);

    /* Region word */
    add_mask("region.first_bank", 0, HN_REGION_FIRST_BANK_MASK);
    add_mask("region.bank_log2", 0, HN_REGION_BANK_LOG2_MASK);
    add_mask("region.base_row", 0, HN_REGION_BASE_ROW_MASK);
    add_mask("region.row_count", 0, HN_REGION_ROW_COUNT_MASK);

    /* Tile transfer */
    MEMBER("xfer", hn_xfer_t, address);
    MEMBER("xfer", hn_xfer_t, region);
    MEMBER("xfer", hn_xfer_t, run_bytes);
    MEMBER("xfer", hn_xfer_t, count1);
    MEMBER("xfer", hn_xfer_t, count2);
    MEMBER("xfer", hn_xfer_t, count3);
    MEMBER("xfer", hn_xfer_t, stride1);
    MEMBER("xfer", hn_xfer_t, stride2);
    MEMBER("xfer", hn_xfer_t, stride3);
    MEMBER("xfer", hn_xfer_t, pad_before1);
    MEMBER("xfer", hn_xfer_t, pad_after1);
    MEMBER("xfer", hn_xfer_t, pad_before2);
    MEMBER("xfer", hn_xfer_t, pad_after2);
    MEMBER("xfer", hn_xfer_t, reserved);

    /* Layer */
    MEMBER("layer", hn_layer_t, in_height);
    MEMBER("layer", hn_layer_t, in_width);
    MEMBER("layer", hn_layer_t, in_channels);
    MEMBER("layer", hn_layer_t, out_channels);
    MEMBER("layer", hn_layer_t, out_height);
    MEMBER("layer", hn_layer_t, out_width);
    MEMBER("layer", hn_layer_t, kind);
    MEMBER("layer", hn_layer_t, filter_rows);
    MEMBER("layer", hn_layer_t, filter_cols);
    MEMBER("layer", hn_layer_t, stride);
    MEMBER("layer", hn_layer_t, pad_top);
    MEMBER("layer", hn_layer_t, pad_left);
    MEMBER("layer", hn_layer_t, int4);
    MEMBER("layer", hn_layer_t, act_mode);
    MEMBER("layer", hn_layer_t, act_max);
    MEMBER("layer", hn_layer_t, pool_mode);
    MEMBER("layer", hn_layer_t, residual_enable);
    MEMBER("layer", hn_layer_t, reserved0);
    MEMBER("layer", hn_layer_t, input_region);
    MEMBER("layer", hn_layer_t, output_region);
    MEMBER("layer", hn_layer_t, residual_region);
    MEMBER("layer", hn_layer_t, param_region);
    MEMBER("layer", hn_layer_t, spill_region);
    MEMBER("layer", hn_layer_t, reserved1);

    /* Identifier formula */
    MEMBER("formula", hn_formula_t, row_shift);
    MEMBER("formula", hn_formula_t, row_mask);
    MEMBER("formula", hn_formula_t, row_mult);
    MEMBER("formula", hn_formula_t, col_shift);
    MEMBER("formula", hn_formula_t, col_mask);
    MEMBER("formula", hn_formula_t, col_mult);
    MEMBER("formula", hn_formula_t, offset);

    /* Mapping */
    MEMBER("mapping", hn_mapping_t, filters);
    MEMBER("mapping", hn_mapping_t, channels_per_flit);
    MEMBER("mapping", hn_mapping_t, group_log2);
    MEMBER("mapping", hn_mapping_t, fmaps);
    MEMBER("mapping", hn_mapping_t, outputs_per_pass);
    MEMBER("mapping", hn_mapping_t, passes);
    MEMBER("mapping", hn_mapping_t, chain_start_rows);
    MEMBER("mapping", hn_mapping_t, chain_end_rows);
    MEMBER("mapping", hn_mapping_t, cluster_enable);
    MEMBER("mapping", hn_mapping_t, pe_row_enable);
    MEMBER("mapping", hn_mapping_t, pe_col_enable);
    MEMBER("mapping", hn_mapping_t, channel_passes);
    MEMBER("mapping", hn_mapping_t, act_row);
    MEMBER("mapping", hn_mapping_t, act_col);
    MEMBER("mapping", hn_mapping_t, act_half);
    MEMBER("mapping", hn_mapping_t, w_row);
    MEMBER("mapping", hn_mapping_t, w_col);
    MEMBER("mapping", hn_mapping_t, out_ch);
    MEMBER("mapping", hn_mapping_t, out_row);
    MEMBER("mapping", hn_mapping_t, out_col);
    MEMBER("mapping", hn_mapping_t, act_row_match_shift);
    MEMBER("mapping", hn_mapping_t, act_col_match_shift);
    MEMBER("mapping", hn_mapping_t, w_row_match_shift);
    MEMBER("mapping", hn_mapping_t, w_col_match_shift);
    MEMBER("mapping", hn_mapping_t, out_ch_pass_step);
    MEMBER("mapping", hn_mapping_t, out_row_pass_step);
    MEMBER("mapping", hn_mapping_t, out_col_pass_step);
    MEMBER("mapping", hn_mapping_t, spill_words);
    MEMBER("mapping", hn_mapping_t, act_port);
    MEMBER("mapping", hn_mapping_t, fmap_out_row_step);
    MEMBER("mapping", hn_mapping_t, reserved0);

    /* Placement */
    MEMBER("placement", hn_placement_t, lrow);
    MEMBER("placement", hn_placement_t, lcol);
    MEMBER("placement", hn_placement_t, dest);
    add_mask("placement.chain_in", offsetof(hn_placement_t, flags), HN_PLACEMENT_CHAIN_IN);
    add_mask("placement.reload_in", offsetof(hn_placement_t, flags), HN_PLACEMENT_RELOAD_IN);

    /* Feeder program */
    MEMBER("feeder", hn_feeder_prog_t, base);
    add_mask("feeder.enable", offsetof(hn_feeder_prog_t, flags), HN_FEEDER_ENABLE);
    add_mask("feeder.row_all", offsetof(hn_feeder_prog_t, flags), HN_FEEDER_ROW_ALL);
    add_mask("feeder.col_all", offsetof(hn_feeder_prog_t, flags), HN_FEEDER_COL_ALL);
    MEMBER("feeder", hn_feeder_prog_t, reserved);
    MEMBER("feeder", hn_feeder_prog_t, count0);
    MEMBER("feeder", hn_feeder_prog_t, count1);
    MEMBER("feeder", hn_feeder_prog_t, count2);
    MEMBER("feeder", hn_feeder_prog_t, count3);
    MEMBER("feeder", hn_feeder_prog_t, stride0);
    MEMBER("feeder", hn_feeder_prog_t, stride1);
    MEMBER("feeder", hn_feeder_prog_t, stride2);
    MEMBER("feeder", hn_feeder_prog_t, stride3);
    MEMBER("feeder", hn_feeder_prog_t, x_start);
    MEMBER("feeder", hn_feeder_prog_t, y_start);
    MEMBER("feeder", hn_feeder_prog_t, y_pass_step);
    MEMBER("feeder", hn_feeder_prog_t, x_pass_step);
    MEMBER("feeder", hn_feeder_prog_t, tag_row_base);
    MEMBER("feeder", hn_feeder_prog_t, tag_col_base);
    MEMBER("feeder", hn_feeder_prog_t, tag_row_select);
    MEMBER("feeder", hn_feeder_prog_t, tag_col_select);

    /* Route entry */
    add_mask("route.north", 0, (unsigned long long)HN_ROUTE_SEL_MASK << HN_ROUTE_NORTH_SHIFT);
    add_mask("route.south", 0, (unsigned long long)HN_ROUTE_SEL_MASK << HN_ROUTE_SOUTH_SHIFT);
    add_mask("route.east", 0, (unsigned long long)HN_ROUTE_SEL_MASK << HN_ROUTE_EAST_SHIFT);
    add_mask("route.west", 0, (unsigned long long)HN_ROUTE_SEL_MASK << HN_ROUTE_WEST_SHIFT);
    add_mask("route.local0", 0, (unsigned long long)HN_ROUTE_SEL_MASK << HN_ROUTE_LOCAL0_SHIFT);
    add_mask("route.local1", 0, (unsigned long long)HN_ROUTE_SEL_MASK << HN_ROUTE_LOCAL1_SHIFT);

    /* Weight packet header */
    add_mask("whdr.words", 0, HN_WHDR_WORDS_MASK);
    add_mask("whdr.row", 0, HN_WHDR_ROW_MASK);
    add_mask("whdr.col", 0, HN_WHDR_COL_MASK);
    add_mask("whdr.row_all", 0, HN_WHDR_ROW_ALL);
    add_mask("whdr.col_all", 0, HN_WHDR_COL_ALL);
    add_mask("whdr.pass_parity", 0, HN_WHDR_PASS_PARITY);
    add_mask("whdr.last_packet", 0, HN_WHDR_LAST_PACKET);

    /* Record */
    MEMBER("record", hn_record_t, kind);
    MEMBER("record", hn_record_t, code);
    MEMBER("record", hn_record_t, job);
    MEMBER("record", hn_record_t, ring_index);
    MEMBER("record", hn_record_t, reserved0);
    MEMBER("record", hn_record_t, detail);
    MEMBER("record", hn_record_t, detail_hi);
    MEMBER("record", hn_record_t, timestamp);
    MEMBER("record", hn_record_t, descriptors);
    MEMBER("record", hn_record_t, reserved1);
}

static void build_tables(void)
{
    if (!tables_built) {
        build_values();
        build_fields();
        tables_built = 1;
    }
}

/* Look up a constant by name; returns 1 when the header defines it */
int hn_header_value(const char *name, long long *value)
{
    int index;
    build_tables();
    for (index = 0; index < value_count; index++) {
        if (strcmp(value_table[index].name, name) == 0) {
            *value = value_table[index].value;
            return 1;
        }
    }
    *value = 0;
    return 0;
}

/* Look up a field's bit position and width; returns 1 when known */
int hn_header_field(const char *name, int *lsb, int *width)
{
    int index;
    build_tables();
    for (index = 0; index < field_count; index++) {
        if (strcmp(field_table[index].name, name) == 0) {
            *lsb = field_table[index].lsb;
            *width = field_table[index].width;
            return 1;
        }
    }
    *lsb = -1;
    *width = 0;
    return 0;
}
