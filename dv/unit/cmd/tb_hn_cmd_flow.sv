// Command processor flow testbench

module tb_hn_cmd_flow;

  import hn_pkg::*;

  localparam int MeshDim = 4;
  localparam int Clusters = MeshDim * MeshDim;
  localparam longint CycleLimit = 300000;
  localparam longint RingBase = 64'h1_0000;
  localparam longint CqBase = 64'h8_0000;
  localparam bit SpillAccepted = 1;
  longint Latency = 20;
  longint doorbell_cycle;
  longint handover_cycle;
  longint weights_cycle;

  logic clk;
  logic rst_n;

  hn_ring_cfg_t ring_cfg;
  logic doorbell_valid;
  logic [RING_INDEX_W-1:0] doorbell_tail;
  logic abort;
  logic clear_overflow;
  logic clear_record_error;
  hn_cmd_status_t status;
  logic [IRQ_CAUSES-1:0] irq_event;
  logic layer_active;
  logic read_valid;
  logic read_ready;
  hn_dma_read_cmd_t read_cmd;
  logic write_valid;
  logic write_ready;
  hn_dma_write_cmd_t write_cmd;
  logic read_done_valid;
  hn_dma_rsp_t read_done;
  logic write_done_valid;
  hn_dma_rsp_t write_done;
  logic desc_valid;
  hn_desc_beat_t desc_beat;
  logic sem_valid;
  logic [31:0] sem_value;
  logic cancel_valid;
  hn_seq_t cancel_seq;
  logic dma_idle;
  logic [Clusters-1:0] cluster_cfg_valid;
  logic [Clusters-1:0] cluster_cfg_ready;
  hn_cluster_cfg_t [Clusters-1:0] cluster_cfg;
  logic act_cfg_valid;
  logic act_cfg_ready;
  hn_mesh_cfg_t act_cfg;
  logic weight_cfg_valid;
  logic weight_cfg_ready;
  hn_mesh_cfg_t weight_cfg;
  logic feeder_cfg_valid;
  logic feeder_cfg_ready;
  hn_feeder_cfg_t feeder_cfg;
  logic wpath_cfg_valid;
  logic wpath_cfg_ready;
  hn_wpath_cfg_t wpath_cfg;
  logic post_cfg_valid;
  logic post_cfg_ready;
  hn_post_cfg_t post_cfg;
  logic psum_cfg_valid;
  logic psum_cfg_ready;
  hn_psum_cfg_t psum_cfg;
  logic psum_done;
  logic feeder_done;
  logic wpath_done;
  logic post_done;
  logic feeder_ecc_valid;
  hn_gb_ecc_fault_t feeder_ecc;
  logic psum_ecc_valid;
  hn_gb_ecc_fault_t psum_ecc;
  logic post_ecc_valid;
  hn_gb_ecc_fault_t post_ecc;
  logic sources_stop;
  logic flush;
  logic flush_next;
  logic [Clusters-1:0] cluster_hold;
  logic [GB_BANKS-1:0] bank_hold;
  logic wake;

  hn_cmd #(
      .MESH_DIM(MeshDim)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_cmd_ring_cfg          (ring_cfg),
      .regs_cmd_doorbell_valid    (doorbell_valid),
      .regs_cmd_doorbell_tail     (doorbell_tail),
      .regs_cmd_abort             (abort),
      .regs_cmd_clear_overflow    (clear_overflow),
      .regs_cmd_clear_record_error(clear_record_error),
      .cmd_regs_status            (status),
      .cmd_regs_irq_event         (irq_event),
      .cmd_regs_layer_active      (layer_active),
      .cmd_dma_read_valid         (read_valid),
      .dma_cmd_read_ready         (read_ready),
      .cmd_dma_read_cmd           (read_cmd),
      .cmd_dma_write_valid        (write_valid),
      .dma_cmd_write_ready        (write_ready),
      .cmd_dma_write_cmd          (write_cmd),
      .dma_cmd_read_done_valid    (read_done_valid),
      .dma_cmd_read_done          (read_done),
      .dma_cmd_write_done_valid   (write_done_valid),
      .dma_cmd_write_done         (write_done),
      .dma_cmd_desc_valid         (desc_valid),
      .dma_cmd_desc_beat          (desc_beat),
      .dma_cmd_sem_valid          (sem_valid),
      .dma_cmd_sem_value          (sem_value),
      .cmd_dma_cancel_valid       (cancel_valid),
      .cmd_dma_cancel_seq         (cancel_seq),
      .dma_cmd_idle               (dma_idle),
      .cmd_cluster_cfg_valid      (cluster_cfg_valid),
      .cluster_cmd_cfg_ready      (cluster_cfg_ready),
      .cmd_cluster_cfg            (cluster_cfg),
      .cmd_act_mesh_cfg_valid     (act_cfg_valid),
      .act_mesh_cmd_cfg_ready     (act_cfg_ready),
      .cmd_act_mesh_cfg           (act_cfg),
      .cmd_weight_mesh_cfg_valid  (weight_cfg_valid),
      .weight_mesh_cmd_cfg_ready  (weight_cfg_ready),
      .cmd_weight_mesh_cfg        (weight_cfg),
      .cmd_feeder_cfg_valid       (feeder_cfg_valid),
      .feeder_cmd_cfg_ready       (feeder_cfg_ready),
      .cmd_feeder_cfg             (feeder_cfg),
      .cmd_wpath_cfg_valid        (wpath_cfg_valid),
      .wpath_cmd_cfg_ready        (wpath_cfg_ready),
      .cmd_wpath_cfg              (wpath_cfg),
      .cmd_post_cfg_valid         (post_cfg_valid),
      .post_cmd_cfg_ready         (post_cfg_ready),
      .cmd_post_cfg               (post_cfg),
      .cmd_psum_cfg_valid         (psum_cfg_valid),
      .psum_cmd_cfg_ready         (psum_cfg_ready),
      .cmd_psum_cfg               (psum_cfg),
      .feeder_cmd_done            (feeder_done),
      .wpath_cmd_done             (wpath_done),
      .post_cmd_done              (post_done),
      .psum_cmd_done              (psum_done),
      .feeder_cmd_ecc_valid       (feeder_ecc_valid),
      .feeder_cmd_ecc             (feeder_ecc),
      .psum_cmd_ecc_valid         (psum_ecc_valid),
      .psum_cmd_ecc               (psum_ecc),
      .post_cmd_ecc_valid         (post_ecc_valid),
      .post_cmd_ecc               (post_ecc),
      .cmd_sources_stop           (sources_stop),
      .cmd_flush                  (flush),
      .cmd_flush_next             (flush_next),
      .cmd_power_cluster_hold     (cluster_hold),
      .cmd_power_bank_hold        (bank_hold),
      .cmd_power_wake             (wake)
  );

  // Memory of 16-byte beats
  logic [127:0] memory[longint];
  longint error_address;
  longint second_error_address;
  longint error_offset;
  axi_resp_e read_error_resp;
  longint write_error_address;
  axi_resp_e write_error_resp;
  // Store whose burst read an uncorrectable word, and the response it carries beside the flag
  longint ecc_store_address;
  hn_gb_location_t ecc_store_location;
  axi_resp_e ecc_store_resp;

  function automatic logic [127:0] beat_at(longint address);
    longint key;
    key = address >> 4;
    return memory.exists(key) ? memory[key] : '0;
  endfunction

  // Descriptor builder
  typedef logic [DESC_BYTES*8-1:0] desc_bits_t;

  function automatic hn_region_t region(int first_bank, int bank_log2, int base_row, int rows);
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

  function automatic desc_bits_t compute_desc(bit record, bit good_magic, longint input_address,
                                              bit bad_feeder = 0);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_feeder_prog_t feeder;
    hn_route_t route;
    bits = '0;
    flags = '0;
    flags.magic = good_magic ? DESC_MAGIC : 8'h5A;
    flags.compute = 1'b1;
    flags.weights = 1'b1;
    flags.load_input = 1'b1;
    flags.load_param = 1'b1;
    flags.store = 1'b1;
    flags.record = record;
    bits[DESC_OFF_WEIGHT_ADDR*8+:64] = 64'h4_0000;
    bits[DESC_OFF_WEIGHT_BYTES*8+:32] = 32'd256;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    bits[DESC_OFF_XFER_INPUT*8+:DESC_XFER_BYTES*8] =
        xfer(input_address, region(0, 3, 0, 16), 64, 4, 4);
    bits[DESC_OFF_XFER_PARAM*8+:DESC_XFER_BYTES*8] =
        xfer(64'h6_0000, region(0, 3, 100, 4), 128, 1, 1);
    bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8] =
        xfer(64'h7_0000, region(0, 3, 200, 16), 64, 4, 4);
    layer = '0;
    layer.in_height = 16'd4;
    layer.in_width = 16'd4;
    layer.in_channels = 16'd8;
    layer.out_channels = 16'd8;
    layer.out_height = 16'd4;
    layer.out_width = 16'd4;
    layer.kind = LAYER_CONV;
    layer.filter_rows = 8'd1;
    layer.filter_cols = 8'd1;
    layer.stride = 8'd1;
    layer.input_region = region(0, 3, 0, 16);
    layer.output_region = region(0, 3, 200, 16);
    layer.param_region = region(0, 3, 100, 4);
    bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)] = layer;
    mapping = '0;
    mapping.filters = 8'd8;
    mapping.channels_per_flit = 8'd8;
    mapping.fmaps = 8'd1;
    mapping.outputs_per_pass = 16'd4;
    mapping.passes = 16'd1;
    mapping.chain_start_rows = 8'd1;
    mapping.chain_end_rows = 8'd1;
    mapping.cluster_enable = 16'h0001;
    mapping.pe_row_enable = 8'd1;
    mapping.pe_col_enable = 8'd1;
    bits[DESC_OFF_MAPPING*8+:$bits(hn_mapping_t)] = mapping;
    feeder = '0;
    feeder.enable = 1'b1;
    feeder.count0 = bad_feeder ? 16'd0 : 16'd1;
    feeder.count1 = 16'd4;
    feeder.count2 = 16'd4;
    feeder.count3 = 16'd1;
    bits[DESC_OFF_FEEDERS*8+:$bits(hn_feeder_prog_t)] = feeder;
    route = '0;
    route.local0 = ROUTE_FROM_WEST;
    bits[DESC_OFF_ACT_ROUTES*8+:32] = route;
    bits[DESC_OFF_WEIGHT_ROUTES*8+:32] = route;
    return bits;
  endfunction

  // Multi-pass layer whose pass steps are not multiples of the block size
  // wide = 0: two PE columns of four filters, 14 channels, step 8 (legal)
  // wide = 1: one PE column of eight filters at channel 8, step 24 (legal)
  // wide = 2: eight filters, step 4 (pass 1 splits an output group)
  // wide = 3: eight filters, step 12 (pass 1 crosses a channel block)
  function automatic desc_bits_t multi_pass_desc(int wide);
    desc_bits_t  bits;
    hn_layer_t   layer;
    hn_mapping_t mapping;
    bits = compute_desc(0, 1, 64'h2_0000);
    layer = bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)];
    mapping = bits[DESC_OFF_MAPPING*8+:$bits(hn_mapping_t)];
    layer.out_channels = 16'd16;
    mapping.passes = 16'd2;
    case (wide)
      0: begin
        layer.out_channels = 16'd14;
        mapping.filters = 8'd4;
        mapping.pe_col_enable = 8'h3;
        mapping.out_ch.col_mask = 8'hff;
        mapping.out_ch.col_mult = 8'd4;
        mapping.out_ch_pass_step = 16'd8;
      end
      1: begin
        mapping.passes = 16'd3;
        mapping.out_ch.offset = 16'd8;
        mapping.out_ch_pass_step = 16'd24;
      end
      2: mapping.out_ch_pass_step = 16'd4;
      default: mapping.out_ch_pass_step = 16'd12;
    endcase
    bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)] = layer;
    bits[DESC_OFF_MAPPING*8+:$bits(hn_mapping_t)] = mapping;
    return bits;
  endfunction

  function automatic desc_bits_t store_desc(bit record);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    bits = '0;
    flags = '0;
    flags.magic = DESC_MAGIC;
    flags.store = 1'b1;
    flags.record = record;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8] =
        xfer(64'h7_8000, region(0, 3, 200, 16), 64, 4, 4);
    return bits;
  endfunction

  // Build a layer that waits on a semaphore
  function automatic desc_bits_t sem_wait_desc(longint address, int value);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    bits = compute_desc(0, 1, 64'h2_0000);
    flags = bits[DESC_OFF_FLAGS*8+:32];
    flags.sem_wait = 1'b1;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    bits[DESC_OFF_SEM_WAIT_ADDR*8+:64] = 64'(address);
    bits[DESC_OFF_SEM_WAIT_VALUE*8+:32] = 32'(value);
    return bits;
  endfunction

  // Build a layer that signals a semaphore after its store
  function automatic desc_bits_t sem_signal_desc(longint store_address, longint address, int value);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    bits = compute_desc(1, 1, 64'h2_0000);
    flags = bits[DESC_OFF_FLAGS*8+:32];
    flags.sem_signal = 1'b1;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8] =
        xfer(store_address, region(0, 3, 200, 16), 64, 4, 4);
    bits[DESC_OFF_SEM_SIGNAL_ADDR*8+:64] = 64'(address);
    bits[DESC_OFF_SEM_SIGNAL_VALUE*8+:32] = 32'(value);
    return bits;
  endfunction

  // Build a layer of one word per pixel in one-bank input regions
  // The load and the layer size their regions apart, so each capacity rule is hit alone.
  // Sixteen rows hold the 4x4 tile exactly.
  function automatic desc_bits_t region_fill_desc(int xfer_rows, int layer_rows);
    desc_bits_t bits;
    hn_layer_t  layer;
    bits = compute_desc(0, 1, 64'h2_0000);
    bits[DESC_OFF_XFER_INPUT*8+:DESC_XFER_BYTES*8] =
        xfer(64'h2_4000, region(0, 0, 0, xfer_rows), 8, 4, 4);
    layer = bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)];
    layer.input_region = region(0, 0, 0, layer_rows);
    bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)] = layer;
    return bits;
  endfunction

  // Layer whose cluster spills over two channel passes into rows 300 to 307 of every bank
  function automatic desc_bits_t spill_layer_desc();
    desc_bits_t bits;
    hn_layer_t layer;
    hn_mapping_t mapping;
    hn_placement_t placement;
    bits = compute_desc(0, 1, 64'h2_0000);
    layer = bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)];
    mapping = bits[DESC_OFF_MAPPING*8+:$bits(hn_mapping_t)];
    layer.spill_region = region(0, 3, 300, 8);
    mapping.channel_passes = 16'd2;
    mapping.passes = 16'd2;
    mapping.spill_words = 16'd16;
    placement = '0;
    placement.dest = PSUM_DEST_SPILL;
    placement.reload_in = 1'b1;
    bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)] = layer;
    bits[DESC_OFF_MAPPING*8+:$bits(hn_mapping_t)] = mapping;
    bits[DESC_OFF_PLACEMENT*8+:32] = placement;
    return bits;
  endfunction

  // Transfer-only step that loads 16 words into the spill rows
  function automatic desc_bits_t spill_overwrite_desc();
    desc_bits_t bits;
    hn_desc_flags_t flags;
    bits = '0;
    flags = '0;
    flags.magic = DESC_MAGIC;
    flags.load_input = 1'b1;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    bits[DESC_OFF_XFER_INPUT*8+:DESC_XFER_BYTES*8] =
        xfer(64'h2_8000, region(0, 3, 300, 8), 8, 4, 4);
    return bits;
  endfunction

  // Compute layer with its own input, parameter, output and store ranges, placed by index. With
  // shared_input every layer loads into the same input rows.
  function automatic desc_bits_t flow_desc(int index, bit shared_input);
    desc_bits_t bits;
    hn_layer_t layer;
    int input_row;
    int output_row;
    bits = compute_desc(0, 1, 64'h2_0000);
    input_row = shared_input ? 0 : 20 * index;
    output_row = 200 + 20 * index;
    bits[DESC_OFF_XFER_INPUT*8+:DESC_XFER_BYTES*8] =
        xfer(64'h3_0000 + 64'h1000 * index, region(0, 3, input_row, 16), 64, 4, 4);
    bits[DESC_OFF_XFER_PARAM*8+:DESC_XFER_BYTES*8] =
        xfer(64'h6_0000 + 64'h1000 * index, region(0, 3, 100 + 4 * index, 4), 128, 1, 1);
    bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8] =
        xfer(64'h7_0000 + 64'h1000 * index, region(0, 3, output_row, 16), 64, 4, 4);
    layer = bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)];
    layer.input_region = region(0, 3, input_row, 16);
    layer.param_region = region(0, 3, 100 + 4 * index, 4);
    layer.output_region = region(0, 3, output_row, 16);
    bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)] = layer;
    return bits;
  endfunction

  // Layer that reads the output rows of the layer before it instead of loading its input
  function automatic desc_bits_t chain_layer_desc(int index);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    hn_layer_t layer;
    bits = flow_desc(index, 1'b0);
    if (index > 0) begin
      flags = bits[DESC_OFF_FLAGS*8+:32];
      flags.load_input = 1'b0;
      bits[DESC_OFF_FLAGS*8+:32] = flags;
      layer = bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)];
      layer.input_region = region(0, 3, 200 + 20 * (index - 1), 16);
      bits[DESC_OFF_LAYER*8+:$bits(hn_layer_t)] = layer;
    end
    return bits;
  endfunction

  task automatic put_desc(int index, desc_bits_t bits);
    for (int beat = 0; beat < DESC_BEATS; beat++) begin
      memory[(RingBase+index*DESC_BYTES+beat*16)>>4] = bits[beat*128+:128];
    end
  endtask

  // DMA model: commands complete in order after a fixed latency
  typedef struct {
    longint due;
    bit is_read;
    hn_dma_read_cmd_t read;
    hn_dma_write_cmd_t write;
  } job_t;

  job_t pending[$];
  int desc_beat_index;
  bit desc_active;
  // Pause a ring read before one beat, so that other answers pass it as interleaved bursts would
  int desc_gap_beat;
  longint desc_gap_cycles;
  longint desc_resume;
  longint desc_pause_end;
  longint verdict_cycle;
  longint answer_cycle;
  job_t current;
  int records_seen;
  hn_record_t records[$];
  longint cycle;
  int passed;
  int failed;
  int irq_completions;
  int irq_faults;
  int wpath_discards;
  int irq_overflows;

  // Log commands and responses
  typedef struct {
    longint cycle;
    bit is_read;
    int kind;
    hn_seq_t seq;
    longint address;
    logic [31:0] value;
    int ring_index;
  } event_t;

  event_t issued[$];
  event_t answered[$];

  // Change a semaphore word after a number of reads
  longint sem_flip_address;
  logic [31:0] sem_flip_value;
  int sem_flip_after;
  int sem_reads_served;

  function automatic logic [31:0] word_at(longint address);
    logic [127:0] beat;
    beat = beat_at(address);
    return beat[32*(address[3:2])+:32];
  endfunction

  task automatic set_word(longint address, logic [31:0] value);
    logic [127:0] beat;
    beat = beat_at(address);
    beat[32*(address[3:2])+:32] = value;
    memory[address>>4] = beat;
  endtask

  assign read_ready = 1'b1;
  assign write_ready = 1'b1;
  assign dma_idle = (pending.size() == 0) && !desc_active;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("tb_hn_cmd_flow: watchdog expired");
      // Show the last commands taken to locate the stall
      foreach (issued[index]) begin
        if (index + 8 >= issued.size()) begin
          $display("tb_hn_cmd_flow: command at %0d: %s kind %0d seq %0h address %0h",
                   issued[index].cycle, issued[index].is_read ? "read" : "write",
                   issued[index].kind, issued[index].seq, issued[index].address);
        end
      end
      $display("tb_hn_cmd_flow: status idle %0d head %0d tail %0d cq tail %0d", status.idle,
               status.ring_head, status.ring_tail, status.cq_tail);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Accept commands
  always @(posedge clk) begin
    if (rst_n && read_valid && read_ready) begin
      job_t entry;
      entry.due = cycle + Latency;
      entry.is_read = 1;
      entry.read = read_cmd;
      pending.push_back(entry);
      issued.push_back('{cycle: cycle, is_read: 1, kind: int'(read_cmd.kind), seq: read_cmd.seq,
                       address: longint'(read_cmd.xfer.address), value: '0, ring_index: -1});
    end
    if (rst_n && write_valid && write_ready) begin
      job_t entry;
      entry.due = cycle + Latency;
      entry.is_read = 0;
      entry.write = write_cmd;
      pending.push_back(entry);
      begin
        hn_record_t record;
        record = write_cmd.payload;
        issued.push_back('{cycle: cycle, is_read: 0, kind: int'(write_cmd.kind),
                         seq: write_cmd.seq, address: longint'(write_cmd.xfer.address),
                         value: write_cmd.payload[31:0], ring_index: int'(record.ring_index)});
      end
    end
    if (rst_n && cancel_valid) begin
      pending.delete();
      desc_active = 0;
      desc_resume = -1;
    end
    if (rst_n && u_dut.verdict_valid) begin
      verdict_cycle = cycle;
    end
    if (rst_n && u_dut.u_phase.desc_done_event) begin
      answer_cycle = cycle;
    end
  end

  // Complete commands, one response a cycle
  always @(negedge clk) begin
    read_done_valid <= 1'b0;
    write_done_valid <= 1'b0;
    desc_valid <= 1'b0;
    sem_valid <= 1'b0;
    if (desc_active && (desc_beat_index == desc_gap_beat) && (desc_resume < 0)) begin
      desc_resume = cycle + desc_gap_cycles;
      desc_pause_end = desc_resume;
    end
    if (desc_active && ((desc_beat_index != desc_gap_beat) || (cycle >= desc_resume))) begin
      desc_valid <= 1'b1;
      desc_beat.seq <= current.read.seq;
      desc_beat.beat <= DESC_BEAT_W'(desc_beat_index);
      desc_beat.data <= beat_at(longint'(current.read.xfer.address) + desc_beat_index * 16);
      desc_beat_index++;
      if (desc_beat_index == DESC_BEATS) begin
        desc_active = 0;
        desc_resume = -1;
        pending.push_front('{due: cycle, is_read: 1, read: current.read, write: '0});
        pending[0].read.kind  = DMA_READ_TILE;
        pending[0].read.bytes = 32'hdead;
      end
    end else if ((pending.size() > 0) && (pending[0].due <= cycle) && !(desc_active &&
                 pending[0].is_read && (pending[0].read.kind == DMA_READ_DESC) &&
                 (pending[0].read.bytes != 32'hdead))) begin
      job_t entry;
      bit   read_failed;
      entry = pending.pop_front();
      if (entry.is_read) begin
        if ((entry.read.kind == DMA_READ_DESC) && (entry.read.bytes != 32'hdead)) begin
          current = entry;
          desc_active = 1;
          desc_beat_index = 0;
          desc_resume = -1;
        end else if ((entry.read.kind == DMA_READ_SEM) && (entry.read.bytes != 32'hdead)) begin
          // Return the value first and the read's done a cycle later, as one beat lands
          sem_valid <= 1'b1;
          sem_value <= word_at(longint'(entry.read.xfer.address));
          answered.push_back('{cycle: cycle, is_read: 1, kind: int'(DMA_READ_SEM),
                             seq: entry.read.seq, address: longint'(entry.read.xfer.address),
                             value: word_at(longint'(entry.read.xfer.address)), ring_index: -1});
          sem_reads_served++;
          if (sem_reads_served == sem_flip_after) begin
            set_word(sem_flip_address, sem_flip_value);
          end
          entry.due = cycle;
          entry.read.bytes = 32'hdead;
          pending.push_front(entry);
        end else begin
          read_failed = (longint'(entry.read.xfer.address) == error_address) ||
              (longint'(entry.read.xfer.address) == second_error_address);
          read_done_valid <= 1'b1;
          read_done.seq <= entry.read.seq;
          read_done.error <= read_failed;
          read_done.resp <= read_failed ? read_error_resp : AXI_RESP_OKAY;
          // Report the burst at error_offset in the command as the failing one
          read_done.address <= read_failed ?
              AXI_ADDR_W'(longint'(entry.read.xfer.address) + error_offset) : '0;
          read_done.ecc_error <= 1'b0;
          read_done.ecc_location <= '0;
        end
      end else begin
        write_done_valid <= 1'b1;
        write_done.seq <= entry.write.seq;
        // Report the second burst of a failing command, as for reads
        write_done.error <= (longint'(entry.write.xfer.address) == write_error_address);
        write_done.resp <= (longint'(entry.write.xfer.address) == write_error_address) ?
            write_error_resp : AXI_RESP_OKAY;
        write_done.address <= (longint'(entry.write.xfer.address) == write_error_address) ?
            AXI_ADDR_W'(write_error_address + 'h100) : '0;
        write_done.ecc_error <= 1'b0;
        write_done.ecc_location <= '0;
        if ((entry.write.kind == DMA_WRITE_TILE) &&
            (longint'(entry.write.xfer.address) == ecc_store_address)) begin
          write_done.ecc_error <= 1'b1;
          write_done.ecc_location <= ecc_store_location;
          write_done.error <= (ecc_store_resp != AXI_RESP_OKAY);
          write_done.resp <= ecc_store_resp;
          write_done.address <= AXI_ADDR_W'(ecc_store_address + 'h40);
        end
        begin
          hn_record_t record;
          record = entry.write.payload;
          answered.push_back(
              '{cycle: cycle, is_read: 0, kind: int'(entry.write.kind), seq: entry.write.seq,
              address: longint'(entry.write.xfer.address), value: entry.write.payload[31:0],
              ring_index: (entry.write.kind == DMA_WRITE_RECORD) ? int'(record.ring_index) : -1});
        end
        if (entry.write.kind == DMA_WRITE_RECORD) begin
          records.push_back(entry.write.payload);
        end
      end
    end
  end

  // Units take configurations at once and finish layers a little later. The feeders can be
  // held off until a given cycle to place their take against a handover.
  longint feeder_due[$];
  longint post_due[$];
  longint feeder_ready_from;
  longint post_delay;
  hn_feeder_cfg_t feeder_taken[$];
  longint feeder_take_cycles[$];
  longint handover_cycles[$];
  longint commit_cycles[$];
  int own_copy_starts;

  assign cluster_cfg_ready = '1;
  assign act_cfg_ready = 1'b1;
  assign weight_cfg_ready = 1'b1;
  // With hold_two each unit holds at most two layers, as the real units do
  bit hold_two;
  longint feeder_delay;
  int post_held;

  assign feeder_cfg_ready = (cycle >= feeder_ready_from) && (!hold_two || (feeder_due.size() < 2));
  assign wpath_cfg_ready = 1'b1;
  assign post_cfg_ready = !hold_two || (post_held < 2);
  assign wpath_done = 1'b0;

  // Psum unit: takes each configuration at once and reports it after psum_delay cycles
  longint psum_due[$];
  hn_psum_cfg_t psum_taken[$];
  longint psum_done_cycles[$];
  longint psum_delay;

  assign psum_cfg_ready = !hold_two || (psum_due.size() < 2);

  always @(posedge clk) begin
    if (rst_n && psum_cfg_valid && psum_cfg_ready && !flush) begin
      psum_taken.push_back(psum_cfg);
      psum_due.push_back(cycle + psum_delay);
    end
    if (flush) begin
      psum_due.delete();
    end
  end

  always @(negedge clk) begin
    psum_done <= 1'b0;
    if ((psum_due.size() > 0) && (psum_due[0] <= cycle)) begin
      void'(psum_due.pop_front());
      psum_done <= 1'b1;
      psum_done_cycles.push_back(cycle);
      ecc_done_cycles[hn_cmd_pkg::ECC_PSUM].push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && read_valid && (read_cmd.kind == DMA_READ_WEIGHTS) && (weights_cycle < 0)) begin
      weights_cycle = cycle;
    end
    if (rst_n && feeder_cfg_valid && (handover_cycle < 0)) begin
      handover_cycle = cycle;
    end
    if (rst_n && feeder_cfg_valid && feeder_cfg_ready && !flush) begin
      feeder_due.push_back(cycle + feeder_delay);
      post_due.push_back(cycle + post_delay);
      feeder_taken.push_back(feeder_cfg);
      feeder_take_cycles.push_back(cycle);
    end
    if (rst_n && u_dut.feeder_handover && !flush) begin
      handover_cycles.push_back(cycle);
    end
    if (rst_n && u_dut.config_commit && !flush) begin
      commit_cycles.push_back(cycle);
    end
    // Count compute starts of a layer in the cycle in which that layer lands in the feeder queue
    if (rst_n && u_dut.feeder_handover && (u_dut.u_config.feeder_copy != '0) &&
        (u_dut.u_phase.compute_candidate[hn_cmd_pkg::SLOT_W-1:0] == u_dut.u_config.capture_slot_q) && !flush) begin
      own_copy_starts++;
    end
    if (rst_n && wpath_cfg_valid && wpath_cfg.discard) begin
      wpath_discards++;
    end
    if (flush) begin
      feeder_due.delete();
      post_due.delete();
      post_held = 0;
    end
    if (rst_n && irq_event[IRQ_COMPLETION_BIT]) irq_completions++;
    if (rst_n && irq_event[IRQ_FAULT_BIT]) irq_faults++;
    if (rst_n && irq_event[IRQ_OVERFLOW_BIT]) irq_overflows++;
  end

  always @(negedge clk) begin
    feeder_done <= 1'b0;
    post_done   <= 1'b0;
    if ((feeder_due.size() > 0) && (feeder_due[0] <= cycle)) begin
      void'(feeder_due.pop_front());
      feeder_done <= 1'b1;
      ecc_done_cycles[hn_cmd_pkg::ECC_FEEDER].push_back(cycle);
    end
    if ((post_due.size() > 0) && (post_due[0] <= cycle)) begin
      void'(post_due.pop_front());
      post_done <= 1'b1;
      ecc_done_cycles[hn_cmd_pkg::ECC_POST].push_back(cycle);
      post_held--;
    end
  end

  // Buffer error reports. The takes and layer ends of each unit are logged, and a planned report
  // is sent a number of cycles after one of them, with the parity of a layer the unit took.
  typedef enum int {
    AT_TAKE,
    AT_DONE,
    AT_RETIRE,
    AT_FLUSH,
    AT_CYCLE
  } ecc_trigger_e;

  typedef struct {
    int source;
    ecc_trigger_e trigger;
    longint index;
    longint offset;
    int parity_of;
    hn_gb_location_t location;
    longint sent;
  } ecc_plan_t;

  ecc_plan_t ecc_plans[$];
  longint ecc_take_cycles[hn_cmd_pkg::ECC_SOURCES][$];
  logic ecc_take_parity[hn_cmd_pkg::ECC_SOURCES][$];
  longint ecc_done_cycles[hn_cmd_pkg::ECC_SOURCES][$];
  longint retire_cycles[$];
  longint flush_cycle;

  always @(posedge clk) begin
    if (rst_n && feeder_cfg_valid && feeder_cfg_ready && !flush) begin
      ecc_take_cycles[hn_cmd_pkg::ECC_FEEDER].push_back(cycle);
      ecc_take_parity[hn_cmd_pkg::ECC_FEEDER].push_back(feeder_cfg.layer_parity);
    end
    if (rst_n && psum_cfg_valid && psum_cfg_ready && !flush) begin
      ecc_take_cycles[hn_cmd_pkg::ECC_PSUM].push_back(cycle);
      ecc_take_parity[hn_cmd_pkg::ECC_PSUM].push_back(psum_cfg.layer_parity);
    end
    if (rst_n && post_cfg_valid && post_cfg_ready && !flush) begin
      ecc_take_cycles[hn_cmd_pkg::ECC_POST].push_back(cycle);
      ecc_take_parity[hn_cmd_pkg::ECC_POST].push_back(post_cfg.layer_parity);
      post_held++;
    end
    if (rst_n && u_dut.slot_retire) begin
      retire_cycles.push_back(cycle);
    end
    if (rst_n && flush && (flush_cycle < 0)) begin
      flush_cycle = cycle;
    end
  end

  // Send each planned report once, after the unit models have driven their layer ends
  always @(negedge clk) begin
    #1;
    feeder_ecc_valid <= 1'b0;
    psum_ecc_valid   <= 1'b0;
    post_ecc_valid   <= 1'b0;
    foreach (ecc_plans[index]) begin
      int source;
      longint due;
      hn_gb_ecc_fault_t report;
      source = ecc_plans[index].source;
      due = -1;
      case (ecc_plans[index].trigger)
        AT_TAKE: begin
          if (longint'(ecc_take_cycles[source].size()) > ecc_plans[index].index) begin
            due = ecc_take_cycles[source][ecc_plans[index].index] + ecc_plans[index].offset;
          end
        end
        AT_DONE: begin
          if (longint'(ecc_done_cycles[source].size()) > ecc_plans[index].index) begin
            due = ecc_done_cycles[source][ecc_plans[index].index] + ecc_plans[index].offset;
          end
        end
        AT_RETIRE: begin
          if (longint'(retire_cycles.size()) > ecc_plans[index].index) begin
            due = retire_cycles[ecc_plans[index].index] + ecc_plans[index].offset;
          end
        end
        AT_FLUSH: begin
          if (flush_cycle >= 0) due = flush_cycle + ecc_plans[index].offset;
        end
        default: due = ecc_plans[index].index;
      endcase
      if ((ecc_plans[index].sent < 0) && (due == cycle)) begin
        // A negative parity_of names the parity itself: -1 for 0, -2 for 1
        if (ecc_plans[index].parity_of < 0) begin
          report.layer_parity = (ecc_plans[index].parity_of == -2);
        end else begin
          report.layer_parity = ecc_take_parity[source][ecc_plans[index].parity_of];
        end
        report.location = ecc_plans[index].location;
        case (source)
          hn_cmd_pkg::ECC_FEEDER: begin
            feeder_ecc_valid <= 1'b1;
            feeder_ecc <= report;
          end
          hn_cmd_pkg::ECC_PSUM: begin
            psum_ecc_valid <= 1'b1;
            psum_ecc <= report;
          end
          default: begin
            post_ecc_valid <= 1'b1;
            post_ecc <= report;
          end
        endcase
        ecc_plans[index].sent = cycle;
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_hn_cmd_flow: cycle %0d: FAIL %s", cycle, what);
    end
  endtask

  // Pulse the abort for one cycle
  task automatic pulse_abort();
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
  endtask

  // Pulse the abort in a planned cycle
  task automatic pulse_abort_at(longint pulse_cycle, string name);
    while (cycle < pulse_cycle) @(negedge clk);
    check(cycle == pulse_cycle, $sformatf(
          "%s: abort pulse at %0d, planned for %0d", name, cycle, pulse_cycle));
    pulse_abort();
  endtask

  task automatic ring(int tail);
    @(negedge clk);
    // Consume every record so far, as software would
    ring_cfg.cq_head = status.cq_tail;
    doorbell_valid = 1'b1;
    doorbell_tail = RING_INDEX_W'(tail);
    @(negedge clk);
    doorbell_valid = 1'b0;
  endtask

  task automatic wait_idle();
    repeat (5) @(negedge clk);
    while (!status.idle) @(negedge clk);
  endtask

  task automatic expect_record(int number, hn_record_type_e kind, hn_fault_code_e code, int job,
                               int ring_index, int detail, int descriptors);
    hn_record_t record;
    check(records.size() > number, $sformatf("record %0d written", number));
    if (records.size() > number) begin
      record = records[number];
      check(record.kind == kind, $sformatf("record %0d kind %0d", number, record.kind));
      check(record.code == code, $sformatf(
            "record %0d code %0d, expected %0d", number, record.code, code));
      check(int'(record.job) == job, $sformatf("record %0d job %0d", number, record.job));
      check(int'(record.ring_index) == ring_index, $sformatf(
            "record %0d ring index %0d, expected %0d", number, record.ring_index, ring_index));
      check(int'(record.detail) == detail, $sformatf(
            "record %0d detail %0h, expected %0h", number, record.detail, detail));
      check(int'(record.descriptors) == descriptors, $sformatf(
            "record %0d descriptors %0d, expected %0d", number, record.descriptors, descriptors));
    end
  endtask

  function automatic int count_issued(bit is_read, int kind, longint address);
    int count;
    count = 0;
    foreach (issued[index]) begin
      if ((issued[index].is_read == is_read) && (issued[index].kind == kind) &&
          (issued[index].address == address)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Check a wait that sees another value three times before the awaited one
  task automatic sem_wait_case();
    localparam longint WaitAddress = 64'h5_0004;
    localparam int WaitValue = 32'h1234_5678;
    longint polls[$];
    longint match_cycle;
    longint first_weights;
    longint first_load;
    int loads;
    issued.delete();
    answered.delete();
    set_word(WaitAddress - 4, WaitValue);
    set_word(WaitAddress, WaitValue ^ 32'h1);
    sem_flip_address = WaitAddress;
    sem_flip_value   = WaitValue;
    sem_flip_after   = 3;
    sem_reads_served = 0;
    put_desc(18 % 16, sem_wait_desc(WaitAddress, WaitValue));
    ring(19);
    wait_idle();

    // Collect polls, the first matching value and the reads it guards
    match_cycle = -1;
    foreach (answered[index]) begin
      if (answered[index].is_read && (answered[index].kind == int'(DMA_READ_SEM)) &&
          (answered[index].value == WaitValue) && (match_cycle < 0)) begin
        match_cycle = answered[index].cycle;
      end
    end
    first_weights = -1;
    first_load = -1;
    loads = 0;
    foreach (issued[index]) begin
      if (!issued[index].is_read) continue;
      if (issued[index].kind == int'(DMA_READ_SEM)) begin
        polls.push_back(issued[index].cycle);
        check(issued[index].address == WaitAddress, $sformatf(
              "semaphore read at %0h, expected %0h", issued[index].address, WaitAddress));
      end
      if ((issued[index].kind == int'(DMA_READ_WEIGHTS)) && (first_weights < 0)) begin
        first_weights = issued[index].cycle;
      end
      if (issued[index].kind == int'(DMA_READ_TILE)) begin
        loads++;
        if (first_load < 0) first_load = issued[index].cycle;
      end
    end
    $display("tb_hn_cmd_flow: %0d semaphore reads, match at %0d, weights at %0d, first load at %0d",
             polls.size(), match_cycle, first_weights, first_load);
    check(polls.size() == 4, $sformatf("%0d semaphore reads, expected 4", polls.size()));
    check(match_cycle >= 0, "awaited value returned");
    for (int index = 1; index < polls.size(); index++) begin
      check(
          (polls[index] - polls[index-1] >= longint'(SEM_POLL_INTERVAL)) &&
                (polls[index] - polls[index-1] <= longint'(SEM_POLL_INTERVAL) + Latency + 8),
          $sformatf("poll gap %0d cycles", polls[index] - polls[index-1]));
    end
    check(first_weights >= 0, "weight read issued");
    check(first_weights >= match_cycle, $sformatf(
          "weight read at %0d, wait succeeded at %0d", first_weights, match_cycle));
    check(loads == 2, $sformatf("%0d loads issued, expected 2", loads));
    check(first_load >= match_cycle, $sformatf(
          "first load at %0d, wait succeeded at %0d", first_load, match_cycle));
    check(records.size() == 16, $sformatf("%0d records", records.size()));
    expect_record(15, RECORD_COMPLETION, FAULT_NONE, 14, 18, 0, 1);
    sem_flip_after = -1;
  endtask

  // Check two signalling descriptors of one job against their stores and records
  task automatic sem_signal_case();
    longint store_address[2];
    longint signal_address[2];
    int signal_value[2];
    longint store_done[2];
    longint store_first[2];
    longint signal_issue[2];
    longint signal_done[2];
    longint record_issue[2];
    int signals[2];
    hn_seq_t store_seq[2];
    bit store_seen[2];
    issued.delete();
    answered.delete();
    for (int step = 0; step < 2; step++) begin
      store_address[step]  = 64'h7_4000 + step * 64'h1000;
      signal_address[step] = 64'h5_0100 + step * 64'h8;
      signal_value[step]   = 32'hc0de_0000 + step + 1;
      put_desc((19 + step) % 16, sem_signal_desc(
               store_address[step], signal_address[step], signal_value[step]));
    end
    ring(21);
    wait_idle();

    // Find each descriptor's store, signal and record
    for (int step = 0; step < 2; step++) begin
      store_done[step] = -1;
      store_first[step] = -1;
      signal_issue[step] = -1;
      signal_done[step] = -1;
      record_issue[step] = -1;
      signals[step] = 0;
      store_seen[step] = 0;
      store_seq[step] = '0;
      foreach (issued[index]) begin
        if (issued[index].is_read) continue;
        if ((issued[index].kind == int'(DMA_WRITE_TILE)) &&
            (issued[index].address == store_address[step]) && !store_seen[step]) begin
          store_seen[step]  = 1;
          store_seq[step]   = issued[index].seq;
          store_first[step] = issued[index].cycle;
        end
        if ((issued[index].kind == int'(DMA_WRITE_SEM)) &&
            (issued[index].address == signal_address[step])) begin
          signals[step]++;
          signal_issue[step] = issued[index].cycle;
          check(issued[index].value == signal_value[step], $sformatf(
                "signal %0d value %0h, expected %0h", step, issued[index].value, signal_value[step]
                ));
        end
        if ((issued[index].kind == int'(DMA_WRITE_RECORD)) &&
            (issued[index].ring_index == 19 + step) && (record_issue[step] < 0)) begin
          record_issue[step] = issued[index].cycle;
        end
      end
      foreach (answered[index]) begin
        if (answered[index].is_read) continue;
        if ((answered[index].kind == int'(DMA_WRITE_TILE)) && store_seen[step] &&
            (answered[index].seq == store_seq[step])) begin
          store_done[step] = answered[index].cycle;
        end
        if ((answered[index].kind == int'(DMA_WRITE_SEM)) &&
            (answered[index].address == signal_address[step])) begin
          signal_done[step] = answered[index].cycle;
        end
      end
      $display("tb_hn_cmd_flow: step %0d: store done %0d, signal %0d (done %0d), record %0d", step,
               store_done[step], signal_issue[step], signal_done[step], record_issue[step]);
      check(store_seen[step] && (store_done[step] >= 0), $sformatf("step %0d store written", step));
      check(signals[step] == 1, $sformatf(
            "step %0d: %0d signal writes, expected 1", step, signals[step]));
      check(signal_issue[step] >= store_done[step], $sformatf(
            "step %0d signal at %0d, store's last response at %0d",
            step,
            signal_issue[step],
            store_done[step]
            ));
      check((signal_done[step] >= 0) && (record_issue[step] >= signal_done[step]), $sformatf(
            "step %0d record at %0d, signal response at %0d",
            step,
            record_issue[step],
            signal_done[step]
            ));
    end
    check(store_first[1] >= signal_done[0], $sformatf(
          "second store at %0d, first signal response at %0d", store_first[1], signal_done[0]));
    check(records.size() == 18, $sformatf("%0d records", records.size()));
    expect_record(16, RECORD_COMPLETION, FAULT_NONE, 15, 19, 0, 1);
    expect_record(17, RECORD_COMPLETION, FAULT_NONE, 15, 20, 0, 2);
  endtask

  // Ring a job of compute layers with the feeders held off until release cycles after the
  // doorbell, and check that every layer reaches the feeders once, in order
  int flow_ring_index;

  task automatic held_job(int layers, bit shared_input, longint release_after, string what,
                          output longint start, input bit with_transfer = 0);
    int first_record;
    int job;
    int descriptors;
    first_record = records.size();
    job = (first_record > 0) ? int'(records[first_record-1].job) + 1 : 0;
    descriptors = 0;
    for (int layer = 0; layer < layers; layer++) begin
      put_desc((flow_ring_index + descriptors) % 16, flow_desc(layer, shared_input));
      descriptors++;
      // Put a transfer-only descriptor behind the first layer
      if (with_transfer && (layer == 0)) begin
        put_desc((flow_ring_index + descriptors) % 16, spill_overwrite_desc());
        descriptors++;
      end
    end
    feeder_taken.delete();
    feeder_take_cycles.delete();
    handover_cycles.delete();
    commit_cycles.delete();
    issued.delete();
    @(negedge clk);
    start = cycle;
    feeder_ready_from = start + release_after;
    ring(flow_ring_index + descriptors);
    wait_idle();
    check(feeder_taken.size() == layers, $sformatf(
          "%s: %0d feeder takes, expected %0d", what, feeder_taken.size(), layers));
    for (int layer = 0; layer < feeder_taken.size(); layer++) begin
      int row;
      row = shared_input ? 0 : 20 * layer;
      check(int'(feeder_taken[layer].input_region.base_row) == row, $sformatf(
            "%s: take %0d reads rows from %0d, expected %0d",
            what,
            layer,
            feeder_taken[layer].input_region.base_row,
            row
            ));
      check(feeder_taken[layer].layer_parity == (feeder_taken[0].layer_parity ^ layer[0]),
            $sformatf("%s: take %0d has parity %0d", what, layer, feeder_taken[layer].layer_parity
            ));
    end
    check(handover_cycles.size() == layers, $sformatf(
          "%s: %0d handovers, expected %0d", what, handover_cycles.size(), layers));
    expect_record(first_record, RECORD_COMPLETION, FAULT_NONE, job,
                  (flow_ring_index + descriptors - 1) % 65536, 0, descriptors);
    flow_ring_index += descriptors;
  endtask

  function automatic string relative(longint cycles[$], longint start);
    string text;
    text = "";
    foreach (cycles[index]) text = {text, $sformatf(" %0d", cycles[index] - start)};
    return text;
  endfunction

  // Hold the feeders off while four layers are validated and handed over, then release them at
  // every cycle from three before to three after each handover that can meet the copy or take
  // of the layer ahead
  task automatic handover_sweep_case();
    longint start;
    longint reference[$];
    int before_release;
    own_copy_starts = 0;
    held_job(4, 1'b0, 400, "held feeders", start);
    reference = handover_cycles;
    foreach (reference[index]) reference[index] -= start;
    before_release = 0;
    foreach (commit_cycles[index]) begin
      if (commit_cycles[index] - start < 400) before_release++;
    end
    $display("tb_hn_cmd_flow: held feeders, commits at%s, handovers at%s, takes at%s", relative(
             commit_cycles, start), relative(handover_cycles, start), relative(feeder_take_cycles,
                                                                               start));
    check(before_release >= 3, $sformatf(
          "the third layer is validated while the first waits for the feeders (%0d commits)",
          before_release
          ));
    for (int layer = 1; layer < reference.size(); layer++) begin
      if (reference[layer] >= 400) continue;
      for (int offset = -3; offset <= 3; offset++) begin
        held_job(4, 1'b0, reference[layer] + longint'(offset), $sformatf(
                 "release at handover %0d offset %0d", layer, offset), start);
        $display("tb_hn_cmd_flow: release at handover %0d offset %0d: handovers at%s, takes at%s",
                 layer, offset, relative(handover_cycles, start), relative(
                 feeder_take_cycles, start));
      end
    end
    held_job(4, 1'b0, 400, "held feeders, transfer-only descriptor behind the first layer", start,
             1'b1);
    $display(
        "tb_hn_cmd_flow: with a transfer-only descriptor, commits at%s, handovers at%s, takes at%s",
        relative(commit_cycles, start), relative(handover_cycles, start), relative(
        feeder_take_cycles, start));
    $display("tb_hn_cmd_flow: %0d compute starts in the cycle in which their own layer was copied",
             own_copy_starts);
    check(own_copy_starts > 0, "no compute start in the cycle in which its own layer was copied");
    feeder_ready_from = 0;
  endtask

  // Chain layers, each reading the rows the layer before it wrote, so that each compute start
  // waits for the drain of the layer before it. Sweep the drain time until a compute start
  // falls in the cycle after a younger layer's commit, in which that layer is copied into the
  // feeder queue, and check that every layer still reaches the feeders once, in order.
  task automatic handover_in_copy_case();
    localparam int Layers = 6;
    int met_delay;
    met_delay = -1;
    for (int delay = 20; delay <= 140 && met_delay < 0; delay++) begin
      int first_record;
      int job;
      longint start;
      first_record = records.size();
      job = int'(records[first_record-1].job) + 1;
      for (int layer = 0; layer < Layers; layer++) begin
        put_desc((flow_ring_index + layer) % 16, chain_layer_desc(layer));
      end
      feeder_taken.delete();
      handover_cycles.delete();
      commit_cycles.delete();
      post_delay = longint'(delay);
      @(negedge clk);
      start = cycle;
      ring(flow_ring_index + Layers);
      wait_idle();
      check(feeder_taken.size() == Layers && handover_cycles.size() == Layers, $sformatf(
            "drain after %0d cycles: %0d feeder takes and %0d compute starts, expected %0d",
            delay,
            feeder_taken.size(),
            handover_cycles.size(),
            Layers
            ));
      for (int layer = 0; layer < feeder_taken.size(); layer++) begin
        int row;
        row = (layer == 0) ? 0 : 200 + 20 * (layer - 1);
        check(int'(feeder_taken[layer].input_region.base_row) == row, $sformatf(
              "drain after %0d cycles: take %0d reads rows from %0d, expected %0d",
              delay,
              layer,
              feeder_taken[layer].input_region.base_row,
              row
              ));
      end
      expect_record(first_record, RECORD_COMPLETION, FAULT_NONE, job,
                    (flow_ring_index + Layers - 1) % 65536, 0, Layers);
      foreach (handover_cycles[handover]) begin
        foreach (commit_cycles[commit]) begin
          if (handover_cycles[handover] == commit_cycles[commit] + 1) met_delay = delay;
        end
      end
      if (met_delay >= 0) begin
        $display("tb_hn_cmd_flow: drains of %0d cycles, commits at%s, compute starts at%s", delay,
                 relative(commit_cycles, start), relative(handover_cycles, start));
      end
      flow_ring_index += Layers;
    end
    post_delay = 60;
    $display("tb_hn_cmd_flow: compute start in the cycle of a copy with drains of %0d cycles",
             met_delay);
    check(met_delay >= 0, "no compute start fell in the cycle of a copy into the feeder queue");
  endtask

  // Loads of later layers into the same input rows wait until the feeders have read the layer
  // ahead, even though those layers are validated long before its compute starts
  task automatic shared_input_case();
    longint start;
    longint loads [$];
    held_job(3, 1'b1, 300, "shared input rows", start);
    foreach (issued[index]) begin
      if (issued[index].is_read && (issued[index].kind == int'(DMA_READ_TILE)) &&
          (issued[index].address >= 64'h3_0000) && (issued[index].address < 64'h3_4000)) begin
        loads.push_back(issued[index].cycle);
      end
    end
    $display("tb_hn_cmd_flow: shared input rows, commits at%s, input loads at%s, takes at%s",
             relative(commit_cycles, start), relative(loads, start), relative(feeder_take_cycles,
                                                                              start));
    check(loads.size() == 3, $sformatf("%0d input loads, expected 3", loads.size()));
    for (int layer = 1; layer < loads.size() && layer <= feeder_take_cycles.size(); layer++) begin
      check(loads[layer] > feeder_take_cycles[layer-1] + 30, $sformatf(
            "input load of layer %0d at %0d waits for the feeders to finish layer %0d at %0d",
            layer,
            loads[layer] - start,
            layer - 1,
            feeder_take_cycles[layer-1] + 30 - start
            ));
    end
    feeder_ready_from = 0;
  endtask

  // Abort while committed layers wait for the feeders, then check that the next job starts
  // from an empty queue with parity 0
  task automatic abort_held_case(int offset);
    longint start;
    int first_record;
    for (int layer = 0; layer < 4; layer++) begin
      put_desc((flow_ring_index + layer) % 16, flow_desc(layer, 1'b0));
    end
    feeder_taken.delete();
    commit_cycles.delete();
    first_record = records.size();
    @(negedge clk);
    start = cycle;
    feeder_ready_from = 64'h7fff_ffff;
    ring(flow_ring_index + 4);
    while (commit_cycles.size() < 2) @(negedge clk);
    repeat (offset) @(negedge clk);
    pulse_abort();
    wait_idle();
    check(
        (records.size() == first_record + 1) &&
              (records[first_record].kind == RECORD_FAULT) &&
              (records[first_record].code == FAULT_ABORT),
        $sformatf("abort %0d cycles after the second commit writes an abort record", offset));
    check(feeder_taken.size() == 0, "no layer reaches the held feeders before the abort");
    flow_ring_index += 4;
    held_job(2, 1'b0, 0, $sformatf("job after the abort at %0d", offset), start);
    check((feeder_taken.size() > 0) && (feeder_taken[0].layer_parity == 1'b0),
          "the first layer after the abort has parity 0");
  endtask

  // Answer one command of a single-descriptor job with an error response, and check the fault
  // record, its 40-bit burst address and the next job
  task automatic response_fault_case(string what, desc_bits_t bits, bit on_read, longint address,
                                     axi_resp_e resp, hn_fault_code_e code);
    int first_record;
    int job;
    longint burst;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    burst = address + 'h100;
    put_desc(flow_ring_index % 16, bits);
    put_desc((flow_ring_index + 1) % 16, compute_desc(0, 1, 64'h2_0000));
    if (on_read) begin
      error_address   = address;
      read_error_resp = resp;
    end else begin
      write_error_address = address;
      write_error_resp = resp;
    end
    ring(flow_ring_index + 1);
    wait_idle();
    error_address = -1;
    write_error_address = -1;
    expect_record(first_record, RECORD_FAULT, code, job, flow_ring_index % 65536, int'(burst[31:0]),
                  0);
    if (records.size() > first_record) begin
      check(records[first_record].detail_hi == 32'(burst[39:32]), $sformatf(
            "%s: detail_hi %0h, expected %0h", what, records[first_record].detail_hi, burst[39:32]
            ));
    end

    // The next job runs normally
    ring(flow_ring_index + 2);
    wait_idle();
    expect_record(first_record + 1, RECORD_COMPLETION, FAULT_NONE, job + 1,
                  (flow_ring_index + 1) % 65536, 0, 1);
    flow_ring_index += 2;
  endtask

  // Plan one report of a unit, sent offset cycles after the index-th event of the trigger
  function automatic ecc_plan_t ecc_report(int source, ecc_trigger_e trigger, longint index,
                                           int offset, int parity_of, int bank, int row);
    ecc_plan_t plan;
    plan.source = source;
    plan.trigger = trigger;
    plan.index = index;
    plan.offset = longint'(offset);
    plan.parity_of = parity_of;
    plan.location.bank = GB_BANK_W'(bank);
    plan.location.row = GB_ROW_W'(row);
    plan.sent = -1;
    return plan;
  endfunction

  // Detail word of a FAULT_GB_ECC record: row in bits 10:0, bank in bits 18:16
  function automatic int ecc_detail(int bank, int row);
    return (row & 'h7FF) | ((bank & 7) << 16);
  endfunction

  function automatic longint first_after(longint cycles[$], longint after);
    foreach (cycles[index]) begin
      if (cycles[index] > after) return cycles[index];
    end
    return -1;
  endfunction

  // Run a job of compute layers with the planned reports, and expect a FAULT_GB_ECC record for
  // fault_layer with the location of the first report, or a completion when fault_layer is -1.
  // The next job, a single layer, must complete.
  task automatic ecc_job(string what, int layers, int fault_layer);
    int first_record;
    int job;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    for (int layer = 0; layer < layers; layer++) begin
      put_desc((flow_ring_index + layer) % 16, flow_desc(layer, 1'b0));
    end
    put_desc((flow_ring_index + layers) % 16, flow_desc(0, 1'b0));
    for (int source = 0; source < hn_cmd_pkg::ECC_SOURCES; source++) begin
      ecc_take_cycles[source].delete();
      ecc_take_parity[source].delete();
      ecc_done_cycles[source].delete();
    end
    retire_cycles.delete();
    flush_cycle = -1;
    ring(flow_ring_index + layers);
    wait_idle();
    foreach (ecc_plans[index]) begin
      check(ecc_plans[index].sent >= 0, $sformatf("%s: report %0d sent", what, index));
    end
    if (fault_layer >= 0) begin
      expect_record(first_record, RECORD_FAULT, FAULT_GB_ECC, job,
                    (flow_ring_index + fault_layer) % 65536, ecc_detail(
                    int'(ecc_plans[0].location.bank), int'(ecc_plans[0].location.row)),
                    fault_layer);
      if (records.size() > first_record) begin
        check(records[first_record].detail_hi == 0, $sformatf(
              "%s: detail_hi %0h", what, records[first_record].detail_hi));
      end
      check(records.size() == first_record + 1, $sformatf(
            "%s: %0d records, expected 1", what, records.size() - first_record));
    end else begin
      expect_record(first_record, RECORD_COMPLETION, FAULT_NONE, job,
                    (flow_ring_index + layers - 1) % 65536, 0, layers);
    end
    flow_ring_index += layers;
    ecc_plans.delete();

    // The next job runs normally
    first_record = records.size();
    ring(flow_ring_index + 1);
    wait_idle();
    expect_record(first_record, RECORD_COMPLETION, FAULT_NONE, job + 1, flow_ring_index % 65536, 0,
                  1);
    flow_ring_index += 1;
  endtask

  // Charge reports of every unit to the descriptor that owns the layer of the reported parity
  task automatic ecc_unit_cases();
    longint sent;
    int unit;
    hold_two = 1;
    feeder_delay = 80;
    post_delay = 120;

    $display("tb_hn_cmd_flow: feeder report while the layer feeds");
    unit = hn_cmd_pkg::ECC_FEEDER;
    ecc_plans.push_back(ecc_report(unit, AT_TAKE, 0, 5, 0, 3, 1000));
    ecc_job("feeder report while feeding", 2, 0);

    $display("tb_hn_cmd_flow: feeder report in the cycle of the feeders' layer end");
    ecc_plans.push_back(ecc_report(unit, AT_DONE, 1, 0, 1, 7, 2047));
    ecc_job("feeder report in the done cycle", 2, 1);

    $display("tb_hn_cmd_flow: feeder report for the older of two layers in the feeders");
    ecc_plans.push_back(ecc_report(unit, AT_TAKE, 1, 2, 0, 1, 5));
    ecc_job("feeder report for the older layer", 2, 0);
    sent = ecc_take_cycles[unit][1] + 2;
    check((ecc_done_cycles[unit].size() == 0) || (ecc_done_cycles[unit][0] > sent),
          "feeders still held the older layer at the report");

    $display("tb_hn_cmd_flow: feeder report two cycles after the layer end, next layer held");
    ecc_plans.push_back(ecc_report(unit, AT_DONE, 0, 2, 0, 2, 321));
    ecc_job("feeder report after the layer end", 2, 0);
    check(
        (ecc_take_cycles[unit].size() > 1) &&
              (ecc_take_cycles[unit][1] < ecc_done_cycles[unit][0] + 2),
        "feeders held the next layer at the late report");

    $display("tb_hn_cmd_flow: psum report three cycles after its layer end, next layer held");
    unit = hn_cmd_pkg::ECC_PSUM;
    psum_delay = 100;
    ecc_plans.push_back(ecc_report(unit, AT_DONE, 0, 3, 0, 4, 777));
    ecc_job("psum report after the layer end", 2, 0);
    check(
        (ecc_take_cycles[unit].size() > 1) &&
              (ecc_take_cycles[unit][1] < ecc_done_cycles[unit][0] + 3),
        "psum unit held the next layer at the late report");

    $display("tb_hn_cmd_flow: psum report for the younger of two layers");
    ecc_plans.push_back(ecc_report(unit, AT_TAKE, 1, 2, 1, 6, 1500));
    ecc_job("psum report for the younger layer", 2, 1);
    check(
        (ecc_done_cycles[unit].size() == 0) ||
              (ecc_done_cycles[unit][0] > ecc_take_cycles[unit][1] + 2),
        "psum unit still held the older layer at the report");

    $display("tb_hn_cmd_flow: psum report in the cycle of its layer end");
    ecc_plans.push_back(ecc_report(unit, AT_DONE, 1, 0, 1, 0, 12));
    ecc_job("psum report in the done cycle", 2, 1);
    psum_delay = 1;

    $display("tb_hn_cmd_flow: post-processing report in the cycle of its layer end");
    unit = hn_cmd_pkg::ECC_POST;
    ecc_plans.push_back(ecc_report(unit, AT_DONE, 1, 0, 1, 5, 640));
    ecc_job("post report in the done cycle", 2, 1);

    $display("tb_hn_cmd_flow: post-processing report for the older of two layers");
    ecc_plans.push_back(ecc_report(unit, AT_TAKE, 1, 2, 0, 3, 64));
    ecc_job("post report for the older layer", 2, 0);
    check(
        (ecc_done_cycles[unit].size() == 0) ||
              (ecc_done_cycles[unit][0] > ecc_take_cycles[unit][1] + 2),
        "post-processing still held the older layer at the report");

    $display("tb_hn_cmd_flow: post-processing report for the younger of two layers");
    ecc_plans.push_back(ecc_report(unit, AT_TAKE, 1, 3, 1, 1, 99));
    ecc_job("post report for the younger layer", 2, 1);

    // The owner of a retired layer is gone, so the report charges nothing and the layer of the
    // other parity, still in the unit, completes
    $display("tb_hn_cmd_flow: post-processing report for a layer that retired");
    ecc_plans.push_back(ecc_report(unit, AT_RETIRE, 0, 1, 0, 2, 200));
    ecc_job("post report after the retire", 2, -1);
    sent = (retire_cycles.size() > 0) ? retire_cycles[0] + 1 : -1;
    check((ecc_done_cycles[unit].size() > 1) && (ecc_done_cycles[unit][1] > sent),
          "post-processing still held the younger layer at the report");

    $display("tb_hn_cmd_flow: reports of every unit while nothing runs");
    @(negedge clk);
    for (int source = 0; source < hn_cmd_pkg::ECC_SOURCES; source++) begin
      ecc_plans.push_back(
          ecc_report(source, AT_CYCLE, cycle + 2 + longint'(source), 0, -1 - (source % 2), 1, 1));
    end
    repeat (8) @(negedge clk);
    check(status.idle && !u_dut.fault_active, "idle after reports with no layer");
    ecc_job("one layer after reports with no layer", 1, -1);

    hold_two = 0;
    feeder_delay = 30;
    post_delay = 60;
  endtask

  // A store burst that read an uncorrectable word is charged to the store's descriptor, and its
  // ECC flag takes precedence over the write response
  task automatic ecc_store_case(string what, desc_bits_t bits, longint address, axi_resp_e resp,
                                int bank, int row);
    int first_record;
    int job;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    put_desc(flow_ring_index % 16, bits);
    put_desc((flow_ring_index + 1) % 16, compute_desc(0, 1, 64'h2_0000));
    ecc_store_address = address;
    ecc_store_location.bank = GB_BANK_W'(bank);
    ecc_store_location.row = GB_ROW_W'(row);
    ecc_store_resp = resp;
    ring(flow_ring_index + 1);
    wait_idle();
    ecc_store_address = -1;
    expect_record(first_record, RECORD_FAULT, FAULT_GB_ECC, job, flow_ring_index % 65536,
                  ecc_detail(bank, row), 0);
    if (records.size() > first_record) begin
      check(records[first_record].detail_hi == 0, $sformatf(
            "%s: detail_hi %0h", what, records[first_record].detail_hi));
    end
    ring(flow_ring_index + 2);
    wait_idle();
    expect_record(first_record + 1, RECORD_COMPLETION, FAULT_NONE, job + 1,
                  (flow_ring_index + 1) % 65536, 0, 1);
    flow_ring_index += 2;
  endtask

  // Reports of every unit during the fault sequence of a failing load are ignored
  task automatic ecc_in_fault_case();
    int first_record;
    int job;
    longint burst;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    burst = 64'h3_0000 + 'h100;
    for (int layer = 0; layer < 2; layer++) begin
      put_desc((flow_ring_index + layer) % 16, flow_desc(layer, 1'b0));
    end
    put_desc((flow_ring_index + 2) % 16, flow_desc(0, 1'b0));
    flush_cycle = -1;
    for (int source = 0; source < hn_cmd_pkg::ECC_SOURCES; source++) begin
      ecc_plans.push_back(ecc_report(source, AT_FLUSH, 0, 2 + source, -1, 4, 4));
      ecc_plans.push_back(ecc_report(source, AT_FLUSH, 0, 20 + source, -2, 4, 4));
    end
    error_address   = 64'h3_0000;
    read_error_resp = AXI_RESP_SLVERR;
    ring(flow_ring_index + 2);
    wait_idle();
    error_address = -1;
    foreach (ecc_plans[index]) begin
      check(ecc_plans[index].sent >= 0, $sformatf("report %0d in the fault sequence sent", index));
    end
    ecc_plans.delete();
    expect_record(first_record, RECORD_FAULT, FAULT_READ_SLVERR, job, flow_ring_index % 65536,
                  int'(burst[31:0]), 0);
    check(records.size() == first_record + 1, "one record for a failing load with reports");
    ring(flow_ring_index + 3);
    wait_idle();
    expect_record(first_record + 1, RECORD_COMPLETION, FAULT_NONE, job + 1,
                  (flow_ring_index + 2) % 65536, 0, 1);
    flow_ring_index += 3;
  endtask

  // Store-only step that writes its own memory area
  function automatic desc_bits_t store_at_desc(longint address, bit record);
    desc_bits_t bits;
    hn_xfer_t   store;
    bits = store_desc(record);
    store = bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8];
    store.address = 64'(address);
    bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8] = store;
    return bits;
  endfunction

  // Cycle of the first read or write of a kind to an address, or -1
  function automatic longint first_issue(bit is_read, int kind, longint address);
    foreach (issued[index]) begin
      if ((issued[index].is_read == is_read) && (issued[index].kind == kind) &&
          (issued[index].address == address)) begin
        return issued[index].cycle;
      end
    end
    return -1;
  endfunction

  function automatic longint first_write(int kind, longint address);
    return first_issue(1'b0, kind, address);
  endfunction

  // Cycle of the write response of the record of a ring index, or -1
  function automatic longint record_answer(int ring_index);
    foreach (answered[index]) begin
      if (!answered[index].is_read && (answered[index].kind == int'(DMA_WRITE_RECORD)) &&
          (answered[index].ring_index == ring_index)) begin
        return answered[index].cycle;
      end
    end
    return -1;
  endfunction

  function automatic longint ring_address_of(int index);
    int offset;
    offset = (index % 16) * DESC_BYTES;
    return RingBase + longint'(offset);
  endfunction

  // Ring without consuming records, so that a full completion queue stays full
  task automatic ring_keeping_records(int tail);
    @(negedge clk);
    doorbell_valid = 1'b1;
    doorbell_tail  = RING_INDEX_W'(tail);
    @(negedge clk);
    doorbell_valid = 1'b0;
  endtask

  // Consume each record as it arrives until the block is idle
  task automatic consume_until_idle();
    repeat (5) @(negedge clk);
    while (!status.idle) begin
      ring_cfg.cq_head = status.cq_tail;
      @(negedge clk);
    end
    ring_cfg.cq_head = status.cq_tail;
  endtask

  // Change the completion queue size while the block is idle and the ring is disabled
  task automatic set_cq_size(int size);
    wait_idle();
    ring_cfg.enable = 1'b0;
    @(negedge clk);
    ring_cfg.cq_size = 16'(size);
    ring_cfg.cq_head = status.cq_tail;
    repeat (2) @(negedge clk);
    ring_cfg.enable = 1'b1;
  endtask

  // With a completion queue of one record, filled and not consumed, a job of two stores leaves
  // its first record waiting for room. The second store must wait for that record's response.
  task automatic record_hold_case();
    int first_record;
    int job;
    int records_issued;
    longint store_first;
    longint store_second;
    longint record_done;
    store_first  = 64'h7_a000;
    store_second = 64'h7_c000;
    set_cq_size(1);

    // Fill the queue with the record of a one-step job
    put_desc(flow_ring_index % 16, store_desc(0));
    ring(flow_ring_index + 1);
    wait_idle();
    check(status.cq_tail - ring_cfg.cq_head == 16'd1, "completion queue full");

    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    issued.delete();
    answered.delete();
    put_desc((flow_ring_index + 1) % 16, store_at_desc(store_first, 1));
    put_desc((flow_ring_index + 2) % 16, store_at_desc(store_second, 0));
    ring_keeping_records(flow_ring_index + 3);
    repeat (3000) @(negedge clk);
    records_issued = 0;
    foreach (issued[index]) begin
      if (!issued[index].is_read && (issued[index].kind == int'(DMA_WRITE_RECORD))) begin
        records_issued++;
      end
    end
    $display("tb_hn_cmd_flow: queue full for 3000 cycles: first store at %0d, second store at %0d",
             first_write(int'(DMA_WRITE_TILE), store_first), first_write(int'(DMA_WRITE_TILE),
                                                                         store_second));
    check(first_write(int'(DMA_WRITE_TILE), store_first) >= 0, "first store written");
    check(first_write(int'(DMA_WRITE_TILE), store_second) < 0,
          "no second store while the first record waits for room");
    check(records_issued == 0, $sformatf("%0d records written into a full queue", records_issued));
    check(!status.idle, "block held by the full queue");

    // Free each entry as software would
    consume_until_idle();
    record_done  = record_answer((flow_ring_index + 1) % 65536);
    store_second = first_write(int'(DMA_WRITE_TILE), store_second);
    $display("tb_hn_cmd_flow: first record answered at %0d, second store at %0d", record_done,
             store_second);
    check((record_done >= 0) && (store_second > record_done), $sformatf(
          "second store at %0d after the first record's response at %0d", store_second, record_done
          ));
    expect_record(first_record, RECORD_COMPLETION, FAULT_NONE, job, (flow_ring_index + 1) % 65536,
                  0, 1);
    expect_record(first_record + 1, RECORD_COMPLETION, FAULT_NONE, job,
                  (flow_ring_index + 2) % 65536, 0, 2);
    set_cq_size(16);
    flow_ring_index += 3;
  endtask

  // With write responses 300 cycles late, every store and semaphore write of a descriptor waits
  // for the response of each older record
  task automatic record_order_case();
    longint saved_latency;
    longint address[3];
    longint signal_address;
    longint record_done[2];
    longint store_issue[3];
    longint signal_issue;
    int first_record;
    int job;
    saved_latency = Latency;
    Latency = 300;
    address = '{64'h7_a000, 64'h7_b000, 64'h7_c000};
    signal_address = 64'h5_0300;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    issued.delete();
    answered.delete();
    put_desc(flow_ring_index % 16, store_at_desc(address[0], 1));
    put_desc((flow_ring_index + 1) % 16, sem_signal_desc(address[1], signal_address, 32'h5151));
    put_desc((flow_ring_index + 2) % 16, store_at_desc(address[2], 0));
    ring(flow_ring_index + 3);
    wait_idle();
    Latency = saved_latency;
    for (int step = 0; step < 3; step++) begin
      store_issue[step] = first_write(int'(DMA_WRITE_TILE), address[step]);
    end
    for (int step = 0; step < 2; step++) begin
      record_done[step] = record_answer((flow_ring_index + step) % 65536);
    end
    signal_issue = first_write(int'(DMA_WRITE_SEM), signal_address);
    $display("tb_hn_cmd_flow: stores at %0d %0d %0d, signal at %0d, records answered at %0d %0d",
             store_issue[0], store_issue[1], store_issue[2], signal_issue, record_done[0],
             record_done[1]);
    check((record_done[0] >= 0) && (store_issue[1] > record_done[0]), $sformatf(
          "store of step 1 at %0d after the record of step 0 at %0d", store_issue[1], record_done[0]
          ));
    check((record_done[0] >= 0) && (signal_issue > record_done[0]), $sformatf(
          "signal of step 1 at %0d after the record of step 0 at %0d", signal_issue, record_done[0]
          ));
    check((record_done[1] >= 0) && (store_issue[2] > record_done[1]), $sformatf(
          "store of step 2 at %0d after the record of step 1 at %0d", store_issue[2], record_done[1]
          ));
    for (int step = 0; step < 3; step++) begin
      expect_record(first_record + step, RECORD_COMPLETION, FAULT_NONE, job,
                    (flow_ring_index + step) % 65536, 0, step + 1);
    end
    flow_ring_index += 3;
  endtask

  // Ring one descriptor whose ring read pauses before beat 56, so that its verdict comes before
  // the read's answer, with an error on the ring read, on the weight read, or on both. Check the
  // record, that no load left, and the next job.
  task automatic fetch_error_case(string what, desc_bits_t bits, bit fetch_fails, bit weights_fail,
                                  longint offset, axi_resp_e resp, hn_fault_code_e code,
                                  longint detail);
    int first_record;
    int job;
    longint ring_address;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    ring_address = ring_address_of(flow_ring_index);
    put_desc(flow_ring_index % 16, bits);
    put_desc((flow_ring_index + 1) % 16, compute_desc(0, 1, 64'h2_0000));
    error_address = fetch_fails ? ring_address : -1;
    second_error_address = weights_fail ? 64'h4_0000 : -1;
    error_offset = offset;
    read_error_resp = resp;
    desc_gap_beat = 56;
    desc_gap_cycles = 100;
    verdict_cycle = -1;
    desc_pause_end = -1;
    issued.delete();
    ring(flow_ring_index + 1);
    wait_idle();
    error_address = -1;
    second_error_address = -1;
    error_offset = 'h100;
    desc_gap_beat = -1;
    $display("tb_hn_cmd_flow: %s: verdict at %0d, ring read paused until %0d", what, verdict_cycle,
             desc_pause_end);
    check((verdict_cycle >= 0) && (verdict_cycle < desc_pause_end), $sformatf(
          "%s: verdict before the answer", what));
    check(count_issued(1, int'(DMA_READ_TILE), 64'h2_0000) == 0, $sformatf(
          "%s: no load of the faulted descriptor", what));
    expect_record(first_record, RECORD_FAULT, code, job, flow_ring_index % 65536,
                  int'(detail[31:0]), 0);
    if (records.size() > first_record) begin
      check(records[first_record].detail_hi == 32'(detail[39:32]), $sformatf(
            "%s: detail_hi %0h, expected %0h", what, records[first_record].detail_hi, detail[39:32]
            ));
    end

    // The next job runs normally
    ring(flow_ring_index + 2);
    wait_idle();
    expect_record(first_record + 1, RECORD_COMPLETION, FAULT_NONE, job + 1,
                  (flow_ring_index + 1) % 65536, 0, 1);
    flow_ring_index += 2;
  endtask

  task automatic fetch_error_cases();
    desc_bits_t garbage;
    longint ring_address;
    garbage = {(DESC_BYTES / 4) {32'h5a3c_96e1}};
    for (int burst = 0; burst < 4; burst++) begin
      ring_address = ring_address_of(flow_ring_index);
      fetch_error_case($sformatf("garbage with SLVERR on burst %0d", burst), garbage, 1, 0,
                       'h100 * burst, AXI_RESP_SLVERR, FAULT_READ_SLVERR,
                       ring_address + 'h100 * burst);
    end
    ring_address = ring_address_of(flow_ring_index);
    fetch_error_case("garbage with DECERR on burst 0", garbage, 1, 0, 0, AXI_RESP_DECERR,
                     FAULT_READ_DECERR, ring_address);
    ring_address = ring_address_of(flow_ring_index);
    fetch_error_case("legal layer with SLVERR on burst 3", compute_desc(0, 1, 64'h2_0000), 1, 0,
                     'h300, AXI_RESP_SLVERR, FAULT_READ_SLVERR, ring_address + 'h300);
    fetch_error_case("illegal layer answered OKAY", compute_desc(0, 1, 64'h2_0000, 1), 0, 0, 'h100,
                     AXI_RESP_SLVERR, FAULT_ILLEGAL_DESC, longint'(FIELD_FEEDER));
    ring_address = ring_address_of(flow_ring_index);
    fetch_error_case("legal layer with SLVERR on the ring read and the weight read", compute_desc(
                     0, 1, 64'h2_0000), 1, 1, 'h100, AXI_RESP_SLVERR, FAULT_READ_SLVERR,
                     ring_address + 'h100);
    fetch_error_case("illegal layer answered OKAY with SLVERR on the weight read", compute_desc(
                     0, 1, 64'h2_0000, 1), 0, 1, 'h100, AXI_RESP_SLVERR, FAULT_ILLEGAL_DESC,
                     longint'(FIELD_FEEDER));
    fetch_error_case("legal layer answered OKAY with SLVERR on the weight read", compute_desc(
                     0, 1, 64'h2_0000), 0, 1, 'h100, AXI_RESP_SLVERR, FAULT_READ_SLVERR,
                     64'h4_0100);
  endtask

  // Transfer-only step that loads 16 words and writes no memory
  function automatic desc_bits_t load_only_desc(bit record);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    bits = spill_overwrite_desc();
    flags = bits[DESC_OFF_FLAGS*8+:32];
    flags.record = record;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    return bits;
  endfunction

  // Transfer-only step that loads 16 words and stores a region to its own area
  function automatic desc_bits_t load_store_desc(longint address);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    bits = store_at_desc(address, 0);
    flags = bits[DESC_OFF_FLAGS*8+:32];
    flags.load_input = 1'b1;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    bits[DESC_OFF_XFER_INPUT*8+:DESC_XFER_BYTES*8] =
        xfer(64'h2_8000, region(0, 3, 300, 8), 8, 4, 4);
    return bits;
  endfunction

  // Move the pause of the ring read against the verdict of an illegal layer, so that the verdict
  // comes before, in the same cycle as and after the OKAY answer
  task automatic verdict_answer_sweep_case();
    int verdict_first;
    int together;
    int answer_first;
    int first_record;
    int job;
    verdict_first = 0;
    together = 0;
    answer_first = 0;
    for (int gap = 0; gap < 48; gap += 2) begin
      first_record = records.size();
      job = int'(records[first_record-1].job) + 1;
      put_desc(flow_ring_index % 16, compute_desc(0, 1, 64'h2_0000, 1));
      desc_gap_beat = 56;
      desc_gap_cycles = longint'(gap);
      verdict_cycle = -1;
      answer_cycle = -1;
      ring(flow_ring_index + 1);
      wait_idle();
      desc_gap_beat = -1;
      if ((verdict_cycle >= 0) && (answer_cycle >= 0)) begin
        if (verdict_cycle < answer_cycle) verdict_first++;
        else if (verdict_cycle == answer_cycle) together++;
        else answer_first++;
      end
      expect_record(first_record, RECORD_FAULT, FAULT_ILLEGAL_DESC, job, flow_ring_index % 65536,
                    int'(FIELD_FEEDER), 0);
      flow_ring_index += 1;
    end
    $display("tb_hn_cmd_flow: verdicts before the answer %0d, with it %0d, after it %0d",
             verdict_first, together, answer_first);
    check((verdict_first > 0) && (together > 0) && (answer_first > 0),
          "verdicts before, with and after the answer all seen");
  endtask

  // An illegal verdict that waits for its answer when an older store fails must not fault the
  // next job's descriptor in the same slot
  task automatic stale_verdict_case();
    int first_record;
    int job;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    put_desc(flow_ring_index % 16, store_at_desc(64'h7_e000, 0));
    put_desc((flow_ring_index + 1) % 16, compute_desc(0, 1, 64'h2_0000, 1));
    for (int step = 2; step < 6; step++) begin
      put_desc((flow_ring_index + step) % 16, store_at_desc(64'h7_a000 + 64'h400 * step, 0));
    end
    write_error_address = 64'h7_e000;
    write_error_resp = AXI_RESP_SLVERR;
    desc_gap_beat = 56;
    desc_gap_cycles = 100;
    ring(flow_ring_index + 2);
    wait_idle();
    desc_gap_beat = -1;
    write_error_address = -1;
    expect_record(first_record, RECORD_FAULT, FAULT_WRITE_SLVERR, job, flow_ring_index % 65536,
                  32'h7_e100, 0);
    check(records.size() == first_record + 1, "one record for the failing store");
    ring(flow_ring_index + 6);
    wait_idle();
    expect_record(first_record + 1, RECORD_COMPLETION, FAULT_NONE, job + 1,
                  (flow_ring_index + 5) % 65536, 0, 4);
    check(records.size() == first_record + 2, "next job completes with one record");
    flow_ring_index += 6;
  endtask

  // Two completion records fill the record queue behind a full completion queue, and a fault of
  // the next job then needs a third entry. The fault record follows once software frees entries.
  task automatic fault_behind_records_case(bit with_abort);
    int first_record;
    int job;
    set_cq_size(1);
    put_desc(flow_ring_index % 16, store_desc(0));
    ring(flow_ring_index + 1);
    wait_idle();
    flow_ring_index += 1;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    put_desc(flow_ring_index % 16, load_only_desc(1));
    put_desc((flow_ring_index + 1) % 16, load_only_desc(0));
    put_desc((flow_ring_index + 2) % 16, store_desc(0));
    if (!with_abort) begin
      error_address   = ring_address_of(flow_ring_index + 2);
      read_error_resp = AXI_RESP_SLVERR;
      error_offset    = 'h100;
    end
    ring_keeping_records(flow_ring_index + 2);
    ring_keeping_records(flow_ring_index + 3);
    repeat (1000) @(negedge clk);
    if (with_abort) begin
      pulse_abort();
      repeat (1000) @(negedge clk);
    end
    check(!status.idle, "block held by the full queue");
    consume_until_idle();
    error_address = -1;
    expect_record(first_record, RECORD_COMPLETION, FAULT_NONE, job, flow_ring_index % 65536, 0, 1);
    expect_record(first_record + 1, RECORD_COMPLETION, FAULT_NONE, job,
                  (flow_ring_index + 1) % 65536, 0, 2);
    if (with_abort) begin
      expect_record(first_record + 2, RECORD_FAULT, FAULT_ABORT, job + 1,
                    (flow_ring_index + 2) % 65536, 0, 0);
    end else begin
      expect_record(first_record + 2, RECORD_FAULT, FAULT_READ_SLVERR, job + 1,
                    (flow_ring_index + 2) % 65536, int'(ring_address_of(flow_ring_index + 2
                    ) + 'h100), 0);
    end
    set_cq_size(16);
    flow_ring_index += 3;
  endtask

  // A store that waits behind a record held by a full queue, with a younger illegal descriptor
  // whose fault waits for the store. Freeing an entry lets the record, the store and then the
  // fault sequence run.
  task automatic store_behind_record_fault_case();
    int first_record;
    int job;
    longint record_done;
    longint store_issue;
    set_cq_size(1);
    put_desc(flow_ring_index % 16, store_desc(0));
    ring(flow_ring_index + 1);
    wait_idle();
    flow_ring_index += 1;
    first_record = records.size();
    job = int'(records[first_record-1].job) + 1;
    issued.delete();
    answered.delete();
    put_desc(flow_ring_index % 16, load_only_desc(1));
    put_desc((flow_ring_index + 1) % 16, load_store_desc(64'h7_d000));
    put_desc((flow_ring_index + 2) % 16, compute_desc(0, 1, 64'h2_0000, 1));
    ring_keeping_records(flow_ring_index + 3);
    repeat (2000) @(negedge clk);
    check(first_write(int'(DMA_WRITE_TILE), 64'h7_d000) < 0,
          "no store while the older record waits for room");
    check(!status.idle, "block held by the full queue");
    consume_until_idle();
    record_done = record_answer(flow_ring_index % 65536);
    store_issue = first_write(int'(DMA_WRITE_TILE), 64'h7_d000);
    check((record_done >= 0) && (store_issue > record_done), $sformatf(
          "store at %0d after the older record's response at %0d", store_issue, record_done));
    expect_record(first_record, RECORD_COMPLETION, FAULT_NONE, job, flow_ring_index % 65536, 0, 1);
    expect_record(first_record + 1, RECORD_FAULT, FAULT_ILLEGAL_DESC, job,
                  (flow_ring_index + 2) % 65536, int'(FIELD_FEEDER), 2);
    set_cq_size(16);
    flow_ring_index += 3;
  endtask

  // Abort pulses swept across the retire of a job's first descriptor with a layer behind it,
  // of a job's last descriptor with a job queued behind it, and of a job's last descriptor alone
  typedef enum int {
    RETIRE_FIRST,
    RETIRE_LAST_QUEUED,
    RETIRE_LAST_ALONE
  } retire_shape_e;

  typedef enum int {
    ABORT_NONE,
    ABORT_RETIRING,
    ABORT_NEXT,
    ABORT_WRONG
  } abort_outcome_e;

  localparam longint AbortLoad = 64'h2_8000;
  localparam longint AbortStoreFirst = 64'h7_e000;
  localparam longint AbortStoreSecond = 64'h7_f000;
  localparam int AbortSweepFirst = -4;
  localparam int AbortSweepLast = 3;

  // Handoffs of the oldest slot, and aborts applied to that slot in its handoff cycle
  longint slot_handoff_cycles[$];
  int aborts_at_handoff;

  always @(posedge clk) begin
    if (rst_n && u_dut.slot_handoff) begin
      slot_handoff_cycles.push_back(cycle);
      if (u_dut.u_phase.abort_apply && !u_dut.u_phase.tail_waiting) aborts_at_handoff++;
    end
  end

  // Load-and-store step with its own store area
  function automatic desc_bits_t abort_step_desc(longint address, bit record);
    desc_bits_t bits;
    hn_desc_flags_t flags;
    bits = load_store_desc(address);
    flags = bits[DESC_OFF_FLAGS*8+:32];
    flags.record = record;
    bits[DESC_OFF_FLAGS*8+:32] = flags;
    return bits;
  endfunction

  // Records as text, so that a run's records compare with each allowed outcome at once
  function automatic string record_text(hn_record_type_e kind, hn_fault_code_e code, int job,
                                        int ring_index, int descriptors);
    string name;
    name = (kind == RECORD_COMPLETION) ? "completion" : $sformatf("fault %0d", code);
    return $sformatf(
        " [%s job %0d ring %0d descriptors %0d]", name, job % 65536, ring_index % 65536, descriptors
    );
  endfunction

  function automatic string done_text(int job, int ring_index, int descriptors);
    return record_text(RECORD_COMPLETION, FAULT_NONE, job, ring_index, descriptors);
  endfunction

  function automatic string abort_text(int job, int ring_index, int descriptors);
    return record_text(RECORD_FAULT, FAULT_ABORT, job, ring_index, descriptors);
  endfunction

  function automatic string records_from(int first);
    string text;
    text = "";
    for (int number = first; number < records.size(); number++) begin
      text = {
        text,
        record_text(
            records[number].kind,
            records[number].code,
            int'(records[number].job),
            int'(records[number].ring_index),
            int'(records[number].descriptors)
        )
      };
    end
    return text;
  endfunction

  function automatic longint first_read(int kind, longint address);
    return first_issue(1'b1, kind, address);
  endfunction

  function automatic string shape_name(retire_shape_e shape);
    case (shape)
      RETIRE_FIRST: return "first descriptor, layer behind it";
      RETIRE_LAST_QUEUED: return "last descriptor, job queued behind it";
      default: return "last descriptor, no job queued";
    endcase
  endfunction

  // Run one job shape with an abort pulse at the given offset from the retire of its first
  // descriptor (or from its handoff), or with none, and name the outcome from the records. The
  // retire is timed from the first step's store command and the handoff from its load command,
  // by the gap that the run without an abort measures.
  task automatic abort_retire_run(retire_shape_e shape, bit with_abort, int offset, longint gap,
                                  bit at_handoff, output abort_outcome_e outcome,
                                  output longint anchor_cycle, output longint event_cycle);
    string name;
    int first_record;
    int job;
    int index;
    longint start;
    longint pulse_cycle;
    string seen;
    string clean;
    string retiring;
    string next;
    name = shape_name(shape);
    first_record = records.size();
    job = (first_record > 0) ? int'(records[first_record-1].job) + 1 : 0;
    index = flow_ring_index;
    issued.delete();
    retire_cycles.delete();
    slot_handoff_cycles.delete();
    feeder_taken.delete();
    put_desc(index % 16, abort_step_desc(AbortStoreFirst, shape == RETIRE_FIRST));
    if (shape == RETIRE_FIRST) begin
      put_desc((index + 1) % 16, flow_desc(1, 1'b0));
    end else begin
      put_desc((index + 1) % 16, abort_step_desc(AbortStoreSecond, 1'b0));
    end

    // Hold the layer behind the first step in the feeders until well after that step retires
    @(negedge clk);
    start = cycle;
    if (shape == RETIRE_FIRST) begin
      feeder_ready_from = start + 400;
      ring(index + 2);
    end else begin
      ring(index + 1);
      if (shape == RETIRE_LAST_QUEUED) ring(index + 2);
    end

    // Pulse the abort for one cycle, timed from the first step's load or store command
    anchor_cycle = -1;
    while ((anchor_cycle < 0) && (cycle < start + 2000)) begin
      @(negedge clk);
      anchor_cycle = at_handoff ? first_read(int'(DMA_READ_TILE), AbortLoad) :
          first_write(int'(DMA_WRITE_TILE), AbortStoreFirst);
    end
    check(anchor_cycle >= 0, $sformatf("%s: first step's command issued", name));
    if (with_abort && (anchor_cycle >= 0)) begin
      pulse_cycle = anchor_cycle + gap + longint'(offset);
      pulse_abort_at(pulse_cycle, name);
    end
    wait_idle();
    feeder_ready_from = 0;

    // Run the next job after a lone job, which must complete whatever the abort did
    if (shape == RETIRE_LAST_ALONE) begin
      ring(index + 2);
      wait_idle();
    end
    if (at_handoff) begin
      event_cycle = (slot_handoff_cycles.size() > 0) ? slot_handoff_cycles[0] : -1;
    end else begin
      event_cycle = (retire_cycles.size() > 0) ? retire_cycles[0] : -1;
    end

    // Records of a clean run and of the two outcomes that the abort rules allow. With no job
    // left after the retire, the abort is ignored and the run looks clean.
    case (shape)
      RETIRE_FIRST: begin
        clean = {done_text(job, index, 1), done_text(job, index + 1, 2)};
        retiring = abort_text(job, index, 0);
        next = {done_text(job, index, 1), abort_text(job, index + 1, 1)};
      end
      RETIRE_LAST_QUEUED: begin
        clean = {done_text(job, index, 1), done_text(job + 1, index + 1, 1)};
        retiring = {abort_text(job, index, 0), done_text(job + 1, index + 1, 1)};
        next = {done_text(job, index, 1), abort_text(job + 1, index + 1, 0)};
      end
      default: begin
        clean = {done_text(job, index, 1), done_text(job + 1, index + 1, 1)};
        retiring = {abort_text(job, index, 0), done_text(job + 1, index + 1, 1)};
        next = clean;
      end
    endcase

    // Name the outcome
    seen = records_from(first_record);
    if (!with_abort) begin
      outcome = (seen == clean) ? ABORT_NONE : ABORT_WRONG;
    end else if (seen == retiring) begin
      outcome = ABORT_RETIRING;
    end else if (seen == next) begin
      outcome = ABORT_NEXT;
    end else begin
      outcome = ABORT_WRONG;
    end
    if (outcome == ABORT_WRONG) begin
      $display("tb_hn_cmd_flow: %s, offset %0d: records%s", name, offset, seen);
      $display("tb_hn_cmd_flow: %s, offset %0d: allowed%s or%s", name, offset,
               with_abort ? retiring : clean, with_abort ? next : "");
    end
    flow_ring_index += 2;
  endtask

  // Sweep the abort cycle by cycle across the retire of one shape. Every offset must give one of
  // the outcomes that the abort rules allow, the first step aborted before the offsets where the
  // step retires and the next one takes the abort, and the sweep must show both.
  task automatic abort_retire_sweep(retire_shape_e shape);
    string name;
    string next_text;
    string result;
    abort_outcome_e outcome;
    longint store_cycle;
    longint retire_cycle;
    longint gap;
    int aborted;
    int passed_on;
    bit in_order;
    name = shape_name(shape);
    case (shape)
      RETIRE_FIRST: next_text = "it retires, next descriptor aborted";
      RETIRE_LAST_QUEUED: next_text = "it retires, next job aborted";
      default: next_text = "it retires, abort ignored";
    endcase

    // Measure the retire against the store command without an abort
    abort_retire_run(shape, 1'b0, 0, 0, 1'b0, outcome, store_cycle, retire_cycle);
    gap = retire_cycle - store_cycle;
    check(outcome == ABORT_NONE, $sformatf("%s: job completes without an abort", name));
    check((store_cycle >= 0) && (retire_cycle > store_cycle), $sformatf(
          "%s: retire at %0d after the store command at %0d", name, retire_cycle, store_cycle));
    $display("tb_hn_cmd_flow: %s: retire %0d cycles after the store command", name, gap);
    if (shape == RETIRE_FIRST) begin
      check(feeder_taken.size() == 1, "the layer behind the first step ran after the release");
    end

    // Sweep the pulse
    aborted   = 0;
    passed_on = 0;
    in_order  = 1;
    for (int offset = AbortSweepFirst; offset <= AbortSweepLast; offset++) begin
      abort_retire_run(shape, 1'b1, offset, gap, 1'b0, outcome, store_cycle, retire_cycle);
      case (outcome)
        ABORT_RETIRING: result = "retiring descriptor aborted";
        ABORT_NEXT: result = next_text;
        default: result = "records that no rule allows";
      endcase
      $display("tb_hn_cmd_flow: %s, abort at offset %0d: %s", name, offset, result);
      check((outcome == ABORT_RETIRING) || (outcome == ABORT_NEXT), $sformatf(
            "%s, abort at offset %0d from the retire: allowed outcome", name, offset));
      if (outcome == ABORT_RETIRING) begin
        aborted++;
        if (passed_on > 0) in_order = 0;
      end
      if (outcome == ABORT_NEXT) begin
        passed_on++;
        check(retire_cycle == store_cycle + gap, $sformatf(
              "%s, offset %0d: retire %0d cycles after the store command, expected %0d",
              name,
              offset,
              retire_cycle - store_cycle,
              gap
              ));
      end
    end
    check(in_order, $sformatf("%s: no descriptor aborted at an offset after one passed on", name));
    check((aborted > 0) && (passed_on > 0), $sformatf(
          "%s: sweep shows both outcomes, %0d aborted and %0d passed on", name, aborted, passed_on
          ));
  endtask

  // Sweep the abort across the handoff of a lone job's only descriptor from its slot into its
  // tail entry. The descriptor is aborted at every offset, in its slot or in its tail entry, and
  // one offset must apply the abort to the slot in the handoff cycle itself.
  task automatic abort_handoff_sweep();
    string name;
    string result;
    abort_outcome_e outcome;
    longint load_cycle;
    longint handoff_cycle;
    longint gap;
    name = shape_name(RETIRE_LAST_ALONE);

    // Measure the handoff against the load command without an abort
    abort_retire_run(RETIRE_LAST_ALONE, 1'b0, 0, 0, 1'b1, outcome, load_cycle, handoff_cycle);
    gap = handoff_cycle - load_cycle;
    check(outcome == ABORT_NONE, $sformatf("%s: job completes without an abort", name));
    check((load_cycle >= 0) && (handoff_cycle > load_cycle), $sformatf(
          "%s: handoff at %0d after the load command at %0d", name, handoff_cycle, load_cycle));
    $display("tb_hn_cmd_flow: %s: handoff %0d cycles after the load command", name, gap);

    // Sweep the pulse
    aborts_at_handoff = 0;
    for (int offset = -3; offset <= 2; offset++) begin
      abort_retire_run(RETIRE_LAST_ALONE, 1'b1, offset, gap, 1'b1, outcome, load_cycle,
                       handoff_cycle);
      if (outcome == ABORT_RETIRING) result = "descriptor aborted";
      else result = "records that no rule allows";
      $display("tb_hn_cmd_flow: %s, abort at offset %0d from the handoff: %s", name, offset,
               result);
      check(outcome == ABORT_RETIRING, $sformatf(
            "%s, abort at offset %0d from the handoff: descriptor aborted", name, offset));
    end
    check(aborts_at_handoff > 0, $sformatf(
          "%s: %0d aborts applied to the slot in its handoff cycle", name, aborts_at_handoff));
  endtask

  // Abort pulses swept across retires in consecutive cycles. The job's first step waits for its
  // store while load-only steps drain into the tail entries behind it, so that they retire one a
  // cycle when the store ends. The run reaches the job's last step with a job queued behind it or
  // with none, or stops short of the last step, which waits for a store of its own.
  typedef enum int {
    RUN_TO_LAST_QUEUED,
    RUN_TO_LAST_ALONE,
    RUN_SHORT_OF_LAST
  } retire_run_e;

  localparam int RunSteps = 4;
  localparam longint RunMargin = 2;
  // Answer the job's commands 300 cycles late. The drained steps' loads then leave before the first
  // step's store and end before it, whatever the ring reads and the build of each command take.
  localparam longint RunLatency = 300;

  // Transfer step of the run: a load into its own rows, and a store when an address is given
  function automatic desc_bits_t run_step_desc(int step, longint store_address);
    desc_bits_t bits;
    bits = (store_address < 0) ? load_only_desc(1'b0) : load_store_desc(store_address);
    bits[DESC_OFF_XFER_INPUT*8+:DESC_XFER_BYTES*8] =
        xfer(64'h2_8000, region(0, 3, 320 + 20 * step, 8), 8, 4, 4);
    return bits;
  endfunction

  function automatic string run_name(retire_run_e shape);
    case (shape)
      RUN_TO_LAST_QUEUED: return "run to the last step, job queued";
      RUN_TO_LAST_ALONE: return "run to the last step, no job queued";
      default: return "run short of the last step";
    endcase
  endfunction

  // A charge is a step of the job, the next job's first step (RunSteps), or none (-1)
  function automatic string charge_text(int charge);
    if (charge < 0) return "none";
    if (charge == RunSteps) return "next job's first step";
    return $sformatf("step %0d", charge);
  endfunction

  // Records of the job and of the job behind it for a given charge
  function automatic string run_records(retire_run_e shape, int job, int index, int charge);
    string text;
    if ((charge >= 0) && (charge < RunSteps)) begin
      text = abort_text(job, index + charge, charge);
    end else begin
      text = done_text(job, index + RunSteps - 1, RunSteps);
    end
    if (charge == RunSteps) begin
      text = {text, abort_text(job + 1, index + RunSteps, 0)};
    end else if (shape != RUN_SHORT_OF_LAST) begin
      text = {text, done_text(job + 1, index + RunSteps, 1)};
    end
    return text;
  endfunction

  // Ring one run with an abort taken the given number of cycles after the first step's store
  // command, or with none. Return that command's cycle, the retire and handoff cycles counted from
  // it, the job and its first ring index, its records and the charge that they name.
  task automatic retire_run(retire_run_e shape, bit with_abort, longint take,
                            output longint anchor_cycle, output longint retires[$],
                            output longint handoffs[$], output int job, output int index,
                            output string seen, output int charge);
    string name;
    int first_record;
    longint saved_latency;
    longint start;
    longint pulse_cycle;
    name = run_name(shape);
    saved_latency = Latency;
    first_record = records.size();
    job = (first_record > 0) ? int'(records[first_record-1].job) + 1 : 0;
    index = flow_ring_index;
    issued.delete();
    retire_cycles.delete();
    slot_handoff_cycles.delete();

    // Put the job's steps and the next job
    put_desc(index % 16, run_step_desc(0, AbortStoreFirst));
    for (int step = 1; step < RunSteps; step++) begin
      longint store_address;
      store_address = -1;
      if ((shape == RUN_SHORT_OF_LAST) && (step == RunSteps - 1)) store_address = AbortStoreSecond;
      put_desc((index + step) % 16, run_step_desc(step, store_address));
    end
    put_desc((index + RunSteps) % 16, run_step_desc(RunSteps, AbortStoreSecond));

    // Ring with late answers
    Latency = RunLatency;
    @(negedge clk);
    start = cycle;
    ring(index + RunSteps);
    if (shape == RUN_TO_LAST_QUEUED) ring(index + RunSteps + 1);

    // Find the first step's store command, and answer later commands at the usual latency
    anchor_cycle = -1;
    while ((anchor_cycle < 0) && (cycle < start + 4000)) begin
      @(negedge clk);
      anchor_cycle = first_write(int'(DMA_WRITE_TILE), AbortStoreFirst);
    end
    Latency = saved_latency;
    check(anchor_cycle >= 0, $sformatf("%s: first step's store issued", name));

    // Pulse the abort in the cycle before the one in which it is taken
    if (with_abort && (anchor_cycle >= 0)) begin
      pulse_cycle = anchor_cycle + take - 1;
      pulse_abort_at(pulse_cycle, name);
    end
    wait_idle();

    // Ring a job after a lone job, which must complete whatever the abort did
    if (shape == RUN_TO_LAST_ALONE) begin
      ring(index + RunSteps + 1);
      wait_idle();
    end

    // Collect the cycles, the records and the abort record's step
    retires.delete();
    handoffs.delete();
    foreach (retire_cycles[number]) retires.push_back(retire_cycles[number] - anchor_cycle);
    foreach (slot_handoff_cycles[number]) begin
      handoffs.push_back(slot_handoff_cycles[number] - anchor_cycle);
    end
    seen   = records_from(first_record);
    charge = -1;
    for (int number = records.size() - 1; number >= first_record; number--) begin
      if ((records[number].kind == RECORD_FAULT) && (records[number].code == FAULT_ABORT)) begin
        charge = int'(records[number].ring_index) - (index % 65536);
      end
    end
    flow_ring_index += (shape == RUN_SHORT_OF_LAST) ? RunSteps : RunSteps + 1;
  endtask

  // Sweep the cycle in which the abort is taken from two cycles before the run to two after it.
  // The charge follows from the retire cycles of the run without an abort: the oldest step that
  // has not retired by the end of that cycle, after the job's last step the next job's first, and
  // with no job queued none.
  task automatic retire_run_sweep(retire_run_e shape);
    string name;
    string seen;
    string expected;
    string what;
    string charged;
    string due;
    string retired;
    longint anchor_cycle;
    longint last_take;
    longint offset;
    longint reference[$];
    longint handoffs[$];
    longint retires[$];
    int length;
    int job;
    int index;
    int charge;
    int expected_charge;
    int retiring;
    bit shaped;
    bit ahead_same;
    name   = run_name(shape);
    length = (shape == RUN_SHORT_OF_LAST) ? RunSteps - 1 : RunSteps;

    // Measure the run without an abort
    retire_run(shape, 1'b0, 0, anchor_cycle, reference, handoffs, job, index, seen, charge);
    expected = run_records(shape, job, index, -1);
    check(seen == expected, $sformatf(
          "%s: records without an abort%s, expected%s", name, seen, expected));
    $display("tb_hn_cmd_flow: %s: from the store command, handoffs at%s, retires at%s", name,
             relative(handoffs, 0), relative(reference, 0));
    shaped = (reference.size() >= RunSteps) && (handoffs.size() >= RunSteps);
    for (int step = 1; shaped && (step < length); step++) begin
      shaped = (reference[step] == reference[0] + longint'(step));
      shaped = shaped && (handoffs[step] < reference[0]);
    end
    if (shaped && (length < RunSteps)) shaped = reference[length] > reference[length-1] + 1;
    check(shaped, $sformatf(
          "%s: steps 0 to %0d retire one a cycle, each in a tail entry before step 0 retires",
          name,
          length - 1
          ));
    if (!shaped) return;

    // Sweep the abort
    last_take = reference[length-1] + RunMargin;
    for (longint take = reference[0] - RunMargin; take <= last_take; take++) begin
      retiring = -1;
      expected_charge = (shape == RUN_TO_LAST_QUEUED) ? RunSteps : -1;
      for (int step = RunSteps - 1; step >= 0; step--) begin
        if (reference[step] > take) expected_charge = step;
        if (reference[step] == take) retiring = step;
      end
      retire_run(shape, 1'b1, take, anchor_cycle, retires, handoffs, job, index, seen, charge);
      expected = run_records(shape, job, index, expected_charge);
      what = (retiring < 0) ? "no step retires" : $sformatf("step %0d retires", retiring);
      charged = charge_text(charge);
      due = charge_text(expected_charge);
      offset = take - reference[0];
      $display("tb_hn_cmd_flow: %s, abort taken at offset %0d (%s): charged %s, expected %s", name,
               offset, what, charged, due);

      // Check the charge against the step that retires in the take cycle
      if ((retiring >= 0) && (retiring < RunSteps - 1)) begin
        check(charge == expected_charge, $sformatf(
              "%s, abort taken as step %0d retires: charged %s, expected the step behind it",
              name,
              retiring,
              charged
              ));
      end else if (retiring == RunSteps - 1) begin
        check(charge == expected_charge, $sformatf(
              "%s, abort taken as the job's last step retires: charged %s, expected %s",
              name,
              charged,
              due
              ));
      end else begin
        check(charge == expected_charge, $sformatf(
              "%s, abort taken at offset %0d: charged %s, expected %s", name, offset, charged, due
              ));
      end
      check(seen == expected, $sformatf(
            "%s, abort taken at offset %0d: records%s, expected%s", name, offset, seen, expected));

      // Check that the steps ahead of the charge retire as they did without an abort
      ahead_same = 1;
      retired = relative(retires, 0);
      for (int step = 0; step < RunSteps; step++) begin
        if ((expected_charge < 0) || (step < expected_charge)) begin
          if ((retires.size() <= step) || (retires[step] != reference[step])) ahead_same = 0;
        end
      end
      check(ahead_same, $sformatf(
            "%s, abort taken at offset %0d: retires at%s, as without an abort up to the charge",
            name,
            offset,
            retired
            ));
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    irq_completions = 0;
    irq_faults = 0;
    wpath_discards = 0;
    desc_active = 0;
    error_address = -1;
    second_error_address = -1;
    error_offset = 'h100;
    read_error_resp = AXI_RESP_SLVERR;
    desc_gap_beat = -1;
    desc_gap_cycles = 0;
    desc_resume = -1;
    desc_pause_end = -1;
    verdict_cycle = -1;
    answer_cycle = -1;
    write_error_address = -1;
    write_error_resp = AXI_RESP_SLVERR;
    doorbell_cycle = -1;
    handover_cycle = -1;
    weights_cycle = -1;
    sem_flip_address = -1;
    sem_flip_value = '0;
    sem_flip_after = -1;
    sem_reads_served = 0;
    psum_delay = 1;
    feeder_ready_from = 0;
    post_delay = 60;
    own_copy_starts = 0;
    ecc_store_address = -1;
    ecc_store_location = '0;
    ecc_store_resp = AXI_RESP_OKAY;
    hold_two = 0;
    feeder_delay = 30;
    post_held = 0;
    flush_cycle = -1;
    if ($value$plusargs("latency=%d", Latency)) begin
      $display("tb_hn_cmd_flow: memory latency %0d", Latency);
    end
    doorbell_valid = 1'b0;
    doorbell_tail = '0;
    abort = 1'b0;
    clear_overflow = 1'b0;
    clear_record_error = 1'b0;
    ring_cfg = '0;
    ring_cfg.ring_base = AXI_ADDR_W'(RingBase);
    ring_cfg.ring_size = 16'd16;
    ring_cfg.cq_base = AXI_ADDR_W'(CqBase);
    ring_cfg.cq_size = 16'd16;
    ring_cfg.cq_head = '0;
    ring_cfg.enable = 1'b1;

    // Jobs: two layers and a store; an illegal descriptor; a failing load; a good layer
    put_desc(0, compute_desc(0, 1, 64'h2_0000));
    put_desc(1, compute_desc(1, 1, 64'h2_1000));
    put_desc(2, store_desc(0));
    put_desc(3, compute_desc(0, 1, 64'h2_0000));
    put_desc(4, compute_desc(0, 1, 64'h2_0000, 1));
    put_desc(5, compute_desc(0, 1, 64'h2_0000));
    put_desc(6, compute_desc(0, 1, 64'h2_3000));
    put_desc(7, compute_desc(0, 1, 64'h2_0000));
    put_desc(8, compute_desc(0, 0, 64'h2_0000));
    for (int index = 9; index < 14; index++) begin
      put_desc(index, store_desc(0));
    end

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_hn_cmd_flow: job of three descriptors");
    doorbell_cycle = cycle;
    ring(3);
    wait_idle();
    $display("tb_hn_cmd_flow: doorbell to weight read %0d cycles, to feeder handover %0d cycles",
             weights_cycle - doorbell_cycle, handover_cycle - doorbell_cycle);
    expect_record(0, RECORD_COMPLETION, FAULT_NONE, 0, 1, 0, 2);
    expect_record(1, RECORD_COMPLETION, FAULT_NONE, 0, 2, 0, 3);
    check(psum_taken.size() == 2, $sformatf("%0d psum configurations, expected 2", psum_taken.size()
          ));
    if (psum_taken.size() == 2) begin
      check((psum_taken[0].layer_parity == 1'b0) && (psum_taken[1].layer_parity == 1'b1),
            "psum configurations alternate layer parity");
      check(
          (psum_taken[0].spill_enable == '0) && (psum_taken[0].reload_enable == '0) &&
                (psum_taken[0].passes == 16'd1),
          "psum configuration of a layer without spill");
    end

    $display("tb_hn_cmd_flow: illegal descriptor behind a good one");
    ring(5);
    wait_idle();
    expect_record(2, RECORD_FAULT, FAULT_ILLEGAL_DESC, 1, 4, int'(FIELD_FEEDER), 1);
    check(wpath_discards == 1, $sformatf("%0d discard configurations", wpath_discards));

    $display("tb_hn_cmd_flow: failing load");
    error_address = 64'h2_3000;
    ring(7);
    wait_idle();
    expect_record(3, RECORD_FAULT, FAULT_READ_SLVERR, 2, 6, 32'h2_3100, 1);

    $display("tb_hn_cmd_flow: recovery");
    ring(8);
    wait_idle();
    expect_record(4, RECORD_COMPLETION, FAULT_NONE, 3, 7, 0, 1);

    $display("tb_hn_cmd_flow: bad magic");
    ring(9);
    wait_idle();
    expect_record(5, RECORD_FAULT, FAULT_ILLEGAL_DESC, 4, 8, int'(FIELD_MAGIC), 0);
    check(status.cq_tail == 16'd6, $sformatf("cq tail %0d", status.cq_tail));
    check(status.ring_head == 16'd9, $sformatf("ring head %0d", status.ring_head));
    check(irq_completions == 3, $sformatf("%0d completion events", irq_completions));
    check(irq_faults == 3, $sformatf("%0d fault events", irq_faults));
    check(wpath_discards == 1, $sformatf("%0d discard configurations", wpath_discards));

    $display("tb_hn_cmd_flow: doorbell into a full queue, clear and re-ring");
    ring_cfg.enable = 1'b0;
    irq_overflows   = 0;
    for (int tail = 10; tail <= 13; tail++) begin
      ring(tail);
    end
    ring(13);
    check(status.jobs_queued == 3'd4, $sformatf("%0d jobs queued", status.jobs_queued));
    check(!status.overflow_error, "no overflow while the queue has room");
    ring(14);
    repeat (2) @(negedge clk);
    check(status.overflow_error, "overflow error after a doorbell into a full queue");
    check(irq_overflows == 1, $sformatf("%0d overflow events", irq_overflows));
    ring_cfg.enable = 1'b1;
    wait_idle();
    ring(14);
    repeat (2) @(negedge clk);
    check(status.jobs_queued == 3'd0, "doorbell refused while the error is set");
    check(status.ring_tail == 16'd13, $sformatf("ring tail %0d", status.ring_tail));
    @(negedge clk);
    clear_overflow = 1'b1;
    @(negedge clk);
    clear_overflow = 1'b0;
    check(!status.overflow_error, "overflow error cleared");
    ring(14);
    wait_idle();
    check(status.cq_tail == 16'd11, $sformatf("cq tail %0d after store jobs", status.cq_tail));
    check(records.size() == 11, $sformatf("%0d records", records.size()));
    for (int number = 6; number < 11; number++) begin
      expect_record(number, RECORD_COMPLETION, FAULT_NONE, number - 1, number + 3, 0, 1);
    end
    check(status.ring_head == 16'd14, $sformatf("ring head %0d", status.ring_head));

    $display("tb_hn_cmd_flow: multi-pass channel steps");
    put_desc(14, multi_pass_desc(0));
    put_desc(15, multi_pass_desc(1));
    ring(15);
    wait_idle();
    ring(16);
    wait_idle();
    put_desc(0, multi_pass_desc(2));
    put_desc(1, multi_pass_desc(3));
    ring(17);
    wait_idle();
    ring(18);
    wait_idle();
    check(records.size() == 15, $sformatf("%0d records", records.size()));
    expect_record(11, RECORD_COMPLETION, FAULT_NONE, 10, 14, 0, 1);
    expect_record(12, RECORD_COMPLETION, FAULT_NONE, 11, 15, 0, 1);
    expect_record(13, RECORD_FAULT, FAULT_ILLEGAL_DESC, 12, 16, int'(FIELD_OUTPUT_GROUP), 0);
    expect_record(14, RECORD_FAULT, FAULT_ILLEGAL_DESC, 13, 17, int'(FIELD_CHANNEL_BLOCK), 0);

    $display("tb_hn_cmd_flow: semaphore wait polls until the awaited value");
    sem_wait_case();

    $display("tb_hn_cmd_flow: semaphore signals after stores, two descriptors in a row");
    sem_signal_case();

    $display("tb_hn_cmd_flow: input tile that fills its regions exactly");
    issued.delete();
    put_desc(21 % 16, region_fill_desc(16, 16));
    ring(22);
    wait_idle();
    check(records.size() == 19, $sformatf("%0d records", records.size()));
    expect_record(18, RECORD_COMPLETION, FAULT_NONE, 16, 21, 0, 1);
    check(count_issued(1, int'(DMA_READ_TILE), 64'h2_4000) == 1, "exact-fill input load issued");

    $display("tb_hn_cmd_flow: input load one word past its region");
    put_desc(22 % 16, region_fill_desc(15, 16));
    ring(23);
    wait_idle();
    expect_record(19, RECORD_FAULT, FAULT_ILLEGAL_DESC, 17, 22, int'(FIELD_XFER_INPUT), 0);

    $display("tb_hn_cmd_flow: input tile one word past the layer's input region");
    put_desc(23 % 16, region_fill_desc(16, 15));
    ring(24);
    wait_idle();
    expect_record(20, RECORD_FAULT, FAULT_ILLEGAL_DESC, 18, 23, int'(FIELD_REGION), 0);
    check(records.size() == 21, $sformatf("%0d records", records.size()));
    check(status.ring_head == 16'd24, $sformatf("ring head %0d", status.ring_head));

    $display("tb_hn_cmd_flow: spilling layer, then a load into its spill rows");
    issued.delete();
    psum_taken.delete();
    psum_done_cycles.delete();
    psum_delay = 300;
    put_desc(24 % 16, spill_layer_desc());
    put_desc(25 % 16, spill_overwrite_desc());
    ring(26);
    wait_idle();
    psum_delay = 1;
    if (SpillAccepted) begin
      longint load_cycle;
      load_cycle = -1;
      foreach (issued[index]) begin
        if (issued[index].is_read && (issued[index].kind == int'(DMA_READ_TILE)) &&
            (issued[index].address == 64'h2_8000) && (load_cycle < 0)) begin
          load_cycle = issued[index].cycle;
        end
      end
      check(psum_taken.size() == 1, $sformatf("%0d psum configurations", psum_taken.size()));
      if (psum_taken.size() == 1) begin
        check(
            (psum_taken[0].spill_enable == 16'h0001) && (psum_taken[0].channel_passes == 2) &&
                  (psum_taken[0].spill_words == 16) && (psum_taken[0].spill_region.base_row == 300),
            "psum configuration of the spilling layer");
      end
      check(psum_done_cycles.size() == 1, "psum unit reported the spilling layer");
      if (psum_done_cycles.size() == 1) begin
        $display("tb_hn_cmd_flow: psum report at %0d, load into the spill rows at %0d",
                 psum_done_cycles[0], load_cycle);
        check(load_cycle > psum_done_cycles[0], $sformatf(
              "load at %0d waits for the spill region's release at %0d",
              load_cycle,
              psum_done_cycles[0]
              ));
      end
      check(records.size() == 22, $sformatf("%0d records", records.size()));
      expect_record(21, RECORD_COMPLETION, FAULT_NONE, 19, 25, 0, 2);
    end else begin
      expect_record(21, RECORD_FAULT, FAULT_ILLEGAL_DESC, 19, 24, int'(FIELD_UNSUPPORTED), 0);
    end

    $display("tb_hn_cmd_flow: handovers around the feeders' take");
    flow_ring_index = 26;
    handover_sweep_case();

    $display("tb_hn_cmd_flow: later layers load into rows the feeders still have to read");
    shared_input_case();

    $display("tb_hn_cmd_flow: abort while layers wait for the feeders");
    for (int offset = 0; offset < 4; offset++) abort_held_case(offset);

    $display("tb_hn_cmd_flow: error responses to a store, a semaphore signal and a load");
    begin
      desc_bits_t bits;
      hn_xfer_t   store;
      bits = compute_desc(0, 1, 64'h2_0000);
      store = bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8];
      store.address = 64'h45_0007_6000;
      bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8] = store;
      response_fault_case("store with SLVERR", bits, 0, 64'h45_0007_6000, AXI_RESP_SLVERR,
                          FAULT_WRITE_SLVERR);
      response_fault_case("store with DECERR", bits, 0, 64'h45_0007_6000, AXI_RESP_DECERR,
                          FAULT_WRITE_DECERR);
      response_fault_case("semaphore signal with DECERR", sem_signal_desc(64'h7_6000, 64'h5_0200, 7
                          ), 0, 64'h5_0200, AXI_RESP_DECERR, FAULT_WRITE_DECERR);
      response_fault_case("input load with DECERR", compute_desc(0, 1, 64'h91_0002_4000), 1,
                          64'h91_0002_4000, AXI_RESP_DECERR, FAULT_READ_DECERR);
    end

    $display("tb_hn_cmd_flow: compute start in the cycle of a copy into the feeder queue");
    handover_in_copy_case();

    $display("tb_hn_cmd_flow: uncorrectable buffer words reported by the units");
    ecc_unit_cases();

    $display("tb_hn_cmd_flow: uncorrectable buffer words read for stores");
    begin
      desc_bits_t bits;
      hn_xfer_t   store;
      bits = compute_desc(0, 1, 64'h2_0000);
      store = bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8];
      store.address = 64'h7_6000;
      bits[DESC_OFF_XFER_STORE*8+:DESC_XFER_BYTES*8] = store;
      ecc_store_case("store with an uncorrectable word and SLVERR", bits, 64'h7_6000,
                     AXI_RESP_SLVERR, 6, 1999);
      ecc_store_case("store with an uncorrectable word and OKAY", bits, 64'h7_6000, AXI_RESP_OKAY,
                     1, 7);
      ecc_store_case("store-only descriptor with an uncorrectable word", store_desc(0), 64'h7_8000,
                     AXI_RESP_DECERR, 7, 1024);
    end

    $display("tb_hn_cmd_flow: reports during the fault sequence are ignored");
    ecc_in_fault_case();

    $display("tb_hn_cmd_flow: ring read errors answered after the verdict");
    fetch_error_cases();

    $display("tb_hn_cmd_flow: illegal verdicts before, with and after the answer");
    verdict_answer_sweep_case();

    $display("tb_hn_cmd_flow: illegal verdict waiting for its answer when an older store fails");
    stale_verdict_case();

    $display("tb_hn_cmd_flow: stores and signals behind records with late write responses");
    record_order_case();

    $display("tb_hn_cmd_flow: second store behind a record that waits for a full queue");
    record_hold_case();

    $display("tb_hn_cmd_flow: store behind a held record, with a younger illegal descriptor");
    store_behind_record_fault_case();

    $display("tb_hn_cmd_flow: abort behind two held records");
    fault_behind_records_case(1);

    $display("tb_hn_cmd_flow: ring read error behind two held records");
    fault_behind_records_case(0);

    $display("tb_hn_cmd_flow: abort pulses across the retire of a descriptor");
    abort_retire_sweep(RETIRE_FIRST);
    abort_retire_sweep(RETIRE_LAST_QUEUED);
    abort_retire_sweep(RETIRE_LAST_ALONE);
    abort_handoff_sweep();

    $display("tb_hn_cmd_flow: abort pulses across retires in consecutive cycles");
    retire_run_sweep(RUN_TO_LAST_QUEUED);
    retire_run_sweep(RUN_TO_LAST_ALONE);
    retire_run_sweep(RUN_SHORT_OF_LAST);

    // Leave the last job queued behind a disabled ring, so that the case can end the test
    $display("tb_hn_cmd_flow: doorbells past the ring size or behind the tail");
    ring_cfg.enable = 1'b0;
    irq_overflows   = 0;
    begin
      int base_tail;
      int tails[2];
      base_tail = int'(status.ring_tail);
      tails = '{base_tail + 17, base_tail - 1};
      foreach (tails[index]) begin
        ring(tails[index]);
        repeat (2) @(negedge clk);
        check(status.overflow_error, $sformatf("doorbell to %0d refused", tails[index]));
        check(status.ring_tail == 16'(base_tail), $sformatf("ring tail %0d", status.ring_tail));
        check(status.jobs_queued == 3'd0, $sformatf("%0d jobs queued", status.jobs_queued));
        clear_overflow = 1'b1;
        @(negedge clk);
        clear_overflow = 1'b0;
      end
      check(irq_overflows == 2, $sformatf("%0d overflow events", irq_overflows));
      ring(base_tail + 16);
      repeat (2) @(negedge clk);
      check(!status.overflow_error, "doorbell of a whole ring accepted");
      check(status.ring_tail == 16'(base_tail + 16), $sformatf("ring tail %0d", status.ring_tail));
      check(status.jobs_queued == 3'd1, $sformatf("%0d jobs queued", status.jobs_queued));
    end

    $display("tb_hn_cmd_flow: %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
