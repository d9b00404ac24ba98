// AXI4 memory model for the DMA testbench

module tb_hn_dma_axi_mem
  import hn_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    bit error;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit last;
  } wbeat_t;

  typedef struct {
    int unsigned id;
    longint unsigned due;
    bit error;
  } bresp_t;

  // Knobs, set by the testbench
  int unsigned max_latency = 300;
  int unsigned min_latency = 1;
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 80;
  int unsigned r_valid_pct = 90;
  int unsigned b_valid_pct = 80;
  longint unsigned read_error_base = 64'hFFFF_FFFF_FFFF;
  longint unsigned read_error_size = 0;
  longint unsigned write_error_base = 64'hFFFF_FFFF_FFFF;
  longint unsigned write_error_size = 0;

  // Statistics
  int unsigned reads_outstanding = 0;
  int unsigned reads_outstanding_max = 0;
  int unsigned writes_outstanding = 0;
  int unsigned writes_outstanding_max = 0;
  int unsigned protocol_errors = 0;
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned empty_w_beats = 0;
  int unsigned w_waiting_max = 0;

  // Beat addresses written with at least one strobe, and every write burst as it was accepted
  int unsigned strobed_beats[longint unsigned];
  longint unsigned aw_addr_log[$];
  int unsigned aw_len_log[$];

  // Written bytes; every other byte reads as a hash of its address
  byte unsigned store[longint unsigned];

  burst_t reads[$];
  burst_t writes[$];
  wbeat_t wdata_queue[$];
  bresp_t bqueue[$];
  bit read_id_busy[32];
  bit write_id_busy[32];
  longint unsigned cycle = 0;
  int r_current = -1;
  int b_current = -1;

  function automatic byte unsigned background(longint unsigned addr);
    longint unsigned mixed;
    mixed = (addr + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return byte'(mixed >> 29);
  endfunction

  function automatic byte unsigned peek(longint unsigned addr);
    if (store.exists(addr)) return store[addr];
    return background(addr);
  endfunction

  function automatic void poke(longint unsigned addr, byte unsigned value);
    store[addr] = value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(longint unsigned addr);
    logic [AXI_DATA_W-1:0] data;
    for (int b = 0; b < AXI_STRB_W; b++) data[8*b+:8] = peek(addr + longint'(b));
    return data;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic void reset_model();
    reads.delete();
    writes.delete();
    wdata_queue.delete();
    bqueue.delete();
    foreach (read_id_busy[i]) read_id_busy[i] = 0;
    foreach (write_id_busy[i]) write_id_busy[i] = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    r_current = -1;
    b_current = -1;
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    $error("axi_mem: %s", message);
  endfunction

  // Apply buffered write beats to the bursts in address order
  function automatic void drain_writes();
    while (writes.size() > 0 && wdata_queue.size() > 0) begin
      wbeat_t beat;
      longint unsigned base;
      beat = wdata_queue.pop_front();
      base = writes[0].addr + 16 * longint'(writes[0].beat);
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (beat.strb[b]) store[base+longint'(b)] = beat.data[8*b+:8];
      end
      if (beat.strb != '0) begin
        strobed_beats[base] = strobed_beats.exists(base) ? strobed_beats[base] + 1 : 1;
      end else begin
        empty_w_beats++;
      end
      if (beat.last != (writes[0].beat == writes[0].len)) begin
        protocol_error($sformatf(
                       "WLAST %0d at beat %0d of len %0d", beat.last, writes[0].beat, writes[0].len
                       ));
      end
      if (writes[0].beat == writes[0].len) begin
        bresp_t response;
        response.id = writes[0].id;
        response.due = cycle + longint'($urandom_range(max_latency / 4 + 1, 1));
        response.error = writes[0].error;
        bqueue.push_back(response);
        void'(writes.pop_front());
      end else begin
        writes[0].beat++;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      cycle++;

      // Accept read addresses
      if (arvalid && arready) begin
        automatic burst_t burst;
        if (read_id_busy[arid]) protocol_error($sformatf("ARID %0d reused", arid));
        if (arsize != 3'd4 || arburst != 2'b01) protocol_error("AR size or burst type");
        if ((64'(araddr) & 64'hFFF) + 16 * (longint'(arlen) + 1) > 4096)
          protocol_error("AR crosses 4 KB");
        read_id_busy[arid] = 1;
        burst.id = 32'(arid);
        burst.addr = 64'(araddr);
        burst.len = 32'(arlen);
        burst.beat = 0;
        burst.due = cycle + longint'($urandom_range(max_latency, min_latency));
        burst.error = (burst.addr >= read_error_base) && (burst.addr < read_error_base + read_error_size);
        reads.push_back(burst);
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
      end
      arready <= chance(ar_ready_pct);

      // Return read data from a random due burst, interleaving IDs
      if (rvalid && rready) begin
        r_beats++;
        reads[r_current].beat++;
        if (rlast) begin
          read_id_busy[reads[r_current].id] = 0;
          reads.delete(r_current);
          reads_outstanding--;
        end
        r_current = -1;
      end
      if (!rvalid || rready) begin
        automatic int due[$];
        rvalid <= 1'b0;
        foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
        if (due.size() > 0 && chance(r_valid_pct)) begin
          r_current = due[$urandom_range(due.size()-1)];
          rvalid <= 1'b1;
          rid    <= AXI_ID_W'(reads[r_current].id);
          rdata  <= beat_data(reads[r_current].addr + 16 * longint'(reads[r_current].beat));
          rresp  <= reads[r_current].error ? 2'b10 : 2'b00;
          rlast  <= (reads[r_current].beat == reads[r_current].len);
        end
      end

      // Accept write addresses and data
      if (awvalid && awready) begin
        automatic burst_t burst;
        if (write_id_busy[awid]) protocol_error($sformatf("AWID %0d reused", awid));
        if (awsize != 3'd4 || awburst != 2'b01) protocol_error("AW size or burst type");
        if ((64'(awaddr) & 64'hFFF) + 16 * (longint'(awlen) + 1) > 4096)
          protocol_error("AW crosses 4 KB");
        write_id_busy[awid] = 1;
        burst.id = 32'(awid);
        burst.addr = 64'(awaddr);
        burst.len = 32'(awlen);
        burst.beat = 0;
        burst.due = 0;
        burst.error = (burst.addr >= write_error_base) && (burst.addr < write_error_base + write_error_size);
        writes.push_back(burst);
        aw_addr_log.push_back(burst.addr);
        aw_len_log.push_back(burst.len);
        writes_outstanding++;
        if (writes_outstanding > writes_outstanding_max)
          writes_outstanding_max = writes_outstanding;
      end
      if (wvalid && wready) begin
        automatic wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        wdata_queue.push_back(beat);
        w_beats++;
      end
      drain_writes();
      if (wdata_queue.size() > w_waiting_max) w_waiting_max = wdata_queue.size();
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);

      // Return write responses in any order
      if (bvalid && bready) begin
        write_id_busy[bqueue[b_current].id] = 0;
        bqueue.delete(b_current);
        writes_outstanding--;
        b_current = -1;
      end
      if (!bvalid || bready) begin
        automatic int due[$];
        bvalid <= 1'b0;
        foreach (bqueue[i]) if (bqueue[i].due <= cycle) due.push_back(i);
        if (due.size() > 0 && chance(b_valid_pct)) begin
          b_current = due[$urandom_range(due.size()-1)];
          bvalid <= 1'b1;
          bid    <= AXI_ID_W'(bqueue[b_current].id);
          bresp  <= bqueue[b_current].error ? 2'b10 : 2'b00;
        end
      end
    end
  end

endmodule
