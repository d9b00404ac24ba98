// DMA write data engine

module hn_dma_wdata
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bursts in address order
    input  logic                                            wburst_valid,
    output logic                                            wburst_ready,
    input  hn_dma_wburst_t                                  wburst,
    input  hn_dma_write_kind_e [DMA_WRITE_SLOTS-1:0]        slot_kind,
    input  hn_region_t         [DMA_WRITE_SLOTS-1:0]        slot_region,
    input  logic               [DMA_WRITE_SLOTS-1:0][255:0] slot_payload,
    input  logic               [DMA_WRITE_SLOTS-1:0]        slot_cancelled,

    // Buffer read ports
    output logic            [1:0]             dma_gbuf_read_valid,
    input  logic            [1:0]             gbuf_dma_read_ready,
    output hn_gb_req_t      [1:0]             dma_gbuf_read_req,
    input  logic            [1:0]             gbuf_dma_read_data_valid,
    input  logic            [1:0][WORD_W-1:0] gbuf_dma_read_data,
    input  logic            [1:0]             gbuf_dma_read_data_error,
    input  hn_gb_location_t [1:0]             gbuf_dma_read_data_location,

    // AXI4 write data channel
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // First uncorrectable word of a live store burst
    output logic                                   ecc_valid,
    output logic            [DMA_WRITE_SLOT_W-1:0] ecc_slot,
    output hn_gb_location_t                        ecc_location,

    output logic wdata_empty
);

  // A word holds its credit from the cycle after its read is queued until the cycle its beat
  // leaves: one cycle in the read queue, the buffer latency and one in the data queue head. One
  // credit more than that streams a beat a cycle, and one spare rides out a lost grant.
  localparam int ReadRoundTrip = GB_READ_LATENCY + 2;
  localparam int BurstDepth = DMA_WRITE_TAGS;
  localparam int DataDepth = ReadRoundTrip + 2;
  localparam int BeatDepth = DataDepth;
  localparam int CreditW = $clog2(DataDepth + 1);
  localparam int WOutW = AXI_DATA_W + AXI_STRB_W + 1;

  // Beat waiting for its data
  typedef struct packed {
    logic [DMA_WRITE_SLOT_W-1:0] slot;
    logic from_buffer;
    logic low_valid;
    logic high_valid;
    logic last;
    logic [1:0] payload_word;
    logic [AXI_STRB_W-1:0] strobe;
  } beat_t;

  // Buffer word with its error flag
  typedef struct packed {
    logic error;
    hn_gb_location_t location;
    logic [WORD_W-1:0] data;
  } read_word_t;

  logic                                                               head_valid;
  logic                                                               head_pop;
  hn_dma_wburst_t                                                     head;
  logic           [$clog2(BurstDepth+1)-1:0]                          burst_level;
  logic           [                     4:0]                          beat_q;
  logic                                                               first_half;
  logic           [    DMA_ITEM_WORDS_W-1:0]                          head_beats;
  logic           [    DMA_ITEM_WORDS_W-1:0]                          half;
  logic           [          GB_INDEX_W-1:0]                          low_index;
  logic                                                               head_from_buffer;
  logic           [                     1:0]                          word_valid;
  logic           [                     1:0]                          word_needed;
  logic           [                     1:0]                          word_credit;
  logic           [                     1:0]                          word_push;
  logic           [                     1:0]                          read_queue_ready;
  hn_gb_req_t     [                     1:0]                          read_queue_in;
  logic                                                               beat_go;
  logic                                                               beat_done;
  beat_t                                                              beat_new;

  logic                                                               beat_in_ready;
  logic                                                               beat_out_valid;
  logic                                                               beat_out_ready;
  beat_t                                                              beat_out;
  logic           [ $clog2(BeatDepth+1)-1:0]                          beat_level;

  logic           [                     1:0][            CreditW-1:0] credit_used_q;
  logic           [                     1:0]                          data_out_valid;
  logic           [                     1:0]                          data_pop;
  read_word_t     [                     1:0]                          data_in;
  read_word_t     [                     1:0]                          data_out;
  // Credits track the data queues, so their levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [                     1:0][$clog2(DataDepth+1)-1:0] data_level;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                               data_ready;
  logic                                                               w_in_valid;
  logic                                                               w_in_ready;
  logic           [               WOutW-1:0]                          w_in_data;
  logic           [               WOutW-1:0]                          w_out_data;
  logic           [                   255:0]                          payload;
  logic           [                     3:0][             WORD_W-1:0] payload_words;
  logic           [          AXI_DATA_W-1:0]                          beat_data;
  logic                                                               beat_cancelled;
  logic           [                     1:0]                          word_flagged;
  logic                                                               beat_flagged;
  logic                                                               burst_flagged_q;
  logic                                                               beat_strobe_off;

  // Queue bursts in address order
  hn_fifo #(
      .WIDTH($bits(hn_dma_wburst_t)),
      .DEPTH(BurstDepth)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wburst_valid),
      .in_ready (wburst_ready),
      .in_data  (wburst),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .level    (burst_level)
  );

  // Locate the words of the current beat
  assign first_half = head.offset[3];
  assign head_beats = item_beats(first_half, head.words);
  assign half = DMA_ITEM_WORDS_W'({beat_q, 1'b0}) - DMA_ITEM_WORDS_W'(first_half);
  assign word_valid[0] = !(beat_q == '0 && first_half) && (half < head.words);
  assign word_valid[1] = (half + 1'b1) < head.words;
  assign low_index = head.index + GB_INDEX_W'({beat_q, 1'b0}) - GB_INDEX_W'(first_half);
  assign head_from_buffer = (slot_kind[head.slot] == DMA_WRITE_TILE) && !slot_cancelled[head.slot];

  // Read only with room for the data, a free read slot and a free beat entry. A cancelled store
  // reads nothing, because its beats go out with zero data and no byte enabled.
  assign word_needed = head_from_buffer ? word_valid : 2'b00;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      word_credit[lane] = (credit_used_q[lane] < CreditW'(DataDepth)) & read_queue_ready[lane];
    end
  end

  assign beat_go   = head_valid && beat_in_ready && ((word_needed & ~word_credit) == 2'b00);

  // Queue the reads of the beat. The buffer's ready arrives late, so it only moves a read pointer,
  // and the beat goes on without waiting for the buffer to take its words.
  assign word_push = {2{beat_go}} & word_needed;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      read_queue_in[lane].write  = 1'b0;
      read_queue_in[lane].region = slot_region[head.slot];
      read_queue_in[lane].index  = low_index + GB_INDEX_W'(lane);
      read_queue_in[lane].wdata  = '0;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_read_queue
    hn_pointer_skid #(
        .WIDTH($bits(hn_gb_req_t))
    ) u_read_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (word_push[lane]),
        .in_ready (read_queue_ready[lane]),
        .in_data  (read_queue_in[lane]),
        .out_valid(dma_gbuf_read_valid[lane]),
        .out_ready(gbuf_dma_read_ready[lane]),
        .out_data (dma_gbuf_read_req[lane])
    );
  end

  assign beat_done = beat_go;
  assign head_pop  = beat_done && (DMA_ITEM_WORDS_W'(beat_q) == head_beats - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      if (head_pop) begin
        beat_q <= '0;
      end else if (beat_done) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Describe the beat; a semaphore word carries four bytes at its address
  always_comb begin
    beat_new.slot         = head.slot;
    beat_new.from_buffer  = head_from_buffer;
    beat_new.low_valid    = word_valid[0];
    beat_new.high_valid   = word_valid[1];
    beat_new.last         = DMA_ITEM_WORDS_W'(beat_q) == head_beats - 1'b1;
    beat_new.payload_word = low_index[1:0];
    if (slot_kind[head.slot] == DMA_WRITE_SEM) begin
      beat_new.strobe = AXI_STRB_W'(16'h000F << {head.offset[3:2], 2'b00});
    end else begin
      beat_new.strobe = {{8{word_valid[1]}}, {8{word_valid[0]}}};
    end
  end

  hn_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BeatDepth)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_done),
      .in_ready (beat_in_ready),
      .in_data  (beat_new),
      .out_valid(beat_out_valid),
      .out_ready(beat_out_ready),
      .out_data (beat_out),
      .level    (beat_level)
  );

  // Collect read data per lane
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // Credits keep room for every read in flight, so the input side never stalls
    /* verilator lint_off UNUSEDSIGNAL */
    logic data_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign data_in[lane].error    = gbuf_dma_read_data_error[lane];
    assign data_in[lane].location = gbuf_dma_read_data_location[lane];
    assign data_in[lane].data     = gbuf_dma_read_data[lane];

    hn_fifo #(
        .WIDTH($bits(read_word_t)),
        .DEPTH(DataDepth)
    ) u_data_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (gbuf_dma_read_data_valid[lane]),
        .in_ready (data_in_ready),
        .in_data  (data_in[lane]),
        .out_valid(data_out_valid[lane]),
        .out_ready(data_pop[lane]),
        .out_data (data_out[lane]),
        .level    (data_level[lane])
    );

    // Count queued reads, reads in flight and words held
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_used_q[lane] <= '0;
      end else if (word_push[lane] != data_pop[lane]) begin
        credit_used_q[lane] <= word_push[lane] ? credit_used_q[lane] + 1'b1 : credit_used_q[lane] - 1'b1;
      end
    end
  end

  // Assemble the beat once its words are present
  assign data_ready = !beat_out.from_buffer
      || ((!beat_out.low_valid || data_out_valid[0]) && (!beat_out.high_valid || data_out_valid[1]));
  assign w_in_valid = beat_out_valid & data_ready;
  assign beat_out_ready = w_in_valid & w_in_ready;
  assign data_pop[0] = beat_out_ready & beat_out.from_buffer & beat_out.low_valid;
  assign data_pop[1] = beat_out_ready & beat_out.from_buffer & beat_out.high_valid;

  assign payload = slot_payload[beat_out.slot];
  assign payload_words = payload;

  assign beat_cancelled = slot_cancelled[beat_out.slot];

  always_comb begin
    if (beat_cancelled) begin
      beat_data = '0;
    end else if (beat_out.from_buffer) begin
      beat_data = {data_out[1].data, data_out[0].data};
    end else if (slot_kind[beat_out.slot] == DMA_WRITE_SEM) begin
      beat_data = {4{payload[31:0]}};
    end else begin
      beat_data = {payload_words[beat_out.payload_word+2'd1], payload_words[beat_out.payload_word]};
    end
  end

  // Find uncorrectable words in the beat
  assign word_flagged[0] = beat_out.from_buffer & beat_out.low_valid & data_out[0].error;
  assign word_flagged[1] = beat_out.from_buffer & beat_out.high_valid & data_out[1].error;
  assign beat_flagged = word_flagged != 2'b00;

  // Hold the strobes low from a flagged beat to the end of its burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_flagged_q <= 1'b0;
    end else if (beat_out_ready) begin
      burst_flagged_q <= (burst_flagged_q | beat_flagged) & ~beat_out.last;
    end
  end

  // Enable no byte of a cancelled slot or a flagged burst
  assign beat_strobe_off = beat_cancelled | beat_flagged | burst_flagged_q;
  assign w_in_data = {beat_data, beat_strobe_off ? AXI_STRB_W'(0) : beat_out.strobe, beat_out.last};

  // Report a flagged word of a live slot, the low word first
  assign ecc_valid = beat_out_ready & beat_flagged & ~beat_cancelled;
  assign ecc_slot = beat_out.slot;
  assign ecc_location = word_flagged[0] ? data_out[0].location : data_out[1].location;

  hn_pointer_skid #(
      .WIDTH(WOutW)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out_data)
  );

  assign {m_axi_wdata, m_axi_wstrb, m_axi_wlast} = w_out_data;

  assign wdata_empty = (burst_level == '0) && (beat_level == '0) && !m_axi_wvalid;

endmodule
