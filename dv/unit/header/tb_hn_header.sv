// Register header consistency test

module tb_hn_header;
  import hn_pkg::*;

  localparam int ProbeWidth = 1024;

  import "DPI-C" function int hn_header_value(
    input  string  name,
    output longint value
  );

  import "DPI-C" function int hn_header_field(
    input string name,
    output int lsb,
    output int width
  );

  int passed;
  int failed;

  // Convert a bit count to bytes
  function automatic longint byte_count(int bits);
    return longint'(bits) / 8;
  endfunction

  // Byte offset after an array of sections
  function automatic longint section_end(int offset, int count, int bits);
    return longint'(offset) + longint'(count) * byte_count(bits);
  endfunction

  // Compare one header constant with its package value
  function automatic void check_value(string name, longint expected);
    longint actual;
    if (hn_header_value(name, actual) == 0) begin
      $display("FAIL %s: not defined by the header", name);
      failed++;
    end else if (actual != expected) begin
      $display("FAIL %s: header 0x%0h, package 0x%0h", name, actual, expected);
      failed++;
    end else begin
      passed++;
    end
  endfunction

  // Compare a header field with the set bits of a probed struct
  function automatic void check_field(string name, int struct_bits, logic [ProbeWidth-1:0] probe);
    int lsb;
    int width;
    int expected_lsb;
    int expected_width;
    expected_lsb   = -1;
    expected_width = 0;
    for (int bit_index = 0; bit_index < struct_bits; bit_index++) begin
      if (probe[bit_index]) begin
        if (expected_lsb < 0) expected_lsb = bit_index;
        expected_width++;
      end
    end
    if (hn_header_field(name, lsb, width) == 0) begin
      $display("FAIL %s: not defined by the header", name);
      failed++;
    end else if (lsb != expected_lsb || width != expected_width) begin
      $display("FAIL %s: header bits %0d+:%0d, package bits %0d+:%0d", name, lsb, width,
               expected_lsb, expected_width);
      failed++;
    end else begin
      passed++;
    end
  endfunction

  // Probe a member by setting it to ones
  `define HN_CHECK_FIELD(NAME, TYPE, FIELD) \
  begin \
    TYPE probe; \
    probe = '0; \
    probe.FIELD = '1; \
    check_field(NAME, $bits(TYPE), ProbeWidth'(probe)); \
  end

  // Probe an enumerated member through a cast
  `define HN_CHECK_ENUM_FIELD(NAME, TYPE, FIELD) \
  begin \
    TYPE probe; \
    probe = '0; \
    probe.FIELD = type(probe.FIELD)'('1); \
    check_field(NAME, $bits(TYPE), ProbeWidth'(probe)); \
  end

  initial begin
    passed = 0;
    failed = 0;

    // Check identification and register offsets
    $display("header: registers");
    check_value("HN_ID_VALUE", longint'(HN_ID_VALUE));
    check_value("HN_VERSION_VALUE", longint'(HN_VERSION_VALUE));
    check_value("HN_REG_ID", longint'(REG_ID));
    check_value("HN_REG_VERSION", longint'(REG_VERSION));
    check_value("HN_REG_CTRL", longint'(REG_CTRL));
    check_value("HN_REG_STATUS", longint'(REG_STATUS));
    check_value("HN_REG_IRQ_STATUS", longint'(REG_IRQ_STATUS));
    check_value("HN_REG_IRQ_ENABLE", longint'(REG_IRQ_ENABLE));
    check_value("HN_REG_DOORBELL", longint'(REG_DOORBELL));
    check_value("HN_REG_ERROR_CLEAR", longint'(REG_ERROR_CLEAR));
    check_value("HN_REG_RING_BASE_LO", longint'(REG_RING_BASE_LO));
    check_value("HN_REG_RING_BASE_HI", longint'(REG_RING_BASE_HI));
    check_value("HN_REG_RING_SIZE", longint'(REG_RING_SIZE));
    check_value("HN_REG_RING_HEAD", longint'(REG_RING_HEAD));
    check_value("HN_REG_RING_TAIL", longint'(REG_RING_TAIL));
    check_value("HN_REG_CQ_BASE_LO", longint'(REG_CQ_BASE_LO));
    check_value("HN_REG_CQ_BASE_HI", longint'(REG_CQ_BASE_HI));
    check_value("HN_REG_CQ_SIZE", longint'(REG_CQ_SIZE));
    check_value("HN_REG_CQ_HEAD", longint'(REG_CQ_HEAD));
    check_value("HN_REG_CQ_TAIL", longint'(REG_CQ_TAIL));
    check_value("HN_REG_ABORT", longint'(REG_ABORT));
    check_value("HN_REG_COUNTER_CTRL", longint'(REG_COUNTER_CTRL));
    check_value("HN_REG_CYCLES_LO", longint'(REG_CYCLES_LO));
    check_value("HN_REG_CYCLES_HI", longint'(REG_CYCLES_HI));
    check_value("HN_REG_MAC_ACTIVE_LO", longint'(REG_MAC_ACTIVE_LO));
    check_value("HN_REG_MAC_ACTIVE_HI", longint'(REG_MAC_ACTIVE_HI));
    check_value("HN_REG_STALL_LO", longint'(REG_STALL_LO));
    check_value("HN_REG_STALL_HI", longint'(REG_STALL_HI));
    check_value("HN_REG_GB_ACCESS_LO", longint'(REG_GB_ACCESS_LO));
    check_value("HN_REG_GB_ACCESS_HI", longint'(REG_GB_ACCESS_HI));
    check_value("HN_REG_POWER_STATUS", longint'(REG_POWER_STATUS));
    check_value("HN_REG_ECC_CTRL", longint'(REG_ECC_CTRL));
    check_value("HN_REG_ECC_CAPTURE", longint'(REG_ECC_CAPTURE));
    check_value("HN_REG_ECC_COUNT", longint'(REG_ECC_COUNT));
    check_value("HN_REG_ECC_CLEAR", longint'(REG_ECC_CLEAR));
    check_value("HN_REG_ECC_INJECT", longint'(REG_ECC_INJECT));

    // Check register fields
    $display("header: register fields");
    check_value("HN_CTRL_ENABLE", longint'(1) << CTRL_ENABLE_BIT);
    check_value("HN_STATUS_IDLE", longint'(1) << STATUS_IDLE_BIT);
    check_value("HN_STATUS_OVERFLOW", longint'(1) << STATUS_OVERFLOW_BIT);
    check_value("HN_STATUS_RECORD_ERROR", longint'(1) << STATUS_RECORD_ERROR_BIT);
    check_value("HN_STATUS_GB_CLEAR", longint'(1) << STATUS_GB_CLEAR_BIT);
    check_value("HN_STATUS_JOBS_MASK", ((longint'(1) << STATUS_JOBS_W) - 1) << STATUS_JOBS_LSB);
    check_value("HN_IRQ_COMPLETION", longint'(1) << IRQ_COMPLETION_BIT);
    check_value("HN_IRQ_FAULT", longint'(1) << IRQ_FAULT_BIT);
    check_value("HN_IRQ_OVERFLOW", longint'(1) << IRQ_OVERFLOW_BIT);
    check_value("HN_IRQ_RECORD_ERROR", longint'(1) << IRQ_RECORD_ERROR_BIT);
    check_value("HN_IRQ_ECC_CORRECTED", longint'(1) << IRQ_ECC_CORRECTED_BIT);
    check_value("HN_IRQ_ECC_UNCORRECTABLE", longint'(1) << IRQ_ECC_UNCORRECTABLE_BIT);
    check_value("HN_IRQ_CAUSES", longint'(IRQ_CAUSES));
    check_value("HN_IRQ_ALL", (longint'(1) << IRQ_CAUSES) - 1);
    check_value("HN_RING_INDEX_MASK", (longint'(1) << RING_INDEX_W) - 1);
    check_value("HN_ERROR_CLEAR_OVERFLOW", longint'(1) << ERROR_CLEAR_OVERFLOW_BIT);
    check_value("HN_ERROR_CLEAR_RECORD", longint'(1) << ERROR_CLEAR_RECORD_BIT);
    check_value("HN_BASE_HI_MASK", (longint'(1) << (AXI_ADDR_W - 32)) - 1);
    check_value("HN_RING_SIZE_MAX", longint'(1) << (RING_INDEX_W - 1));
    check_value("HN_COUNTER_CLEAR", longint'(1) << COUNTER_CLEAR_BIT);
    check_value("HN_COUNTER_FREEZE", longint'(1) << COUNTER_FREEZE_BIT);
    check_value("HN_POWER_CLUSTERS_MASK", (longint'(1) << MAX_CLUSTERS) - 1);
    check_value("HN_POWER_BANKS_MASK", ((longint'(1) << GB_BANKS) - 1) << MAX_CLUSTERS);
    begin
      hn_cmd_status_t probe;
      probe = '0;
      probe.jobs_queued = '1;
      check_field("status.jobs", STATUS_JOBS_LSB + STATUS_JOBS_W,
                  ProbeWidth'(probe.jobs_queued) << STATUS_JOBS_LSB);
    end

    check_field("status.idle", AXIL_DATA_W, ProbeWidth'(1) << STATUS_IDLE_BIT);
    check_field("power.clusters", AXIL_DATA_W, (ProbeWidth'(1) << MAX_CLUSTERS) - 1);
    check_field("power.banks", AXIL_DATA_W, ((ProbeWidth'(1) << GB_BANKS) - 1) << MAX_CLUSTERS);
    check_field("status.gb_clear", AXIL_DATA_W, ProbeWidth'(1) << STATUS_GB_CLEAR_BIT);

    // Check the buffer ECC registers
    $display("header: buffer ECC registers");
    check_value("HN_ECC_CTRL_ENABLE", longint'(1) << ECC_CTRL_ENABLE_BIT);
    check_value("HN_ECC_CAPTURE_VALID", longint'(1) << ECC_CAPTURE_VALID_BIT);
    check_value("HN_ECC_CAPTURE_UNCORRECTABLE", longint'(1) << ECC_CAPTURE_UNCORRECTABLE_BIT);
    check_field("ecc_capture.bank", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_BANK_W) - 1) << ECC_CAPTURE_BANK_LSB);
    check_field("ecc_capture.row", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_ROW_W) - 1) << ECC_CAPTURE_ROW_LSB);
    check_field("ecc_capture.syndrome", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_CHECK_W) - 1) << ECC_CAPTURE_SYNDROME_LSB);
    check_value("HN_ECC_COUNT_MASK", (longint'(1) << GB_ECC_COUNT_W) - 1);
    check_field("ecc_count", AXIL_DATA_W, (ProbeWidth'(1) << GB_ECC_COUNT_W) - 1);
    check_value("HN_ECC_CLEAR_CAPTURE", longint'(1) << ECC_CLEAR_CAPTURE_BIT);
    check_value("HN_ECC_CLEAR_COUNT", longint'(1) << ECC_CLEAR_COUNT_BIT);
    check_value("HN_ECC_INJECT_ARM", longint'(1) << ECC_INJECT_ARM_BIT);
    check_value("HN_ECC_INJECT_SECOND", longint'(1) << ECC_INJECT_SECOND_BIT);
    check_field("ecc_inject.bank", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_BANK_W) - 1) << ECC_INJECT_BANK_LSB);
    check_field("ecc_inject.bit0", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_CODE_BIT_W) - 1) << ECC_INJECT_BIT0_LSB);
    check_field("ecc_inject.bit1", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_CODE_BIT_W) - 1) << ECC_INJECT_BIT1_LSB);
    check_value("HN_GB_CODE_BITS", longint'(GB_CODE_W));
    check_value("hn_ecc_inject",
                (longint'(1) << ECC_INJECT_ARM_BIT) |
                (longint'(5) << ECC_INJECT_BANK_LSB) | (longint'(70) << ECC_INJECT_BIT0_LSB) |
                (longint'(1) << ECC_INJECT_SECOND_BIT) | (longint'(3) << ECC_INJECT_BIT1_LSB));
    check_field("fault_gb.row", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_ROW_W) - 1) << FAULT_GB_ROW_LSB);
    check_field("fault_gb.bank", AXIL_DATA_W,
                ((ProbeWidth'(1) << GB_BANK_W) - 1) << FAULT_GB_BANK_LSB);

    // Check geometry and limits
    $display("header: geometry and limits");
    check_value("HN_MESH_DIM_MAX", longint'(MAX_MESH_DIM));
    check_value("HN_CLUSTERS_MAX", longint'(MAX_CLUSTERS));
    check_value("HN_FEEDERS_MAX", longint'(MAX_FEEDERS));
    check_value("HN_PE_DIM", longint'(PE_DIM));
    check_value("HN_WORD_BYTES", longint'(WORD_BYTES));
    check_value("HN_CHANNELS_PER_WORD", longint'(CHANNELS_PER_WORD));
    check_value("HN_GB_BANKS", longint'(GB_BANKS));
    check_value("HN_GB_ROWS", longint'(GB_ROWS));
    check_value("HN_WRING_BYTES", longint'(WRING_BYTES));
    check_value("HN_JOB_QUEUE_DEPTH", longint'(JOB_QUEUE_DEPTH));
    check_value("HN_SEM_POLL_INTERVAL", longint'(SEM_POLL_INTERVAL));
    check_value("HN_PE_ACT_BYTES", longint'(PE_ACT_BYTES));
    check_value("HN_PE_WEIGHT_BYTES", longint'(PE_WEIGHT_BYTES));
    check_value("HN_PE_WEIGHT_HALF_BYTES", longint'(PE_WEIGHT_HALF_BYTES));
    check_value("HN_PE_PSUM_ENTRIES", longint'(PE_PSUM_ENTRIES));
    check_value("HN_RUN_LIMIT_INT8", longint'(RUN_LIMIT_INT8));
    check_value("HN_RUN_LIMIT_INT4", longint'(RUN_LIMIT_INT4));
    check_value("HN_ADDR_BITS", longint'(AXI_ADDR_W));

    // Check descriptor offsets and section sizes
    $display("header: descriptor layout");
    check_value("HN_DESC_BYTES", longint'(DESC_BYTES));
    check_value("HN_DESC_MAGIC", longint'(DESC_MAGIC));
    check_value("HN_DESC_OFF_WEIGHT_ADDR", longint'(DESC_OFF_WEIGHT_ADDR));
    check_value("HN_DESC_OFF_WEIGHT_BYTES", longint'(DESC_OFF_WEIGHT_BYTES));
    check_value("HN_DESC_OFF_FLAGS", longint'(DESC_OFF_FLAGS));
    check_value("HN_DESC_OFF_SEM_WAIT_ADDR", longint'(DESC_OFF_SEM_WAIT_ADDR));
    check_value("HN_DESC_OFF_SEM_WAIT_VALUE", longint'(DESC_OFF_SEM_WAIT_VALUE));
    check_value("HN_DESC_OFF_SEM_SIGNAL_VALUE", longint'(DESC_OFF_SEM_SIGNAL_VALUE));
    check_value("HN_DESC_OFF_SEM_SIGNAL_ADDR", longint'(DESC_OFF_SEM_SIGNAL_ADDR));
    check_value("HN_DESC_OFF_XFER_INPUT", longint'(DESC_OFF_XFER_INPUT));
    check_value("HN_DESC_OFF_XFER_RESIDUAL", longint'(DESC_OFF_XFER_RESIDUAL));
    check_value("HN_DESC_OFF_XFER_PARAM", longint'(DESC_OFF_XFER_PARAM));
    check_value("HN_DESC_OFF_XFER_STORE", longint'(DESC_OFF_XFER_STORE));
    check_value("HN_DESC_OFF_LAYER", longint'(DESC_OFF_LAYER));
    check_value("HN_DESC_OFF_MAPPING", longint'(DESC_OFF_MAPPING));
    check_value("HN_DESC_OFF_PLACEMENT", longint'(DESC_OFF_PLACEMENT));
    check_value("HN_DESC_OFF_FEEDERS", longint'(DESC_OFF_FEEDERS));
    check_value("HN_DESC_OFF_ACT_ROUTES", longint'(DESC_OFF_ACT_ROUTES));
    check_value("HN_DESC_OFF_WEIGHT_ROUTES", longint'(DESC_OFF_WEIGHT_ROUTES));
    check_value("HN_DESC_XFER_BYTES", longint'(DESC_XFER_BYTES));
    check_value("HN_DESC_LAYER_BYTES", byte_count($bits(hn_layer_t)));
    check_value("HN_DESC_MAPPING_BYTES", byte_count($bits(hn_mapping_t)));
    check_value("HN_DESC_PLACEMENT_BYTES", longint'(DESC_PLACEMENT_BYTES));
    check_value("HN_DESC_FEEDER_BYTES", longint'(DESC_FEEDER_BYTES));
    check_value("HN_DESC_ROUTE_BYTES", longint'(DESC_ROUTE_BYTES));
    check_value("HN_RECORD_BYTES", longint'(RECORD_BYTES));

    // Check the C descriptor struct against the package offsets
    check_value("desc.weight_addr", longint'(DESC_OFF_WEIGHT_ADDR));
    check_value("desc.weight_bytes", longint'(DESC_OFF_WEIGHT_BYTES));
    check_value("desc.flags", longint'(DESC_OFF_FLAGS));
    check_value("desc.sem_wait_addr", longint'(DESC_OFF_SEM_WAIT_ADDR));
    check_value("desc.sem_wait_value", longint'(DESC_OFF_SEM_WAIT_VALUE));
    check_value("desc.sem_signal_value", longint'(DESC_OFF_SEM_SIGNAL_VALUE));
    check_value("desc.sem_signal_addr", longint'(DESC_OFF_SEM_SIGNAL_ADDR));
    check_value("desc.xfer_input", longint'(DESC_OFF_XFER_INPUT));
    check_value("desc.xfer_residual", longint'(DESC_OFF_XFER_RESIDUAL));
    check_value("desc.xfer_param", longint'(DESC_OFF_XFER_PARAM));
    check_value("desc.xfer_store", longint'(DESC_OFF_XFER_STORE));
    check_value("desc.layer", longint'(DESC_OFF_LAYER));
    check_value("desc.mapping", longint'(DESC_OFF_MAPPING));
    check_value("desc.placement", longint'(DESC_OFF_PLACEMENT));
    check_value("desc.feeders", longint'(DESC_OFF_FEEDERS));
    check_value("desc.act_routes", longint'(DESC_OFF_ACT_ROUTES));
    check_value("desc.weight_routes", longint'(DESC_OFF_WEIGHT_ROUTES));
    check_value("desc.placement_stride", byte_count($bits(hn_placement_t)));
    check_value("desc.feeder_stride", byte_count($bits(hn_feeder_prog_t)));
    check_value("desc.route_stride", byte_count($bits(hn_route_t)));
    check_value("desc.placement_entries", longint'(MAX_CLUSTERS));
    check_value("desc.feeder_entries", longint'(MAX_FEEDERS));
    check_value("desc.route_entries", longint'(MAX_CLUSTERS));
    check_value("desc.bytes", longint'(DESC_BYTES));
    check_value("xfer.bytes", byte_count($bits(hn_xfer_t)));
    check_value("layer.bytes", byte_count($bits(hn_layer_t)));
    check_value("formula.bytes", byte_count($bits(hn_formula_t)));
    check_value("mapping.bytes", byte_count($bits(hn_mapping_t)));
    check_value("placement.bytes", byte_count($bits(hn_placement_t)));
    check_value("feeder.bytes", byte_count($bits(hn_feeder_prog_t)));
    check_value("record.bytes", byte_count($bits(hn_record_t)));

    // Check that each section ends where the next begins
    check_value("HN_DESC_OFF_XFER_STORE", section_end(DESC_OFF_XFER_PARAM, 1, $bits(hn_xfer_t)));
    check_value("HN_DESC_OFF_MAPPING", section_end(DESC_OFF_LAYER, 1, $bits(hn_layer_t)));
    check_value("HN_DESC_OFF_PLACEMENT", section_end(DESC_OFF_MAPPING, 1, $bits(hn_mapping_t)));
    check_value("HN_DESC_OFF_FEEDERS", section_end(
                DESC_OFF_PLACEMENT, MAX_CLUSTERS, $bits(hn_placement_t)));
    check_value("HN_DESC_OFF_ACT_ROUTES", section_end(
                DESC_OFF_FEEDERS, MAX_FEEDERS, $bits(hn_feeder_prog_t)));
    check_value("HN_DESC_OFF_WEIGHT_ROUTES", section_end(
                DESC_OFF_ACT_ROUTES, MAX_CLUSTERS, $bits(hn_route_t)));

    // Check descriptor flags
    $display("header: flags, region, route, weight header");
    `HN_CHECK_FIELD("flags.sem_wait", hn_desc_flags_t, sem_wait)
    `HN_CHECK_FIELD("flags.sem_signal", hn_desc_flags_t, sem_signal)
    `HN_CHECK_FIELD("flags.record", hn_desc_flags_t, record)
    `HN_CHECK_FIELD("flags.load_input", hn_desc_flags_t, load_input)
    `HN_CHECK_FIELD("flags.load_residual", hn_desc_flags_t, load_residual)
    `HN_CHECK_FIELD("flags.load_param", hn_desc_flags_t, load_param)
    `HN_CHECK_FIELD("flags.store", hn_desc_flags_t, store)
    `HN_CHECK_FIELD("flags.compute", hn_desc_flags_t, compute)
    `HN_CHECK_FIELD("flags.weights", hn_desc_flags_t, weights)
    `HN_CHECK_FIELD("flags.magic", hn_desc_flags_t, magic)

    // Check the region word
    `HN_CHECK_FIELD("region.first_bank", hn_region_t, first_bank)
    `HN_CHECK_FIELD("region.bank_log2", hn_region_t, bank_log2)
    `HN_CHECK_FIELD("region.base_row", hn_region_t, base_row)
    `HN_CHECK_FIELD("region.row_count", hn_region_t, row_count)

    // Check the route entry
    `HN_CHECK_ENUM_FIELD("route.north", hn_route_t, north)
    `HN_CHECK_ENUM_FIELD("route.south", hn_route_t, south)
    `HN_CHECK_ENUM_FIELD("route.east", hn_route_t, east)
    `HN_CHECK_ENUM_FIELD("route.west", hn_route_t, west)
    `HN_CHECK_ENUM_FIELD("route.local0", hn_route_t, local0)
    `HN_CHECK_ENUM_FIELD("route.local1", hn_route_t, local1)

    // Check the weight packet header
    `HN_CHECK_FIELD("whdr.words", hn_weight_header_t, words)
    `HN_CHECK_FIELD("whdr.row", hn_weight_header_t, row)
    `HN_CHECK_FIELD("whdr.col", hn_weight_header_t, col)
    `HN_CHECK_FIELD("whdr.row_all", hn_weight_header_t, row_all)
    `HN_CHECK_FIELD("whdr.col_all", hn_weight_header_t, col_all)
    `HN_CHECK_FIELD("whdr.pass_parity", hn_weight_header_t, pass_parity)
    `HN_CHECK_FIELD("whdr.last_packet", hn_weight_header_t, last_packet)

    // Check the tile transfer
    $display("header: descriptor sections");
    `HN_CHECK_FIELD("xfer.address", hn_xfer_t, address)
    `HN_CHECK_FIELD("xfer.region", hn_xfer_t, region)
    `HN_CHECK_FIELD("xfer.run_bytes", hn_xfer_t, run_bytes)
    `HN_CHECK_FIELD("xfer.count1", hn_xfer_t, count1)
    `HN_CHECK_FIELD("xfer.count2", hn_xfer_t, count2)
    `HN_CHECK_FIELD("xfer.count3", hn_xfer_t, count3)
    `HN_CHECK_FIELD("xfer.stride1", hn_xfer_t, stride1)
    `HN_CHECK_FIELD("xfer.stride2", hn_xfer_t, stride2)
    `HN_CHECK_FIELD("xfer.stride3", hn_xfer_t, stride3)
    `HN_CHECK_FIELD("xfer.pad_before1", hn_xfer_t, pad_before1)
    `HN_CHECK_FIELD("xfer.pad_after1", hn_xfer_t, pad_after1)
    `HN_CHECK_FIELD("xfer.pad_before2", hn_xfer_t, pad_before2)
    `HN_CHECK_FIELD("xfer.pad_after2", hn_xfer_t, pad_after2)
    `HN_CHECK_FIELD("xfer.reserved", hn_xfer_t, reserved)

    // Check the layer section
    `HN_CHECK_FIELD("layer.in_height", hn_layer_t, in_height)
    `HN_CHECK_FIELD("layer.in_width", hn_layer_t, in_width)
    `HN_CHECK_FIELD("layer.in_channels", hn_layer_t, in_channels)
    `HN_CHECK_FIELD("layer.out_channels", hn_layer_t, out_channels)
    `HN_CHECK_FIELD("layer.out_height", hn_layer_t, out_height)
    `HN_CHECK_FIELD("layer.out_width", hn_layer_t, out_width)
    `HN_CHECK_ENUM_FIELD("layer.kind", hn_layer_t, kind)
    `HN_CHECK_FIELD("layer.filter_rows", hn_layer_t, filter_rows)
    `HN_CHECK_FIELD("layer.filter_cols", hn_layer_t, filter_cols)
    `HN_CHECK_FIELD("layer.stride", hn_layer_t, stride)
    `HN_CHECK_FIELD("layer.pad_top", hn_layer_t, pad_top)
    `HN_CHECK_FIELD("layer.pad_left", hn_layer_t, pad_left)
    `HN_CHECK_FIELD("layer.int4", hn_layer_t, int4)
    `HN_CHECK_ENUM_FIELD("layer.act_mode", hn_layer_t, act_mode)
    `HN_CHECK_FIELD("layer.act_max", hn_layer_t, act_max)
    `HN_CHECK_ENUM_FIELD("layer.pool_mode", hn_layer_t, pool_mode)
    `HN_CHECK_FIELD("layer.residual_enable", hn_layer_t, residual_enable)
    `HN_CHECK_FIELD("layer.reserved0", hn_layer_t, reserved_1b)
    `HN_CHECK_FIELD("layer.input_region", hn_layer_t, input_region)
    `HN_CHECK_FIELD("layer.output_region", hn_layer_t, output_region)
    `HN_CHECK_FIELD("layer.residual_region", hn_layer_t, residual_region)
    `HN_CHECK_FIELD("layer.param_region", hn_layer_t, param_region)
    `HN_CHECK_FIELD("layer.spill_region", hn_layer_t, spill_region)
    `HN_CHECK_FIELD("layer.reserved1", hn_layer_t, reserved)

    // Check the identifier formula
    `HN_CHECK_FIELD("formula.row_shift", hn_formula_t, row_shift)
    `HN_CHECK_FIELD("formula.row_mask", hn_formula_t, row_mask)
    `HN_CHECK_FIELD("formula.row_mult", hn_formula_t, row_mult)
    `HN_CHECK_FIELD("formula.col_shift", hn_formula_t, col_shift)
    `HN_CHECK_FIELD("formula.col_mask", hn_formula_t, col_mask)
    `HN_CHECK_FIELD("formula.col_mult", hn_formula_t, col_mult)
    `HN_CHECK_FIELD("formula.offset", hn_formula_t, offset)

    // Check the mapping section
    `HN_CHECK_FIELD("mapping.filters", hn_mapping_t, filters)
    `HN_CHECK_FIELD("mapping.channels_per_flit", hn_mapping_t, channels_per_flit)
    `HN_CHECK_FIELD("mapping.group_log2", hn_mapping_t, group_log2)
    `HN_CHECK_FIELD("mapping.fmaps", hn_mapping_t, fmaps)
    `HN_CHECK_FIELD("mapping.outputs_per_pass", hn_mapping_t, outputs_per_pass)
    `HN_CHECK_FIELD("mapping.passes", hn_mapping_t, passes)
    `HN_CHECK_FIELD("mapping.chain_start_rows", hn_mapping_t, chain_start_rows)
    `HN_CHECK_FIELD("mapping.chain_end_rows", hn_mapping_t, chain_end_rows)
    `HN_CHECK_FIELD("mapping.cluster_enable", hn_mapping_t, cluster_enable)
    `HN_CHECK_FIELD("mapping.pe_row_enable", hn_mapping_t, pe_row_enable)
    `HN_CHECK_FIELD("mapping.pe_col_enable", hn_mapping_t, pe_col_enable)
    `HN_CHECK_FIELD("mapping.channel_passes", hn_mapping_t, channel_passes)
    `HN_CHECK_FIELD("mapping.act_row", hn_mapping_t, act_row)
    `HN_CHECK_FIELD("mapping.act_col", hn_mapping_t, act_col)
    `HN_CHECK_FIELD("mapping.act_half", hn_mapping_t, act_half)
    `HN_CHECK_FIELD("mapping.w_row", hn_mapping_t, w_row)
    `HN_CHECK_FIELD("mapping.w_col", hn_mapping_t, w_col)
    `HN_CHECK_FIELD("mapping.out_ch", hn_mapping_t, out_ch)
    `HN_CHECK_FIELD("mapping.out_row", hn_mapping_t, out_row)
    `HN_CHECK_FIELD("mapping.out_col", hn_mapping_t, out_col)
    `HN_CHECK_FIELD("mapping.act_row_match_shift", hn_mapping_t, act_row_match_shift)
    `HN_CHECK_FIELD("mapping.act_col_match_shift", hn_mapping_t, act_col_match_shift)
    `HN_CHECK_FIELD("mapping.w_row_match_shift", hn_mapping_t, w_row_match_shift)
    `HN_CHECK_FIELD("mapping.w_col_match_shift", hn_mapping_t, w_col_match_shift)
    `HN_CHECK_FIELD("mapping.out_ch_pass_step", hn_mapping_t, out_ch_pass_step)
    `HN_CHECK_FIELD("mapping.out_row_pass_step", hn_mapping_t, out_row_pass_step)
    `HN_CHECK_FIELD("mapping.out_col_pass_step", hn_mapping_t, out_col_pass_step)
    `HN_CHECK_FIELD("mapping.spill_words", hn_mapping_t, spill_words)
    `HN_CHECK_FIELD("mapping.act_port", hn_mapping_t, act_port)
    `HN_CHECK_FIELD("mapping.fmap_out_row_step", hn_mapping_t, fmap_out_row_step)
    `HN_CHECK_FIELD("mapping.reserved0", hn_mapping_t, reserved)

    // Check the placement
    `HN_CHECK_FIELD("placement.lrow", hn_placement_t, lrow)
    `HN_CHECK_FIELD("placement.lcol", hn_placement_t, lcol)
    `HN_CHECK_ENUM_FIELD("placement.dest", hn_placement_t, dest)
    `HN_CHECK_FIELD("placement.chain_in", hn_placement_t, chain_in)
    `HN_CHECK_FIELD("placement.reload_in", hn_placement_t, reload_in)

    // Check the feeder program
    `HN_CHECK_FIELD("feeder.base", hn_feeder_prog_t, base)
    `HN_CHECK_FIELD("feeder.enable", hn_feeder_prog_t, enable)
    `HN_CHECK_FIELD("feeder.row_all", hn_feeder_prog_t, row_all)
    `HN_CHECK_FIELD("feeder.col_all", hn_feeder_prog_t, col_all)
    `HN_CHECK_FIELD("feeder.reserved", hn_feeder_prog_t, reserved)
    `HN_CHECK_FIELD("feeder.count0", hn_feeder_prog_t, count0)
    `HN_CHECK_FIELD("feeder.count1", hn_feeder_prog_t, count1)
    `HN_CHECK_FIELD("feeder.count2", hn_feeder_prog_t, count2)
    `HN_CHECK_FIELD("feeder.count3", hn_feeder_prog_t, count3)
    `HN_CHECK_FIELD("feeder.stride0", hn_feeder_prog_t, stride0)
    `HN_CHECK_FIELD("feeder.stride1", hn_feeder_prog_t, stride1)
    `HN_CHECK_FIELD("feeder.stride2", hn_feeder_prog_t, stride2)
    `HN_CHECK_FIELD("feeder.stride3", hn_feeder_prog_t, stride3)
    `HN_CHECK_FIELD("feeder.x_start", hn_feeder_prog_t, x_start)
    `HN_CHECK_FIELD("feeder.y_start", hn_feeder_prog_t, y_start)
    `HN_CHECK_FIELD("feeder.y_pass_step", hn_feeder_prog_t, y_pass_step)
    `HN_CHECK_FIELD("feeder.x_pass_step", hn_feeder_prog_t, x_pass_step)
    `HN_CHECK_FIELD("feeder.tag_row_base", hn_feeder_prog_t, tag_row_base)
    `HN_CHECK_FIELD("feeder.tag_col_base", hn_feeder_prog_t, tag_col_base)
    `HN_CHECK_FIELD("feeder.tag_row_select", hn_feeder_prog_t, tag_row_select)
    `HN_CHECK_FIELD("feeder.tag_col_select", hn_feeder_prog_t, tag_col_select)

    // Check the record
    $display("header: records and enumerations");
    `HN_CHECK_ENUM_FIELD("record.kind", hn_record_t, kind)
    `HN_CHECK_ENUM_FIELD("record.code", hn_record_t, code)
    `HN_CHECK_FIELD("record.job", hn_record_t, job)
    `HN_CHECK_FIELD("record.ring_index", hn_record_t, ring_index)
    `HN_CHECK_FIELD("record.reserved0", hn_record_t, reserved_ring)
    `HN_CHECK_FIELD("record.detail", hn_record_t, detail)
    `HN_CHECK_FIELD("record.detail_hi", hn_record_t, detail_hi)
    `HN_CHECK_FIELD("record.timestamp", hn_record_t, timestamp)
    `HN_CHECK_FIELD("record.descriptors", hn_record_t, descriptors)
    `HN_CHECK_FIELD("record.reserved1", hn_record_t, reserved)

    // Check enumeration values
    check_value("HN_LAYER_CONV", longint'(LAYER_CONV));
    check_value("HN_LAYER_DEPTHWISE", longint'(LAYER_DEPTHWISE));
    check_value("HN_ACT_NONE", longint'(ACT_NONE));
    check_value("HN_ACT_RELU", longint'(ACT_RELU));
    check_value("HN_ACT_RELU6", longint'(ACT_RELU6));
    check_value("HN_POOL_NONE", longint'(POOL_NONE));
    check_value("HN_POOL_MAX", longint'(POOL_MAX));
    check_value("HN_POOL_AVG", longint'(POOL_AVG));
    check_value("HN_PSUM_DEST_POST", longint'(PSUM_DEST_POST));
    check_value("HN_PSUM_DEST_CHAIN", longint'(PSUM_DEST_CHAIN));
    check_value("HN_PSUM_DEST_SPILL", longint'(PSUM_DEST_SPILL));
    check_value("HN_PSUM_DEST_NONE", longint'(PSUM_DEST_NONE));
    check_value("HN_ROUTE_NONE", longint'(ROUTE_NONE));
    check_value("HN_ROUTE_FROM_WEST", longint'(ROUTE_FROM_WEST));
    check_value("HN_ROUTE_FROM_EAST", longint'(ROUTE_FROM_EAST));
    check_value("HN_ROUTE_FROM_NORTH", longint'(ROUTE_FROM_NORTH));
    check_value("HN_ROUTE_FROM_SOUTH", longint'(ROUTE_FROM_SOUTH));
    check_value("HN_RECORD_COMPLETION", longint'(RECORD_COMPLETION));
    check_value("HN_RECORD_FAULT", longint'(RECORD_FAULT));
    check_value("HN_FAULT_NONE", longint'(FAULT_NONE));
    check_value("HN_FAULT_READ_SLVERR", longint'(FAULT_READ_SLVERR));
    check_value("HN_FAULT_READ_DECERR", longint'(FAULT_READ_DECERR));
    check_value("HN_FAULT_WRITE_SLVERR", longint'(FAULT_WRITE_SLVERR));
    check_value("HN_FAULT_WRITE_DECERR", longint'(FAULT_WRITE_DECERR));
    check_value("HN_FAULT_ILLEGAL_DESC", longint'(FAULT_ILLEGAL_DESC));
    check_value("HN_FAULT_ABORT", longint'(FAULT_ABORT));
    check_value("HN_FAULT_GB_ECC", longint'(FAULT_GB_ECC));
    check_value("HN_FIELD_MAGIC", longint'(FIELD_MAGIC));
    check_value("HN_FIELD_WEIGHT_STREAM", longint'(FIELD_WEIGHT_STREAM));
    check_value("HN_FIELD_SEMAPHORE", longint'(FIELD_SEMAPHORE));
    check_value("HN_FIELD_XFER_INPUT", longint'(FIELD_XFER_INPUT));
    check_value("HN_FIELD_XFER_RESIDUAL", longint'(FIELD_XFER_RESIDUAL));
    check_value("HN_FIELD_XFER_PARAM", longint'(FIELD_XFER_PARAM));
    check_value("HN_FIELD_XFER_STORE", longint'(FIELD_XFER_STORE));
    check_value("HN_FIELD_LAYER_SHAPE", longint'(FIELD_LAYER_SHAPE));
    check_value("HN_FIELD_REGION", longint'(FIELD_REGION));
    check_value("HN_FIELD_SCRATCHPAD", longint'(FIELD_SCRATCHPAD));
    check_value("HN_FIELD_RUN_LIMIT", longint'(FIELD_RUN_LIMIT));
    check_value("HN_FIELD_ROUTE", longint'(FIELD_ROUTE));
    check_value("HN_FIELD_CHANNEL_BLOCK", longint'(FIELD_CHANNEL_BLOCK));
    check_value("HN_FIELD_OUTPUT_GROUP", longint'(FIELD_OUTPUT_GROUP));
    check_value("HN_FIELD_POOL_WINDOW", longint'(FIELD_POOL_WINDOW));
    check_value("HN_FIELD_FEEDER", longint'(FIELD_FEEDER));
    check_value("HN_FIELD_UNSUPPORTED", longint'(FIELD_UNSUPPORTED));
    check_value("HN_FIELD_GATHER", longint'(FIELD_GATHER));
    check_value("HN_FIELD_LOOK_AHEAD", longint'(FIELD_LOOK_AHEAD));

    $display("header: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
