// DMA and buffer unit testbench

module tb_hn_dma;
  import hn_pkg::*;

  localparam int Ports = 5;
  localparam int PortInterfere = 4;
  localparam longint unsigned LoadArea = 64'h01_0000_0000;
  localparam longint unsigned StoreArea = 64'h02_0000_0000;
  localparam longint unsigned RecordArea = 64'h03_0000_0000;
  localparam longint unsigned ReadErrorArea = 64'h04_0000_0000;
  localparam longint unsigned WriteErrorArea = 64'h05_0000_0000;
  localparam longint unsigned Watchdog = 3_000_000;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic                                             m_axi_awvalid;
  logic                                             m_axi_awready;
  logic              [    AXI_ID_W-1:0]             m_axi_awid;
  logic              [  AXI_ADDR_W-1:0]             m_axi_awaddr;
  logic              [             7:0]             m_axi_awlen;
  logic              [             2:0]             m_axi_awsize;
  logic              [             1:0]             m_axi_awburst;
  logic                                             m_axi_awlock;
  logic              [             3:0]             m_axi_awcache;
  logic              [             2:0]             m_axi_awprot;
  logic              [             3:0]             m_axi_awqos;
  logic                                             m_axi_wvalid;
  logic                                             m_axi_wready;
  logic              [  AXI_DATA_W-1:0]             m_axi_wdata;
  logic              [  AXI_STRB_W-1:0]             m_axi_wstrb;
  logic                                             m_axi_wlast;
  logic                                             m_axi_bvalid;
  logic                                             m_axi_bready;
  logic              [    AXI_ID_W-1:0]             m_axi_bid;
  logic              [             1:0]             m_axi_bresp;
  logic                                             m_axi_arvalid;
  logic                                             m_axi_arready;
  logic              [    AXI_ID_W-1:0]             m_axi_arid;
  logic              [  AXI_ADDR_W-1:0]             m_axi_araddr;
  logic              [             7:0]             m_axi_arlen;
  logic              [             2:0]             m_axi_arsize;
  logic              [             1:0]             m_axi_arburst;
  logic                                             m_axi_arlock;
  logic              [             3:0]             m_axi_arcache;
  logic              [             2:0]             m_axi_arprot;
  logic              [             3:0]             m_axi_arqos;
  logic                                             m_axi_rvalid;
  logic                                             m_axi_rready;
  logic              [    AXI_ID_W-1:0]             m_axi_rid;
  logic              [  AXI_DATA_W-1:0]             m_axi_rdata;
  logic              [             1:0]             m_axi_rresp;
  logic                                             m_axi_rlast;

  logic                                             cmd_dma_read_valid;
  logic                                             dma_cmd_read_ready;
  hn_dma_read_cmd_t                                 cmd_dma_read_cmd;
  logic                                             cmd_dma_write_valid;
  logic                                             dma_cmd_write_ready;
  hn_dma_write_cmd_t                                cmd_dma_write_cmd;
  logic                                             dma_cmd_read_done_valid;
  hn_dma_rsp_t                                      dma_cmd_read_done;
  logic                                             dma_cmd_write_done_valid;
  hn_dma_rsp_t                                      dma_cmd_write_done;
  logic                                             dma_cmd_desc_valid;
  hn_desc_beat_t                                    dma_cmd_desc_beat;
  logic                                             dma_cmd_sem_valid;
  logic              [            31:0]             dma_cmd_sem_value;
  logic                                             cmd_dma_cancel_valid;
  hn_seq_t                                          cmd_dma_cancel_seq;
  logic                                             dma_cmd_idle;

  logic              [             1:0]             dma_gbuf_write_valid;
  logic              [             1:0]             gbuf_dma_write_ready;
  hn_gb_req_t        [             1:0]             dma_gbuf_write_req;
  logic              [             1:0]             dma_gbuf_read_valid;
  logic              [             1:0]             gbuf_dma_read_ready;
  hn_gb_req_t        [             1:0]             dma_gbuf_read_req;
  logic              [             1:0]             gbuf_dma_read_data_valid;
  logic              [             1:0][WORD_W-1:0] gbuf_dma_read_data;
  logic              [             1:0]             gbuf_dma_read_data_error;
  hn_gb_location_t   [             1:0]             gbuf_dma_read_data_location;

  logic                                             dma_wpath_reserve_valid;
  logic                                             wpath_dma_reserve_ready;
  logic              [             4:0]             dma_wpath_reserve_beats;
  logic              [WRING_SLOT_W-1:0]             wpath_dma_reserve_slot;
  logic                                             dma_wpath_write_valid;
  logic              [WRING_SLOT_W-1:0]             dma_wpath_write_slot;
  logic              [  AXI_DATA_W-1:0]             dma_wpath_write_data;

  logic              [       Ports-1:0]             port_req_valid;
  logic              [       Ports-1:0]             port_req_ready;
  hn_gb_req_t        [       Ports-1:0]             port_req;
  logic              [       Ports-1:0]             port_rsp_valid;
  logic              [       Ports-1:0][WORD_W-1:0] port_rsp_data;
  logic              [    GB_BANKS-1:0]             power_gbuf_sleep_req;
  logic              [    GB_BANKS-1:0]             gbuf_power_awake;
  logic              [    GB_BANKS-1:0]             gbuf_power_bank_demand;
  logic              [     GB_BANK_W:0]             gbuf_regs_access_count;
  logic              [       Ports-1:0]             port_rsp_error;
  hn_gb_location_t   [       Ports-1:0]             port_rsp_location;
  logic                                             regs_gbuf_ecc_enable;
  logic                                             regs_gbuf_inject_valid;
  hn_gb_inject_t                                    regs_gbuf_inject;
  logic                                             gbuf_regs_inject_taken;
  hn_gb_ecc_event_t                                 gbuf_regs_ecc_event;
  logic                                             gbuf_regs_clearing;

  logic                                             interfere_valid;
  hn_gb_req_t                                       interfere_req;

  hn_dma u_dma (.*);

  // Buffer ports in crossbar order, plus one reader that causes bank conflicts
  always_comb begin
    port_req_valid = {interfere_valid, dma_gbuf_read_valid, dma_gbuf_write_valid};
    port_req = {interfere_req, dma_gbuf_read_req, dma_gbuf_write_req};
    gbuf_dma_write_ready = port_req_ready[1:0];
    gbuf_dma_read_ready = port_req_ready[3:2];
    gbuf_dma_read_data_valid = port_rsp_valid[3:2];
    gbuf_dma_read_data = {port_rsp_data[3], port_rsp_data[2]};
    gbuf_dma_read_data_error = port_rsp_error[3:2];
    gbuf_dma_read_data_location = {port_rsp_location[3], port_rsp_location[2]};
  end

  // Correct and flag every read, and arm no injection
  assign regs_gbuf_ecc_enable   = 1'b1;
  assign regs_gbuf_inject_valid = 1'b0;
  assign regs_gbuf_inject       = '0;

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
      .power_gbuf_sleep_req  (power_gbuf_sleep_req),
      .gbuf_power_awake      (gbuf_power_awake),
      .gbuf_power_bank_demand(gbuf_power_bank_demand),
      .port_rsp_error        (port_rsp_error),
      .port_rsp_location     (port_rsp_location),
      .regs_gbuf_ecc_enable  (regs_gbuf_ecc_enable),
      .regs_gbuf_inject_valid(regs_gbuf_inject_valid),
      .regs_gbuf_inject      (regs_gbuf_inject),
      .gbuf_regs_inject_taken(gbuf_regs_inject_taken),
      .gbuf_regs_ecc_event   (gbuf_regs_ecc_event),
      .gbuf_regs_clearing    (gbuf_regs_clearing),
      .gbuf_regs_access_count(gbuf_regs_access_count)
  );

  tb_hn_dma_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  typedef struct {
    bit is_write;
    int kind;
    hn_seq_t seq;
    hn_xfer_t xfer;
    longint unsigned bytes;
    logic [255:0] payload;
    bit expect_error;
    bit cancelled;
    bit done;
    bit [63:0] desc_beats;
    int weight_beats;
    int weight_written;
    bit sem_seen;
    bit expect_ecc;
    hn_gb_location_t ecc_location;
  } cmd_rec_t;

  // Memory address of a word that a store reads flagged as uncorrectable
  typedef struct {
    int rec;
    longint unsigned address;
  } flagged_word_t;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  cmd_rec_t recs[$];
  int seq_map[int];
  logic [63:0] shadow[GB_BANKS][GB_ROWS];
  byte unsigned expected_store[longint unsigned];
  hn_dma_read_cmd_t read_queue[$];
  hn_dma_write_cmd_t write_queue[$];
  int read_gap_pct = 20;
  int write_gap_pct = 20;
  int interfere_pct = 0;
  int reserve_ready_pct = 80;
  bit ring_closed = 0;
  int next_row = 0;
  longint unsigned next_store = StoreArea;
  int unsigned next_job = 0;
  int unsigned next_desc = 0;
  int outstanding = 0;
  int rready_low_cycles = 0;
  flagged_word_t flagged_words[$];
  int store_ecc_reports = 0;
  int cancelled_flagged_beats = 0;
  longint unsigned w_stream_beats = 0;
  longint unsigned w_stream_first = 0;
  longint unsigned w_stream_last = 0;
  int clear_grants = 0;

  // Weight ring sink
  int ring_owner[WRING_SLOTS];
  int ring_beat[WRING_SLOTS];
  bit ring_full[WRING_SLOTS];
  int ring_pointer = 0;
  int ring_used = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d]: %s", cycle, message);
    end
  endfunction

  function automatic int seq_key(hn_seq_t seq);
    return int'({8'b0, seq});
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer backdoor, written from the region formula
  // ---------------------------------------------------------------------------

  // Stored bit k of a row lives in bit k % 39 of column k / 39
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_backdoor
    function automatic logic [63:0] peek(int row);
      return {
        u_gbuf.g_bank[bank].u_sram.gen_column[1].u_macro.mem[row][24:0],
        u_gbuf.g_bank[bank].u_sram.gen_column[0].u_macro.mem[row]
      };
    endfunction
    function automatic void poke(int row, logic [63:0] value);
      logic [GB_CODE_W-1:0] code;
      code = hn_ecc_model_pkg::encode(value);
      u_gbuf.g_bank[bank].u_sram.gen_column[0].u_macro.mem[row] = code[38:0];
      u_gbuf.g_bank[bank].u_sram.gen_column[1].u_macro.mem[row] = {6'b0, code[71:39]};
    endfunction
    task automatic flip(int row, int code_bit);
      if (code_bit < 39) u_gbuf.g_bank[bank].u_sram.gen_column[0].u_macro.flip_bit(row, code_bit);
      else u_gbuf.g_bank[bank].u_sram.gen_column[1].u_macro.flip_bit(row, code_bit - 39);
    endtask
  end

  function automatic logic [63:0] buffer_peek(int bank, int row);
    case (bank)
      0: return g_backdoor[0].peek(row);
      1: return g_backdoor[1].peek(row);
      2: return g_backdoor[2].peek(row);
      3: return g_backdoor[3].peek(row);
      4: return g_backdoor[4].peek(row);
      5: return g_backdoor[5].peek(row);
      6: return g_backdoor[6].peek(row);
      default: return g_backdoor[7].peek(row);
    endcase
  endfunction

  function automatic void buffer_poke(int bank, int row, logic [63:0] value);
    case (bank)
      0: g_backdoor[0].poke(row, value);
      1: g_backdoor[1].poke(row, value);
      2: g_backdoor[2].poke(row, value);
      3: g_backdoor[3].poke(row, value);
      4: g_backdoor[4].poke(row, value);
      5: g_backdoor[5].poke(row, value);
      6: g_backdoor[6].poke(row, value);
      default: g_backdoor[7].poke(row, value);
    endcase
  endfunction

  task automatic buffer_flip(int bank, int row, int code_bit);
    case (bank)
      0: g_backdoor[0].flip(row, code_bit);
      1: g_backdoor[1].flip(row, code_bit);
      2: g_backdoor[2].flip(row, code_bit);
      3: g_backdoor[3].flip(row, code_bit);
      4: g_backdoor[4].flip(row, code_bit);
      5: g_backdoor[5].flip(row, code_bit);
      6: g_backdoor[6].flip(row, code_bit);
      default: g_backdoor[7].flip(row, code_bit);
    endcase
  endtask

  function automatic void locate(hn_region_t region, int index, output int bank, output int row);
    int k;
    int low;
    int high;
    k = int'(region.bank_log2);
    low = index & ((1 << k) - 1);
    high = (index >> k) & ((1 << k) - 1);
    bank = int'(region.first_bank) | (low ^ high);
    row = (int'(region.base_row) + (index >> k)) % GB_ROWS;
  endfunction

  function automatic logic [63:0] memory_word(longint unsigned addr);
    logic [63:0] word;
    for (int b = 0; b < 8; b++) word[8*b+:8] = u_mem.peek(addr + longint'(b));
    return word;
  endfunction

  function automatic logic [127:0] memory_beat(longint unsigned addr);
    return {memory_word(addr + 8), memory_word(addr)};
  endfunction

  // Compare the whole buffer against the shadow
  function automatic void compare_buffer(string phase);
    int mismatches = 0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int row = 0; row < GB_ROWS; row++) begin
        if (buffer_peek(bank, row) !== shadow[bank][row]) begin
          if (mismatches < 5) begin
            $display("  bank %0d row %0d: %h, expected %h", bank, row, buffer_peek(bank, row),
                     shadow[bank][row]);
          end
          mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf(
          "%s: %0d buffer words differ from the expected image", phase, mismatches));
  endfunction

  // Compare every written memory byte against the expected image
  function automatic void compare_memory(string phase);
    int mismatches = 0;
    foreach (u_mem.store[addr]) begin
      byte unsigned expected;
      expected = expected_store.exists(addr) ? expected_store[addr] : u_mem.background(addr);
      if (u_mem.store[addr] !== expected) begin
        if (mismatches < 5)
          $display("  memory %h: %h, expected %h", addr, u_mem.store[addr], expected);
        mismatches++;
      end
    end
    foreach (expected_store[addr]) begin
      if (!u_mem.store.exists(addr) && expected_store[addr] != u_mem.background(addr)) begin
        if (mismatches < 5) $display("  memory %h never written", addr);
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf(
          "%s: %0d memory bytes differ from the expected image", phase, mismatches));
  endfunction

  // ---------------------------------------------------------------------------
  // Transfer semantics
  // ---------------------------------------------------------------------------

  // Expected words of a load, in region order
  function automatic void load_image(hn_xfer_t xfer, ref logic [63:0] words[$]);
    int run_words;
    words.delete();
    run_words = int'(xfer.run_bytes) / 8;
    for (int i3 = 0; i3 < int'(xfer.count3); i3++) begin
      for (
          int i2 = -int'(xfer.pad_before2); i2 < int'(xfer.count2) + int'(xfer.pad_after2); i2++
      ) begin
        for (
            int i1 = -int'(xfer.pad_before1); i1 < int'(xfer.count1) + int'(xfer.pad_after1); i1++
        ) begin
          bit in_tile;
          longint unsigned addr;
          in_tile = (i2 >= 0) && (i2 < int'(xfer.count2)) && (i1 >= 0) && (i1 < int'(xfer.count1));
          addr = xfer.address + longint'(i3) * xfer.stride3 + longint'(i2) * xfer.stride2
              + longint'(i1) * xfer.stride1;
          for (int j = 0; j < run_words; j++) begin
            words.push_back(in_tile ? memory_word(addr + 8 * longint'(j)) : 64'd0);
          end
        end
      end
    end
  endfunction

  // Memory addresses of a store, in region order
  function automatic void store_addresses(hn_xfer_t xfer, ref longint unsigned addrs[$]);
    addrs.delete();
    for (int i3 = 0; i3 < int'(xfer.count3); i3++) begin
      for (int i2 = 0; i2 < int'(xfer.count2); i2++) begin
        for (int i1 = 0; i1 < int'(xfer.count1); i1++) begin
          longint unsigned addr;
          addr = xfer.address + longint'(i3) * xfer.stride3 + longint'(i2) * xfer.stride2
              + longint'(i1) * xfer.stride1;
          for (int j = 0; j < int'(xfer.run_bytes) / 8; j++)
          addrs.push_back(addr + 8 * longint'(j));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Command generation
  // ---------------------------------------------------------------------------

  function automatic hn_seq_t new_seq();
    hn_seq_t seq;
    seq.job  = JOB_SEQ_W'(next_job);
    seq.desc = DESC_SEQ_W'(next_desc);
    next_desc++;
    if (next_desc == 200) begin
      next_desc = 0;
      next_job++;
    end
    return seq;
  endfunction

  // Place a region of at least the given words in fresh rows
  function automatic hn_region_t new_region(int words);
    hn_region_t region;
    int k;
    int rows;
    k = $urandom_range(3);
    while (k < 3 && (words + (1 << k) - 1) / (1 << k) > 512) k++;
    rows = (words + (1 << k) - 1) / (1 << k) + $urandom_range(2);
    if (next_row + rows > GB_ROWS) next_row = 0;
    region = '0;
    region.bank_log2 = 2'(k);
    region.first_bank = GB_BANK_W'(($urandom_range(GB_BANKS - 1) >> k) << k);
    region.base_row = GB_ROW_W'(next_row);
    region.row_count = 12'(rows);
    next_row += rows;
    return region;
  endfunction

  function automatic int add_rec(cmd_rec_t rec);
    recs.push_back(rec);
    seq_map[seq_key(rec.seq)] = recs.size() - 1;
    outstanding++;
    return recs.size() - 1;
  endfunction

  function automatic cmd_rec_t blank_rec();
    cmd_rec_t rec;
    rec.is_write = 0;
    rec.kind = 0;
    rec.seq = '0;
    rec.xfer = '0;
    rec.bytes = 0;
    rec.payload = '0;
    rec.expect_error = 0;
    rec.cancelled = 0;
    rec.done = 0;
    rec.desc_beats = '0;
    rec.weight_beats = 0;
    rec.weight_written = 0;
    rec.sem_seen = 0;
    rec.expect_ecc = 0;
    rec.ecc_location = '0;
    return rec;
  endfunction

  // Random tile shape with its word count
  function automatic hn_xfer_t random_tile(bit load, int max_words, longint unsigned base);
    hn_xfer_t xfer;
    int total;
    xfer = '0;
    do begin
      int run_words;
      run_words = $urandom_range(1, ($urandom_range(3) == 0) ? 40 : 6);
      xfer.run_bytes = 16'(8 * run_words);
      xfer.count1 = 16'($urandom_range(1, 6));
      xfer.count2 = 16'($urandom_range(1, 5));
      xfer.count3 = 16'($urandom_range(1, 3));

      if (load) begin
        xfer.pad_before1 = 8'($urandom_range(2));
        xfer.pad_after1 = 8'($urandom_range(2));
        xfer.pad_before2 = 8'($urandom_range(2));
        xfer.pad_after2 = 8'($urandom_range(2));
        xfer.stride1 = ($urandom_range(1) == 0) ? 32'(8 * run_words) :
            32'(8 * $urandom_range(1, 2 * run_words + 8));
        xfer.stride2 = 32'(8 * $urandom_range(1, 600));
        xfer.stride3 = 32'(8 * $urandom_range(1, 4000));
      end else begin
        // Give stores padding fields, which a store must ignore. They come from the counts, so
        // that the random stream and with it every later transfer stay as before.
        xfer.pad_before1 = 8'(xfer.count1 % 3);
        xfer.pad_after1 = 8'(xfer.count2 % 3);
        xfer.pad_before2 = 8'(xfer.count3 % 3);
        xfer.pad_after2 = 8'((32'(xfer.count1) + 32'(xfer.count2)) % 3);
        xfer.stride1 = 32'(8 * (run_words + (($urandom_range(1) == 0) ? 0 : $urandom_range(1, 5))));
        xfer.stride2 = xfer.stride1 * xfer.count1 + 32'(8 * $urandom_range(0, 40));
        xfer.stride3 = xfer.stride2 * xfer.count2 + 32'(8 * $urandom_range(0, 40));
      end
      total = tile_words(xfer, load);
    end while (total > max_words);
    xfer.address = 64'(base);
    xfer.region  = new_region(total);
    return xfer;
  endfunction

  function automatic int tile_words(hn_xfer_t xfer, bit load);
    int c1 = int'(xfer.count1);
    int c2 = int'(xfer.count2);
    if (load) begin
      c1 += int'(xfer.pad_before1) + int'(xfer.pad_after1);
      c2 += int'(xfer.pad_before2) + int'(xfer.pad_after2);
    end
    return int'(xfer.count3) * c2 * c1 * int'(xfer.run_bytes) / 8;
  endfunction

  function automatic void queue_read(int kind, hn_xfer_t xfer, longint unsigned bytes,
                                     bit expect_error);
    cmd_rec_t rec;
    hn_dma_read_cmd_t cmd;
    rec = blank_rec();
    rec.kind = kind;
    rec.seq = new_seq();
    rec.xfer = xfer;
    rec.bytes = bytes;
    rec.expect_error = expect_error;
    rec.weight_beats = int'(bytes / 16);
    void'(add_rec(rec));
    cmd.kind  = hn_dma_read_kind_e'(kind);
    cmd.seq   = rec.seq;
    cmd.xfer  = xfer;
    cmd.bytes = 32'(bytes);
    read_queue.push_back(cmd);
  endfunction

  function automatic void queue_write(int kind, hn_xfer_t xfer, logic [255:0] payload,
                                      bit expect_error);
    cmd_rec_t rec;
    hn_dma_write_cmd_t cmd;
    rec = blank_rec();
    rec.is_write = 1;
    rec.kind = kind;
    rec.seq = new_seq();
    rec.xfer = xfer;
    rec.payload = payload;
    rec.expect_error = expect_error;
    void'(add_rec(rec));
    cmd.kind = hn_dma_write_kind_e'(kind);
    cmd.seq = rec.seq;
    cmd.xfer = xfer;
    cmd.payload = payload;
    cmd.payload_bytes = (kind == int'(DMA_WRITE_RECORD)) ? 6'd32 : 6'd4;
    write_queue.push_back(cmd);
  endfunction

  function automatic longint unsigned load_base();
    return LoadArea + 8 * longint'($urandom_range(0, 1 << 20));
  endfunction

  function automatic void queue_tile_load(int max_words);
    queue_read(int'(DMA_READ_TILE), random_tile(1, max_words, load_base()), 0, 0);
  endfunction

  function automatic void queue_tile_store(int max_words);
    hn_xfer_t xfer;
    xfer = random_tile(0, max_words, next_store + 8 * longint'($urandom_range(0, 600)));
    next_store += 64'h10_0000;
    queue_write(int'(DMA_WRITE_TILE), xfer, '0, 0);
  endfunction

  function automatic void queue_desc();
    hn_xfer_t xfer = '0;
    xfer.address = 64'(LoadArea + 1024 * longint'($urandom_range(0, 1 << 16)));
    queue_read(int'(DMA_READ_DESC), xfer, 1024, 0);
  endfunction

  function automatic void queue_weights(int beats);
    hn_xfer_t xfer = '0;
    xfer.address = 64'(LoadArea + 16 * longint'($urandom_range(0, 1 << 18)));
    queue_read(int'(DMA_READ_WEIGHTS), xfer, 16 * beats, 0);
  endfunction

  function automatic void queue_sem_read();
    hn_xfer_t xfer = '0;
    xfer.address = 64'(LoadArea + 4 * longint'($urandom_range(0, 1 << 20)));
    queue_read(int'(DMA_READ_SEM), xfer, 4, 0);
  endfunction

  function automatic void queue_record();
    hn_xfer_t xfer = '0;
    logic [255:0] payload;
    for (int i = 0; i < 8; i++) payload[32*i+:32] = $urandom();
    xfer.address = 64'(RecordArea + 32 * longint'($urandom_range(0, 1 << 16)));
    queue_write(int'(DMA_WRITE_RECORD), xfer, payload, 0);
  endfunction

  function automatic void queue_sem_write();
    hn_xfer_t xfer = '0;
    logic [255:0] payload = '0;
    payload[31:0] = $urandom();
    xfer.address  = 64'(RecordArea + 4 * longint'($urandom_range(0, 1 << 18)));
    queue_write(int'(DMA_WRITE_SEM), xfer, payload, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  function automatic bit cancelled_cmd(hn_seq_t seq);
    return seq_map.exists(seq_key(seq)) && recs[seq_map[seq_key(seq)]].cancelled;
  endfunction

  // Offer queued commands; a cancelled command is withdrawn, as the command processor does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_dma_read_valid  <= 1'b0;
      cmd_dma_write_valid <= 1'b0;
      cmd_dma_read_cmd    <= '0;
      cmd_dma_write_cmd   <= '0;
    end else begin
      if (cmd_dma_read_valid && (dma_cmd_read_ready || cancelled_cmd(cmd_dma_read_cmd.seq))) begin
        void'(read_queue.pop_front());
      end
      while (read_queue.size() > 0 && cancelled_cmd(
          read_queue[0].seq
      ))
      void'(read_queue.pop_front());
      if (!cmd_dma_read_valid || dma_cmd_read_ready || cancelled_cmd(cmd_dma_read_cmd.seq)) begin
        if (read_queue.size() > 0 && $urandom_range(99) >= read_gap_pct) begin
          cmd_dma_read_valid <= 1'b1;
          cmd_dma_read_cmd   <= read_queue[0];
        end else begin
          cmd_dma_read_valid <= 1'b0;
        end
      end
      if (cmd_dma_write_valid && (dma_cmd_write_ready || cancelled_cmd(
              cmd_dma_write_cmd.seq
          ))) begin
        void'(write_queue.pop_front());
      end
      while (write_queue.size() > 0 && cancelled_cmd(
          write_queue[0].seq
      ))
      void'(write_queue.pop_front());
      if (!cmd_dma_write_valid || dma_cmd_write_ready || cancelled_cmd(cmd_dma_write_cmd.seq)) begin
        if (write_queue.size() > 0 && $urandom_range(99) >= write_gap_pct) begin
          cmd_dma_write_valid <= 1'b1;
          cmd_dma_write_cmd   <= write_queue[0];
        end else begin
          cmd_dma_write_valid <= 1'b0;
        end
      end
    end
  end

  // Read random buffer words to cause bank conflicts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interfere_valid <= 1'b0;
      interfere_req   <= '0;
    end else if (!interfere_valid || port_req_ready[PortInterfere]) begin
      interfere_valid                <= ($urandom_range(99) < interfere_pct);
      interfere_req.write            <= 1'b0;
      interfere_req.region           <= '0;
      interfere_req.region.bank_log2 <= 2'd3;
      interfere_req.region.row_count <= 12'(GB_ROWS);
      interfere_req.index            <= GB_INDEX_W'($urandom());
    end
  end

  // Put idle banks to sleep at random and wake them on demand, as the power manager does
  int sleep_pct = 0;
  int bank_sleeps = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_gbuf_sleep_req <= '0;
    end else begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        // Hold a request until the bank has acknowledged it, then wake the bank for a waiting access
        if (gbuf_power_bank_demand[bank] && (!power_gbuf_sleep_req[bank] || u_gbuf.bank_sleep_ack[bank])) begin
          power_gbuf_sleep_req[bank] <= 1'b0;
        end else if (!power_gbuf_sleep_req[bank] && $urandom_range(999) < 10 * sleep_pct) begin
          power_gbuf_sleep_req[bank] <= 1'b1;
          bank_sleeps++;
        end
      end
    end
  end

  // Weight ring: hand out slots in order while there is room
  // The slot output is updated with the other monitors, after the design has sampled it
  initial wpath_dma_reserve_slot = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpath_dma_reserve_ready <= 1'b0;
    end else begin
      wpath_dma_reserve_ready <= !ring_closed && ($urandom_range(99) < reserve_ready_pct) &&
          (ring_used + 16 <= WRING_SLOTS);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // Find the open weight stream with beats left to reserve
  function automatic int open_weight_stream();
    foreach (recs[i]) begin
      if (!recs[i].is_write && recs[i].kind == int'(DMA_READ_WEIGHTS) && !recs[i].done
          && !recs[i].cancelled && recs[i].desc_beats < 64'(recs[i].weight_beats))
        return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > Watchdog) begin
        $display("FAIL: watchdog expired at cycle %0d", cycle);
        failed++;
        $display("tb_hn_dma: %0d passed, %0d failed", passed, failed);
        $finish;
      end
      if (!m_axi_rready) rready_low_cycles++;

      // Reservations; desc_beats counts reserved beats of a weight stream
      if (dma_wpath_reserve_valid && wpath_dma_reserve_ready) begin
        int stream;
        stream = open_weight_stream();
        if (stream < 0) begin
          check(0, "ring reservation without an open weight stream");
        end else begin
          for (int i = 0; i < int'(dma_wpath_reserve_beats); i++) begin
            automatic int slot = (ring_pointer + i) % WRING_SLOTS;
            ring_owner[slot] = stream;
            ring_beat[slot]  = int'(recs[stream].desc_beats) + i;
            ring_full[slot]  = 1;
          end
          recs[stream].desc_beats += 64'(dma_wpath_reserve_beats);
          ring_pointer = (ring_pointer + int'(dma_wpath_reserve_beats)) % WRING_SLOTS;
          wpath_dma_reserve_slot <= WRING_SLOT_W'(ring_pointer);
          ring_used += int'(dma_wpath_reserve_beats);
        end
      end

      // Ring writes land in reserved slots with the stream's data
      if (dma_wpath_write_valid) begin
        automatic int slot = int'(dma_wpath_write_slot);
        if (!ring_full[slot]) begin
          check(0, $sformatf("ring write to unreserved slot %0d", slot));
        end else begin
          automatic int stream = ring_owner[slot];
          logic [127:0] expected;
          expected = memory_beat(recs[stream].xfer.address + 16 * longint'(ring_beat[slot]));
          if (dma_wpath_write_data !== expected) begin
            check(0, $sformatf(
                  "ring slot %0d beat %0d: %h, expected %h",
                  slot,
                  ring_beat[slot],
                  dma_wpath_write_data,
                  expected
                  ));
          end
          recs[stream].weight_written++;
          ring_full[slot] = 0;
          ring_used--;
        end
      end

      // Descriptor beats
      if (dma_cmd_desc_valid) begin
        automatic int key = seq_key(dma_cmd_desc_beat.seq);
        if (!seq_map.exists(key)) begin
          check(0, "descriptor beat for an unknown sequence");
        end else begin
          automatic int index = seq_map[key];
          logic [127:0] expected;
          expected = memory_beat(recs[index].xfer.address + 16 * longint'(dma_cmd_desc_beat.beat));
          if (recs[index].desc_beats[dma_cmd_desc_beat.beat]) begin
            check(0, $sformatf("descriptor beat %0d delivered twice", dma_cmd_desc_beat.beat));
          end
          if (dma_cmd_desc_beat.data !== expected) begin
            check(0, $sformatf(
                  "descriptor beat %0d data %h, expected %h",
                  dma_cmd_desc_beat.beat,
                  dma_cmd_desc_beat.data,
                  expected
                  ));
          end
          recs[index].desc_beats[dma_cmd_desc_beat.beat] = 1'b1;
        end
      end

      // Semaphore values match an open semaphore read
      if (dma_cmd_sem_valid) begin
        automatic bit matched = 0;
        foreach (recs[i]) begin
          if (!matched && !recs[i].is_write && recs[i].kind == int'(DMA_READ_SEM) && !recs[i].done
              && !recs[i].sem_seen) begin
            logic [31:0] expected;
            expected =
                32'(memory_word(recs[i].xfer.address & ~64'h7) >> (32 * recs[i].xfer.address[2]));
            if (expected == dma_cmd_sem_value) begin
              recs[i].sem_seen = 1;
              matched = 1;
            end
          end
        end
        check(matched, $sformatf("semaphore value %h matches no open read", dma_cmd_sem_value));
      end

      // Count the store's own error reports, and grants while the buffer clears itself
      if (u_dma.store_ecc_valid) store_ecc_reports++;
      if (u_dma.u_wdata.beat_out_ready && u_dma.u_wdata.beat_flagged
          && u_dma.u_wdata.beat_cancelled)
        cancelled_flagged_beats++;
      if (gbuf_regs_clearing && port_req_ready != '0) clear_grants++;
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_stream_beats == 0) w_stream_first = cycle;
        w_stream_last = cycle;
        w_stream_beats++;
      end

      if (dma_cmd_read_done_valid) complete(dma_cmd_read_done, 0);
      if (dma_cmd_write_done_valid) complete(dma_cmd_write_done, 1);
    end
  end

  // Check that a failed command names a burst start inside the failing area
  function automatic void check_error_address(logic [AXI_ADDR_W-1:0] address, bit is_write,
                                              hn_seq_t seq);
    longint unsigned base;
    longint unsigned size;
    base = is_write ? u_mem.write_error_base : u_mem.read_error_base;
    size = is_write ? u_mem.write_error_size : u_mem.read_error_size;
    check(address[3:0] == 4'd0 && longint'(address) >= base && longint'(address) < base + size,
          $sformatf(
          "sequence %0d.%0d: error address %h outside %h..%h",
          seq.job,
          seq.desc,
          address,
          base,
          base + size - 1
          ));
  endfunction

  // Check a finished command against the transfer semantics
  function automatic void complete(hn_dma_rsp_t response, bit is_write);
    int key = seq_key(response.seq);
    int index;
    if (!seq_map.exists(key)) begin
      check(0, $sformatf("done for unknown sequence %0d.%0d", response.seq.job, response.seq.desc));
      return;
    end
    index = seq_map[key];
    if (recs[index].is_write != is_write || recs[index].done) begin
      check(0, $sformatf("unexpected done for sequence %0d.%0d", response.seq.job, response.seq.desc
            ));
      return;
    end
    recs[index].done = 1;
    outstanding--;
    check(!recs[index].cancelled, $sformatf(
          "done for cancelled sequence %0d.%0d", response.seq.job, response.seq.desc));
    check(
        response.error == recs[index].expect_error
          && (response.resp == (recs[index].expect_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY)),
        $sformatf(
        "sequence %0d.%0d: error %0d resp %0d, expected error %0d",
        response.seq.job,
        response.seq.desc,
        response.error,
        response.resp,
        recs[index].expect_error
        ));
    check(
        response.ecc_error == recs[index].expect_ecc
          && (!recs[index].expect_ecc || response.ecc_location == recs[index].ecc_location),
        $sformatf(
        "sequence %0d.%0d: ecc_error %0d at bank %0d row %0d, expected %0d at bank %0d row %0d",
        response.seq.job,
        response.seq.desc,
        response.ecc_error,
        response.ecc_location.bank,
        response.ecc_location.row,
        recs[index].expect_ecc,
        recs[index].ecc_location.bank,
        recs[index].ecc_location.row
        ));
    if (recs[index].expect_error) begin
      check_error_address(response.address, is_write, response.seq);
      resync(index);
      return;
    end
    if (!is_write) begin
      case (recs[index].kind)
        int'(DMA_READ_TILE): check_load(index);
        int'(DMA_READ_DESC):
        check(recs[index].desc_beats == '1, $sformatf(
              "descriptor %0d.%0d missing beats %h",
              response.seq.job,
              response.seq.desc,
              ~recs[index].desc_beats
              ));
        int'(DMA_READ_WEIGHTS):
        check(recs[index].weight_written == recs[index].weight_beats, $sformatf(
              "weights wrote %0d of %0d beats", recs[index].weight_written, recs[index].weight_beats
              ));
        default: check(recs[index].sem_seen, "semaphore done before its value");
      endcase
    end else if (recs[index].expect_ecc) begin
      check_flagged_store(index);
    end else begin
      check_store(index);
    end
  endfunction

  function automatic void check_load(int index);
    logic [63:0] words[$];
    int mismatches = 0;
    load_image(recs[index].xfer, words);
    foreach (words[w]) begin
      int bank;
      int row;
      locate(recs[index].xfer.region, w, bank, row);
      if (buffer_peek(bank, row) !== words[w]) begin
        if (mismatches < 4) begin
          $display("  load word %0d (bank %0d row %0d): %h, expected %h", w, bank, row,
                   buffer_peek(bank, row), words[w]);
        end
        mismatches++;
      end
      shadow[bank][row] = words[w];
    end
    check(mismatches == 0, $sformatf(
          "load %0d.%0d: %0d of %0d words wrong",
          recs[index].seq.job,
          recs[index].seq.desc,
          mismatches,
          words.size()
          ));
  endfunction

  // Bytes a write command should leave in memory
  function automatic void write_image(int index, ref longint unsigned addrs[$],
                                      ref byte unsigned values[$]);
    addrs.delete();
    values.delete();
    case (recs[index].kind)
      int'(DMA_WRITE_TILE): begin
        longint unsigned words[$];
        store_addresses(recs[index].xfer, words);
        foreach (words[w]) begin
          int bank;
          int row;
          locate(recs[index].xfer.region, w, bank, row);
          for (int b = 0; b < 8; b++) begin
            addrs.push_back(words[w] + longint'(b));
            values.push_back(shadow[bank][row][8*b+:8]);
          end
        end
      end
      int'(DMA_WRITE_RECORD): begin
        for (int b = 0; b < 32; b++) begin
          addrs.push_back(recs[index].xfer.address + longint'(b));
          values.push_back(recs[index].payload[8*b+:8]);
        end
      end
      default: begin
        for (int b = 0; b < 4; b++) begin
          addrs.push_back(recs[index].xfer.address + longint'(b));
          values.push_back(recs[index].payload[8*b+:8]);
        end
      end
    endcase
  endfunction

  function automatic void check_store(int index);
    longint unsigned addrs[$];
    byte unsigned values[$];
    int mismatches = 0;
    write_image(index, addrs, values);
    foreach (addrs[i]) begin
      if (u_mem.peek(addrs[i]) !== values[i]) begin
        if (mismatches < 4)
          $display("  store byte %h: %h, expected %h", addrs[i], u_mem.peek(addrs[i]), values[i]);
        mismatches++;
      end
      expected_store[addrs[i]] = values[i];
    end
    check(mismatches == 0, $sformatf(
          "store %0d.%0d: %0d of %0d bytes wrong",
          recs[index].seq.job,
          recs[index].seq.desc,
          mismatches,
          addrs.size()
          ));
  endfunction

  // Find the write burst that holds a beat, from the bursts the memory accepted
  function automatic void burst_of(longint unsigned beat, output longint unsigned first,
                                   output longint unsigned last);
    first = 0;
    last  = 0;
    for (int i = u_mem.aw_addr_log.size() - 1; i >= 0; i--) begin
      if (beat >= u_mem.aw_addr_log[i]
          && beat < u_mem.aw_addr_log[i] + 16 * (longint'(u_mem.aw_len_log[i]) + 1)) begin
        first = u_mem.aw_addr_log[i];
        last  = first + 16 * longint'(u_mem.aw_len_log[i]);
        return;
      end
    end
  endfunction

  // A store that read flagged words leaves memory as before from the beat of each flagged word
  // to the end of its burst, and writes every other byte
  function automatic void check_flagged_store(int index);
    longint unsigned addrs[$];
    byte unsigned values[$];
    bit held_beats[longint unsigned];
    int mismatches = 0;
    int strobed = 0;
    int held = 0;
    foreach (flagged_words[f]) begin
      if (flagged_words[f].rec == index) begin
        longint unsigned first;
        longint unsigned last;
        longint unsigned beat;
        beat = flagged_words[f].address & ~64'hF;
        burst_of(beat, first, last);
        check(last != 0, $sformatf("no write burst holds flagged word %h", beat));
        for (longint unsigned held_beat = beat; held_beat <= last; held_beat += 16) begin
          held_beats[held_beat] = 1;
        end
      end
    end
    foreach (held_beats[beat]) if (u_mem.strobed_beats.exists(beat)) strobed++;
    write_image(index, addrs, values);
    foreach (addrs[i]) begin
      byte unsigned expected;
      if (held_beats.exists(addrs[i] & ~64'hF)) begin
        expected = expected_store.exists(addrs[i]) ? expected_store[addrs[i]] :
            u_mem.background(addrs[i]);
        held++;
      end else begin
        expected = values[i];
      end
      if (u_mem.peek(addrs[i]) !== expected) begin
        if (mismatches < 4)
          $display(
              "  flagged store byte %h: %h, expected %h", addrs[i], u_mem.peek(addrs[i]), expected
          );
        mismatches++;
      end
      expected_store[addrs[i]] = expected;
    end
    $display("tb_hn_dma: store %0d.%0d held %0d bytes in %0d beats after its flagged words",
             recs[index].seq.job, recs[index].seq.desc, held, held_beats.num());
    check(strobed == 0, $sformatf(
          "store %0d.%0d: %0d beats strobed after a flagged word in their burst",
          recs[index].seq.job,
          recs[index].seq.desc,
          strobed
          ));
    check(held > 0, "flagged store held no byte");
    check(mismatches == 0, $sformatf(
          "flagged store %0d.%0d: %0d of %0d bytes wrong",
          recs[index].seq.job,
          recs[index].seq.desc,
          mismatches,
          addrs.size()
          ));
  endfunction

  // Accept whatever a failed or cancelled command left, byte by byte old or new
  function automatic void resync(int index);
    if (recs[index].is_write) begin
      longint unsigned addrs[$];
      byte unsigned values[$];
      int bad = 0;
      write_image(index, addrs, values);
      foreach (addrs[i]) begin
        byte unsigned old_value;
        old_value = expected_store.exists(addrs[i]) ? expected_store[addrs[i]] :
            u_mem.background(addrs[i]);
        if (u_mem.peek(addrs[i]) != old_value && u_mem.peek(addrs[i]) != values[i]) bad++;
        expected_store[addrs[i]] = u_mem.peek(addrs[i]);
      end
      check(bad == 0, $sformatf(
            "aborted write %0d.%0d left %0d foreign bytes",
            recs[index].seq.job,
            recs[index].seq.desc,
            bad
            ));
    end else if (recs[index].kind == int'(DMA_READ_TILE)) begin
      logic [63:0] words[$];
      int bad = 0;
      load_image(recs[index].xfer, words);
      foreach (words[w]) begin
        int bank;
        int row;
        locate(recs[index].xfer.region, w, bank, row);
        if (buffer_peek(bank, row) !== shadow[bank][row] && buffer_peek(bank, row) !== words[w])
          bad++;
        shadow[bank][row] = buffer_peek(bank, row);
      end
      check(bad == 0, $sformatf(
            "aborted load %0d.%0d left %0d foreign words",
            recs[index].seq.job,
            recs[index].seq.desc,
            bad
            ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  task automatic wait_all(string phase, longint unsigned limit = 400_000);
    longint unsigned start = cycle;
    while ((outstanding > 0 || read_queue.size() > 0 || write_queue.size() > 0 || cmd_dma_read_valid
            || cmd_dma_write_valid || !dma_cmd_idle) && cycle - start < limit) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    check(outstanding == 0 && dma_cmd_idle, $sformatf(
          "%s: %0d commands unfinished, idle %0d", phase, outstanding, dma_cmd_idle));
    foreach (recs[i]) recs[i].done = 1;
    outstanding = 0;
    next_row = 0;
  endtask

  task automatic init_buffer();
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int row = 0; row < GB_ROWS; row++) begin
        logic [63:0] value = {$urandom(), $urandom()};
        buffer_poke(bank, row, value);
        shadow[bank][row] = value;
      end
    end
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait out the clear that follows every reset, in which the buffer grants no request
  task automatic wait_clear();
    longint unsigned start;
    repeat (2) @(posedge clk);
    start = cycle;
    check(gbuf_regs_clearing, "buffer not clearing after reset");
    while (gbuf_regs_clearing && cycle - start < 2 * GB_CLEAR_CYCLES) @(posedge clk);
    $display("tb_hn_dma: buffer clear ended %0d cycles after reset", cycle - start + 2);
    check(!gbuf_regs_clearing, "buffer clear never ended");
  endtask

  task automatic set_knobs(int latency_max, int ready_pct, int interfere);
    u_mem.max_latency = latency_max;
    u_mem.min_latency = 1;
    u_mem.ar_ready_pct = ready_pct;
    u_mem.aw_ready_pct = ready_pct;
    u_mem.w_ready_pct = ready_pct;
    u_mem.r_valid_pct = ready_pct;
    u_mem.b_valid_pct = ready_pct;
    interfere_pct = interfere;
    reserve_ready_pct = ready_pct;
  endtask

  task automatic phase_directed();
    hn_xfer_t xfer;
    $display("tb_hn_dma: directed loads, stores, descriptor, weights, semaphores");
    set_knobs(40, 100, 0);

    // Pad on every side, half-beat start, odd run
    xfer = '0;
    xfer.address = 64'(LoadArea + 64'h1008);
    xfer.run_bytes = 16'(24);
    xfer.count1 = 16'd3;
    xfer.count2 = 16'd2;
    xfer.count3 = 16'd2;
    xfer.stride1 = 32'd40;
    xfer.stride2 = 32'd200;
    xfer.stride3 = 32'd4088;
    xfer.pad_before1 = 8'd1;
    xfer.pad_after1 = 8'd2;
    xfer.pad_before2 = 8'd1;
    xfer.pad_after2 = 8'd1;
    xfer.region = new_region(tile_words(xfer, 1));
    queue_read(int'(DMA_READ_TILE), xfer, 0, 0);
    wait_all("directed load");

    // One long run across 4 KB boundaries
    xfer = '0;
    xfer.address = 64'(LoadArea + 64'h2F88);
    xfer.run_bytes = 16'(8 * 700);
    xfer.count1 = 16'd1;
    xfer.count2 = 16'd1;
    xfer.count3 = 16'd1;
    xfer.region = new_region(700);
    queue_read(int'(DMA_READ_TILE), xfer, 0, 0);
    wait_all("long load");

    queue_desc();
    queue_weights(40);
    queue_sem_read();
    wait_all("descriptor, weights and semaphore");

    // Store a loaded region back, half-beat aligned
    xfer = '0;
    xfer.address = 64'(StoreArea + 64'hFF8);
    xfer.run_bytes = 16'(40);
    xfer.count1 = 16'd4;
    xfer.count2 = 16'd3;
    xfer.count3 = 16'd1;
    xfer.stride1 = 32'd48;
    xfer.stride2 = 32'd400;
    xfer.stride3 = 32'd0;
    xfer.region = new_region(tile_words(xfer, 0));
    queue_write(int'(DMA_WRITE_TILE), xfer, '0, 0);
    queue_record();
    queue_sem_write();
    wait_all("directed store, record and semaphore");
    compare_buffer("directed");
    compare_memory("directed");
  endtask

  task automatic phase_random(int commands, int latency_max, int ready_pct, int interfere);
    $display(
        "tb_hn_dma: random mix of %0d commands, latency up to %0d, ready %0d%%, conflicts %0d%%",
        commands, latency_max, ready_pct, interfere);
    set_knobs(latency_max, ready_pct, interfere);
    for (int n = 0; n < commands; n++) begin
      int choice = $urandom_range(99);
      if (next_row > GB_ROWS - 700) wait_all("random batch");
      if (choice < 40) queue_tile_load(500);
      else if (choice < 60) queue_tile_store(500);
      else if (choice < 68) queue_desc();
      else if (choice < 78) queue_weights($urandom_range(1, 80));
      else if (choice < 84) queue_sem_read();
      else if (choice < 92) queue_record();
      else queue_sem_write();
      while (outstanding > 12) @(posedge clk);
    end
    wait_all("random mix");
    compare_buffer("random mix");
    compare_memory("random mix");
  endtask

  task automatic phase_errors();
    hn_xfer_t xfer;
    $display("tb_hn_dma: read and write error responses");
    set_knobs(200, 80, 10);
    u_mem.read_error_base  = ReadErrorArea + 64'h400;
    u_mem.read_error_size  = 64'h100;
    u_mem.write_error_base = WriteErrorArea + 64'h200;
    u_mem.write_error_size = 64'h100;
    for (int n = 0; n < 6; n++) queue_tile_load(300);

    // A load whose middle bursts fail among many outstanding reads
    xfer = '0;
    xfer.address = 64'(ReadErrorArea);
    xfer.run_bytes = 16'(8 * 256);
    xfer.count1 = 16'd1;
    xfer.count2 = 16'd1;
    xfer.count3 = 16'd1;
    xfer.region = new_region(256);
    queue_read(int'(DMA_READ_TILE), xfer, 0, 1);
    for (int n = 0; n < 6; n++) queue_tile_load(300);

    // A store with one failing burst
    xfer = '0;
    xfer.address = 64'(WriteErrorArea);
    xfer.run_bytes = 16'(8 * 200);
    xfer.count1 = 16'd1;
    xfer.count2 = 16'd1;
    xfer.count3 = 16'd1;
    xfer.region = new_region(200);
    queue_write(int'(DMA_WRITE_TILE), xfer, '0, 1);
    queue_tile_store(300);
    wait_all("errors");
    u_mem.read_error_size  = 0;
    u_mem.write_error_size = 0;
    compare_buffer("errors");
    compare_memory("errors");
  endtask

  // Whether a command from an index on waits in the DMA input register
  function automatic bit held_cancellable(int first);
    if (u_dma.u_read.u_slots.command_valid_q && seq_map.exists(
            seq_key(u_dma.u_read.u_slots.command_q.seq)
        ) && seq_map[seq_key(
            u_dma.u_read.u_slots.command_q.seq
        )] >= first) begin
      return 1;
    end
    if (u_dma.u_write.u_slots.command_valid_q && seq_map.exists(
            seq_key(u_dma.u_write.u_slots.command_q.seq)
        ) && seq_map[seq_key(
            u_dma.u_write.u_slots.command_q.seq
        )] >= first) begin
      return 1;
    end
    return 0;
  endfunction

  // Count commands from an index on that the DMA has taken and not finished
  function automatic int taken_since(int first);
    int taken = 0;
    for (int i = first; i < recs.size(); i++) begin
      bit queued = 0;
      foreach (read_queue[q]) if (read_queue[q].seq == recs[i].seq) queued = 1;
      foreach (write_queue[q]) if (write_queue[q].seq == recs[i].seq) queued = 1;
      if (!queued && !recs[i].done) taken++;
    end
    return taken;
  endfunction

  task automatic phase_cancel();
    hn_seq_t cancel;
    int first;
    $display("tb_hn_dma: cancel in mid-traffic");
    set_knobs(300, 80, 10);
    next_job++;
    next_desc = 250;
    first = recs.size();
    for (int n = 0; n < 10; n++) begin
      if (n % 3 == 0) queue_tile_store(800);
      else if (n % 5 == 1) queue_weights(64);
      else queue_tile_load(800);
    end
    queue_desc();

    // Wait until reads and writes are outstanding, then cancel the fifth command and younger
    begin
      longint unsigned start = cycle;
      while (!(taken_since(
          first + 4
      ) > 1 && u_mem.reads_outstanding + u_mem.writes_outstanding > 12) &&
          cycle - start < 5000) begin
        @(posedge clk);
      end
    end

    // Prefer the moment a command to be cancelled sits in the input register of the DMA
    begin
      longint unsigned start = cycle;
      @(negedge clk);
      while (!held_cancellable(first + 4) && cycle - start < 3000) @(negedge clk);
      if (held_cancellable(first + 4)) $display("tb_hn_dma: cancel meets a held command");
    end
    cancel = recs[first+4].seq;
    $display("tb_hn_dma: cancel %0d.%0d with %0d reads and %0d writes outstanding", cancel.job,
             cancel.desc, u_mem.reads_outstanding, u_mem.writes_outstanding);
    check(u_mem.reads_outstanding > 0 && u_mem.writes_outstanding > 0,
          "cancel: no traffic in flight");
    $display("tb_hn_dma: %0d cancelled commands already taken by the DMA", taken_since(first + 4));
    check(taken_since(first + 4) > 0, "cancel: no cancelled command was in progress");
    for (int i = first + 4; i < recs.size(); i++) begin
      if (!recs[i].done) recs[i].cancelled = 1;
    end
    cmd_dma_cancel_valid = 1'b1;
    cmd_dma_cancel_seq   = cancel;
    @(negedge clk);
    cmd_dma_cancel_valid = 1'b0;

    // Drop commands not yet offered, as the command processor would
    for (int i = first + 4; i < recs.size(); i++) begin
      if (!recs[i].done) outstanding--;
    end
    begin
      longint unsigned start = cycle;
      while (!dma_cmd_idle && cycle - start < 20_000) @(posedge clk);
      check(dma_cmd_idle, "cancel: DMA never became idle");
    end
    wait_all("cancel");
    for (int i = first + 4; i < recs.size(); i++) resync(i);
    for (int i = WRING_SLOTS - 1; i >= 0; i--) ring_full[i] = 0;
    ring_used = 0;
    check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0,
          "cancel: AXI traffic left outstanding");
    compare_buffer("cancel");
    compare_memory("cancel");

    // The next job runs normally
    next_job++;
    next_desc = 0;
    for (int n = 0; n < 4; n++) queue_tile_load(300);
    queue_tile_store(300);
    queue_weights(20);
    wait_all("after cancel");
    compare_buffer("after cancel");
    compare_memory("after cancel");
  endtask

  // Flip one or two stored bits of a region word and give its location
  task automatic corrupt_word(hn_region_t region, int index, int first_bit, bit second,
                              output hn_gb_location_t location);
    int bank;
    int row;
    int second_bit;
    locate(region, index, bank, row);
    buffer_flip(bank, row, first_bit);
    if (second) begin
      second_bit = (first_bit + $urandom_range(1, GB_CODE_W - 1)) % GB_CODE_W;
      buffer_flip(bank, row, second_bit);
      $display("tb_hn_dma: flipped bits %0d and %0d of region word %0d (bank %0d row %0d)",
               first_bit, second_bit, index, bank, row);
    end else begin
      $display("tb_hn_dma: flipped bit %0d of region word %0d (bank %0d row %0d)", first_bit,
               index, bank, row);
    end
    location.bank = GB_BANK_W'(bank);
    location.row  = GB_ROW_W'(row);
  endtask

  // Give a region fresh random words
  function automatic void fill_region(hn_region_t region, int words);
    for (int index = 0; index < words; index++) begin
      int bank;
      int row;
      locate(region, index, bank, row);
      shadow[bank][row] = {$urandom(), $urandom()};
      buffer_poke(bank, row, shadow[bank][row]);
    end
  endfunction

  // Rewrite a corrupted word with its good value and check bits
  function automatic void repair_word(hn_region_t region, int index);
    int bank;
    int row;
    locate(region, index, bank, row);
    buffer_poke(bank, row, shadow[bank][row]);
  endfunction

  // One plain run of words at a fresh memory address
  function automatic hn_xfer_t plain_store(int words, longint unsigned offset);
    hn_xfer_t xfer;
    xfer = '0;
    xfer.address = 64'(next_store + offset);
    xfer.run_bytes = 16'(8 * words);
    xfer.count1 = 16'd1;
    xfer.count2 = 16'd1;
    xfer.count3 = 16'd1;
    xfer.region = new_region(words);
    fill_region(xfer.region, words);
    next_store += 64'h10_0000;
    return xfer;
  endfunction

  task automatic phase_ecc();
    hn_xfer_t xfer;
    hn_gb_location_t location;
    hn_gb_location_t unused_location;
    int index;
    int reports;
    longint unsigned start;
    bit returned;

    // Two double-bit errors in two bursts of one store. The store starts 8 bytes below a burst
    // boundary, so its first burst holds one word, word 11 is the low word of its beat and word 100
    // the high word of its beat.
    $display("tb_hn_dma: uncorrectable words on a live store");
    set_knobs(60, 90, 0);
    reports = store_ecc_reports;
    xfer = plain_store(150, 64'h1F8);
    corrupt_word(xfer.region, 11, $urandom_range(GB_CODE_W - 1), 1, location);
    corrupt_word(xfer.region, 100, $urandom_range(GB_CODE_W - 1), 1, unused_location);
    queue_write(int'(DMA_WRITE_TILE), xfer, '0, 0);
    index = recs.size() - 1;
    recs[index].expect_ecc = 1;
    recs[index].ecc_location = location;
    flagged_words.push_back('{index, xfer.address + 8 * 11});
    flagged_words.push_back('{index, xfer.address + 8 * 100});
    wait_all("uncorrectable words");
    check(store_ecc_reports > reports, "uncorrectable words: the store reported no error");
    repair_word(xfer.region, 11);
    repair_word(xfer.region, 100);

    // Single-bit errors in data and check bits are corrected and not reported
    $display("tb_hn_dma: correctable words on a live store");
    reports = store_ecc_reports;
    xfer = plain_store(80, 64'h0);
    for (int word = 5; word < 80; word += 17) begin
      corrupt_word(xfer.region, word, (word == 5) ? $urandom_range(GB_CODE_W - 1, WORD_W
                   ) : $urandom_range(WORD_W - 1), 0, unused_location);
    end
    queue_write(int'(DMA_WRITE_TILE), xfer, '0, 0);
    wait_all("correctable words");
    check(store_ecc_reports == reports, "correctable words: the store reported an error");
    for (int word = 5; word < 80; word += 17) repair_word(xfer.region, word);

    // An uncorrectable word read for a store that is cancelled before the word's beat leaves.
    // With WREADY low the first two beats fill the output register, and word 9 waits in the
    // data queue of beat 4.
    $display("tb_hn_dma: uncorrectable word on a cancelled store");
    next_job++;
    next_desc = 0;
    reports = store_ecc_reports;
    u_mem.w_ready_pct = 0;
    xfer = plain_store(200, 64'h0);
    corrupt_word(xfer.region, 9, $urandom_range(GB_CODE_W - 1), 1, location);
    queue_write(int'(DMA_WRITE_TILE), xfer, '0, 0);
    index = recs.size() - 1;
    start = cycle;
    returned = 0;
    while (!returned && cycle - start < 5000) begin
      @(posedge clk);
      for (int lane = 0; lane < 2; lane++) begin
        if (gbuf_dma_read_data_valid[lane] && gbuf_dma_read_data_error[lane]
            && gbuf_dma_read_data_location[lane] == location)
          returned = 1;
      end
    end
    check(returned, "cancelled store: the flagged word was never read");
    repeat (10) @(posedge clk);
    @(negedge clk);
    recs[index].cancelled = 1;
    outstanding--;
    cmd_dma_cancel_valid = 1'b1;
    cmd_dma_cancel_seq   = recs[index].seq;
    @(negedge clk);
    cmd_dma_cancel_valid = 1'b0;
    u_mem.w_ready_pct = 100;
    start = cycle;
    while (!dma_cmd_idle && cycle - start < 20_000) @(posedge clk);
    wait_all("cancelled store");
    resync(index);
    check(cancelled_flagged_beats > 0, "cancelled store: no flagged beat left after the cancel");
    check(store_ecc_reports == reports, "cancelled store: the flagged word was reported");
    repair_word(xfer.region, 9);

    // The next store answers without an error
    next_job++;
    next_desc = 0;
    queue_tile_store(300);
    wait_all("after the cancelled store");
    compare_buffer("buffer errors");
    compare_memory("buffer errors");
  endtask

  task automatic phase_throughput();
    hn_xfer_t xfer;
    longint unsigned start;
    longint unsigned beats;
    real rate;
    $display("tb_hn_dma: throughput at a fixed 300-cycle latency");
    set_knobs(300, 100, 0);
    u_mem.min_latency = 300;
    rready_low_cycles = 0;
    xfer = '0;
    xfer.address = 64'(LoadArea);
    xfer.run_bytes = 16'(8 * 1024);
    xfer.stride1 = 32'(8 * 1024);
    xfer.count1 = 16'd8;
    xfer.count2 = 16'd1;
    xfer.count3 = 16'd1;
    xfer.region = '0;
    xfer.region.bank_log2 = 2'd3;
    xfer.region.row_count = 12'd1024;
    start = cycle;
    beats = u_mem.r_beats;
    queue_read(int'(DMA_READ_TILE), xfer, 0, 0);
    wait_all("read throughput");
    beats = u_mem.r_beats - beats;
    rate  = real'(beats) / real'(cycle - start);
    $display(
        "tb_hn_dma: read %0d beats in %0d cycles, %0.3f beats per cycle, %0d outstanding at most",
        beats, cycle - start, rate, u_mem.reads_outstanding_max);
    check(rate > 0.85, $sformatf("read throughput %0.3f beats per cycle", rate));
    check(u_mem.reads_outstanding_max == DMA_READ_TAGS, $sformatf(
          "read bursts in flight peaked at %0d", u_mem.reads_outstanding_max));
    check(rready_low_cycles == 0, $sformatf("RREADY low for %0d cycles", rready_low_cycles));

    xfer.address = 64'(StoreArea + 64'h800_0000);
    start = cycle;
    beats = u_mem.w_beats;
    w_stream_beats = 0;
    queue_write(int'(DMA_WRITE_TILE), xfer, '0, 0);
    wait_all("write throughput");
    beats = u_mem.w_beats - beats;
    rate  = real'(beats) / real'(cycle - start);
    $display(
        "tb_hn_dma: wrote %0d beats in %0d cycles, %0.3f beats per cycle, %0d outstanding at most",
        beats, cycle - start, rate, u_mem.writes_outstanding_max);
    check(rate > 0.85, $sformatf("write throughput %0.3f beats per cycle", rate));

    // The store streams its buffer reads at one beat a cycle once its first beat leaves
    rate = real'(w_stream_beats) / real'(w_stream_last - w_stream_first + 1);
    $display("tb_hn_dma: store beats %0d from cycle %0d to %0d, %0.4f beats per cycle",
             w_stream_beats, w_stream_first, w_stream_last, rate);
    check(rate > 0.99, $sformatf("store streamed %0.4f beats per cycle", rate));
    compare_buffer("throughput");
    compare_memory("throughput");
  endtask

  task automatic phase_reset();
    $display("tb_hn_dma: reset under traffic");
    set_knobs(100, 80, 10);
    for (int n = 0; n < 8; n++) begin
      if (n % 2 == 0) queue_tile_load(300);
      else queue_tile_store(300);
    end
    repeat (300) @(posedge clk);
    do_reset(3);
    read_queue.delete();
    write_queue.delete();
    foreach (recs[i]) recs[i].done = 1;
    outstanding = 0;
    for (int i = WRING_SLOTS - 1; i >= 0; i--) ring_full[i] = 0;
    ring_used = 0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      // The clear after reset zeroes every word
      for (int row = 0; row < GB_ROWS; row++) shadow[bank][row] = '0;
    end
    foreach (u_mem.store[addr]) expected_store[addr] = u_mem.store[addr];
    next_row = 0;
    next_job++;
    next_desc = 0;

    // Offer a command in the first cycle after reset
    queue_tile_load(200);
    queue_tile_store(200);
    wait_clear();
    wait_all("after reset");
    compare_buffer("after reset");
    compare_memory("after reset");
  endtask

  // Count reads from an index on that have not finished, weight reads apart
  function automatic int reads_open(int first, bit weights);
    int open = 0;
    for (int i = first; i < recs.size(); i++) begin
      if (!recs[i].is_write && (recs[i].kind == int'(DMA_READ_WEIGHTS)) == weights && !recs[i].done)
        open++;
    end
    return open;
  endfunction

  task automatic phase_ring_wait();
    int first;
    longint unsigned start;
    $display("tb_hn_dma: reads pass weight reads that wait for ring space");
    set_knobs(100, 100, 0);
    ring_closed = 1;
    first = recs.size();
    queue_weights(40);
    queue_tile_load(300);
    queue_weights(24);
    queue_desc();
    queue_weights(8);
    queue_sem_read();
    queue_weights(33);
    queue_tile_load(300);
    queue_weights(16);
    queue_tile_load(300);

    // Every read that needs no ring space finishes while the ring stays closed
    start = cycle;
    while (reads_open(first, 0) > 0 && cycle - start < 20_000) @(posedge clk);
    $display("tb_hn_dma: %0d other reads open after %0d cycles with the ring closed", reads_open(
             first, 0), cycle - start);
    check(reads_open(first, 0) == 0, "reads held behind a weight read that waits for ring space");
    check(reads_open(first, 1) == 5, $sformatf(
          "%0d of 5 weight reads open with the ring closed", reads_open(first, 1)));

    // The weight reads then fill the ring in command order
    ring_closed = 0;
    wait_all("ring wait");
    compare_buffer("ring wait");
  endtask

  // Store 240 loaded words as 80 two-beat bursts while the memory takes each address late
  task automatic phase_data_first();
    localparam int Runs = 80;
    localparam int RunBytes = 24;
    localparam int Stride = 64;
    hn_xfer_t load;
    hn_xfer_t store;
    int first_burst;
    int errors;
    int wrong;
    int stray;
    int misplaced;
    $display("tb_hn_dma: store whose write data runs ahead of its addresses");
    set_knobs(40, 100, 0);

    // Load the words in one run
    load = '0;
    load.address = 64'(LoadArea + 64'h20_0000);
    load.run_bytes = 16'(Runs * RunBytes);
    load.count1 = 16'd1;
    load.count2 = 16'd1;
    load.count3 = 16'd1;
    load.region = new_region(Runs * RunBytes / 8);
    queue_read(int'(DMA_READ_TILE), load, 0, 0);
    wait_all("load before the early data store");

    // Store them with AWREADY in 10% of the cycles and WREADY always high
    store = '0;
    store.address = 64'(next_store);
    store.run_bytes = 16'(RunBytes);
    store.count1 = 16'(Runs);
    store.count2 = 16'd1;
    store.count3 = 16'd1;
    store.stride1 = 32'(Stride);
    store.region = load.region;
    next_store += 64'h10_0000;
    u_mem.aw_ready_pct = 10;
    u_mem.w_ready_pct = 100;
    u_mem.w_waiting_max = 0;
    first_burst = u_mem.aw_addr_log.size();
    errors = u_mem.protocol_errors;
    queue_write(int'(DMA_WRITE_TILE), store, '0, 0);
    wait_all("early data store");
    $display("tb_hn_dma: %0d write bursts, at most %0d beats held before their address",
             u_mem.aw_addr_log.size() - first_burst, u_mem.w_waiting_max);

    // Check that two bursts of data waited at once, so a beat left before its address was offered
    check(u_mem.w_waiting_max > 2, $sformatf(
          "early data store: at most %0d beats ahead of their address", u_mem.w_waiting_max));
    check(u_mem.protocol_errors == errors, "early data store: the memory saw a protocol error");

    // Check one two-beat burst per run, in address order
    check(u_mem.aw_addr_log.size() - first_burst == Runs, $sformatf(
          "early data store: %0d bursts for %0d runs", u_mem.aw_addr_log.size() - first_burst, Runs
          ));
    misplaced = 0;
    for (int run = 0; run < Runs && first_burst + run < u_mem.aw_addr_log.size(); run++) begin
      if (u_mem.aw_addr_log[first_burst+run] != store.address + longint'(Stride * run)
          || u_mem.aw_len_log[first_burst+run] != 1) begin
        if (misplaced < 4)
          $display(
              "  burst %0d at %h len %0d, expected %h len 1",
              run,
              u_mem.aw_addr_log[first_burst+run],
              u_mem.aw_len_log[first_burst+run],
              store.address + longint'(Stride * run)
          );
        misplaced++;
      end
    end
    check(misplaced == 0, $sformatf("early data store: %0d bursts out of place", misplaced));

    // Compare each run with its source bytes, and the gaps with memory as it was
    wrong = 0;
    stray = 0;
    for (int run = 0; run < Runs; run++) begin
      for (int b = 0; b < Stride; b++) begin
        longint unsigned addr;
        longint unsigned source;
        addr   = store.address + 64'(Stride * run) + 64'(b);
        source = load.address + 64'(RunBytes * run) + 64'(b);
        if (b < RunBytes) begin
          if (u_mem.peek(addr) != u_mem.peek(source)) wrong++;
        end else if (u_mem.store.exists(addr)) begin
          stray++;
        end
      end
    end
    check(wrong == 0, $sformatf("early data store: %0d stored bytes wrong", wrong));
    check(stray == 0, $sformatf("early data store: %0d bytes written between runs", stray));
    compare_memory("early data store");
  endtask

  initial begin
    cmd_dma_cancel_valid = 1'b0;
    cmd_dma_cancel_seq = '0;
    read_gap_pct = 0;
    write_gap_pct = 0;
    for (int i = 0; i < WRING_SLOTS; i++) ring_full[i] = 0;
    do_reset(5);
    wait_clear();
    init_buffer();
    repeat (5) @(posedge clk);

    phase_directed();
    read_gap_pct = 20;
    write_gap_pct = 20;
    sleep_pct = 5;
    phase_random(80, 300, 70, 20);
    sleep_pct = 0;
    $display("tb_hn_dma: %0d bank sleep requests so far", bank_sleeps);
    check(bank_sleeps > 0, "no bank was put to sleep");
    phase_random(60, 20, 100, 0);
    phase_errors();
    phase_cancel();
    phase_ecc();
    read_gap_pct  = 0;
    write_gap_pct = 0;
    phase_throughput();
    phase_reset();
    phase_ring_wait();
    phase_data_first();

    check(clear_grants == 0, $sformatf("%0d requests granted during the clear", clear_grants));

    $display("tb_hn_dma: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
