// DMA internal types

package hn_dma_pkg;

  import hn_pkg::*;

  // Command slots and run lengths
  localparam int DMA_READ_SLOTS = 8;
  localparam int DMA_READ_SLOT_W = $clog2(DMA_READ_SLOTS);
  localparam int DMA_WRITE_SLOTS = 4;
  localparam int DMA_WRITE_SLOT_W = $clog2(DMA_WRITE_SLOTS);
  localparam int DMA_RUN_WORDS_W = 29;
  localparam int DMA_ITEM_WORDS_W = 7;
  localparam int DMA_READ_TAG_W = $clog2(DMA_READ_TAGS);
  localparam int DMA_WRITE_TAG_W = $clog2(DMA_WRITE_TAGS);
  localparam int DMA_PENDING_W = 8;

  // Weight reads queued behind the one being split. Only a descriptor in a slot has a weight read
  // open, so one place for each slot is enough.
  localparam int DMA_WEIGHT_QUEUE = DESC_SLOTS;

  // Bursts end on these boundaries, which also keeps them inside 4 KB
  localparam int DMA_READ_BURST_WORDS = DMA_READ_MAX_BEATS * 2;
  localparam int DMA_WRITE_BURST_WORDS = DMA_WRITE_MAX_BEATS * 2;

  // Descriptor and record sizes in words
  localparam int DMA_DESC_WORDS = DESC_BYTES / WORD_BYTES;
  localparam int DMA_RECORD_WORDS = RECORD_BYTES / WORD_BYTES;

  // AXI constants
  localparam logic [2:0] DMA_AXI_SIZE = 3'($clog2(AXI_BEAT_BYTES));
  localparam logic [1:0] DMA_AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] DMA_AXI_CACHE = 4'b0011;

  // Walk job: a 4-D tile or one plain run
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] address;
    logic [DMA_RUN_WORDS_W-1:0] run_words;
    logic merge;
    logic [GB_INDEX_W:0] merge_columns;
    logic [7:0] lead_columns;
    logic [7:0] trail_columns;
    logic [15:0] count1;
    logic [15:0] count2;
    logic [15:0] count3;
    logic [31:0] stride1;
    logic [31:0] stride2;
    logic [31:0] stride3;
    logic [7:0] pad_before1;
    logic [7:0] pad_after1;
    logic [7:0] pad_before2;
    logic [7:0] pad_after2;
  } hn_dma_walk_job_t;

  // One run of words, either from memory or padding
  typedef struct packed {
    logic pad;
    logic last;
    logic [AXI_ADDR_W-1:0] address;
    logic [DMA_RUN_WORDS_W-1:0] words;
    logic [GB_INDEX_W-1:0] index;
  } hn_dma_run_t;

  // One burst or one padding pair
  typedef struct packed {
    logic pad;
    logic last;
    logic [AXI_ADDR_W-1:0] address;
    logic [DMA_ITEM_WORDS_W-1:0] words;
    logic [GB_INDEX_W-1:0] index;
  } hn_dma_item_t;

  // Read destinations
  typedef enum logic [1:0] {
    DMA_DEST_TILE = 2'd0,
    DMA_DEST_DESC = 2'd1,
    DMA_DEST_WEIGHTS = 2'd2,
    DMA_DEST_SEM = 2'd3
  } hn_dma_dest_e;

  // Read tag entry; base is the word index, descriptor beat, ring slot or semaphore word
  typedef struct packed {
    logic [DMA_READ_SLOT_W-1:0] slot;
    hn_dma_dest_e dest;
    logic first_half;
    logic [5:0] words;
    logic [GB_INDEX_W-1:0] base;
  } hn_dma_read_tag_t;

  // Two words landing in the buffer
  typedef struct packed {
    logic [DMA_READ_SLOT_W-1:0] slot;
    logic item_last;
    logic low_valid;
    logic high_valid;
    logic [GB_INDEX_W-1:0] index;
    logic [AXI_DATA_W-1:0] data;
  } hn_dma_land_op_t;

  // Write burst queued for its data
  typedef struct packed {
    logic [DMA_WRITE_SLOT_W-1:0] slot;
    logic [3:0] offset;
    logic [DMA_ITEM_WORDS_W-1:0] words;
    logic [GB_INDEX_W-1:0] index;
  } hn_dma_wburst_t;

  // What a slot keeps of its command
  typedef struct packed {
    hn_dma_read_kind_e kind;
    hn_region_t region;
  } hn_dma_read_slot_t;

  typedef struct packed {
    hn_dma_write_kind_e kind;
    hn_region_t region;
    logic [255:0] payload;
  } hn_dma_write_slot_t;

  // Cancel covers the cancelled descriptor, younger ones in its job, and every other job
  function automatic logic seq_cancelled(hn_seq_t seq, hn_seq_t cancel);
    logic [DESC_SEQ_W-1:0] distance;
    distance = seq.desc - cancel.desc;
    return (seq.job != cancel.job) || !distance[DESC_SEQ_W-1];
  endfunction

  // Shape a tile walk; runs that touch in memory along the first dimension become one run, with its padding
  // The region and reserved fields play no part in the walk
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hn_dma_walk_job_t tile_job(hn_xfer_t xfer, logic padding);
    hn_dma_walk_job_t job;
    logic [12:0] words;
    logic [7:0] lead_columns;
    logic [7:0] trail_columns;
    words = xfer.run_bytes[15:3];
    lead_columns = padding ? xfer.pad_before1 : 8'd0;
    trail_columns = padding ? xfer.pad_after1 : 8'd0;
    job = '0;
    job.address = xfer.address[AXI_ADDR_W-1:0];
    job.count2 = xfer.count2;
    job.count3 = xfer.count3;
    job.stride2 = xfer.stride2;
    job.stride3 = xfer.stride3;
    job.pad_before2 = padding ? xfer.pad_before2 : 8'd0;
    job.pad_after2 = padding ? xfer.pad_after2 : 8'd0;
    if (xfer.stride1 == 32'(xfer.run_bytes)) begin
      job.run_words = DMA_RUN_WORDS_W'(words);
      job.merge = 1'b1;
      job.merge_columns = (GB_INDEX_W + 1)'(xfer.count1);
      job.lead_columns = lead_columns;
      job.trail_columns = trail_columns;
      job.count1 = 16'd1;
      job.pad_before1 = {7'd0, lead_columns != 8'd0};
      job.pad_after1 = {7'd0, trail_columns != 8'd0};
    end else begin
      job.run_words = DMA_RUN_WORDS_W'(words);
      job.count1 = xfer.count1;
      job.stride1 = xfer.stride1;
      job.pad_before1 = lead_columns;
      job.pad_after1 = trail_columns;
    end
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Add a stride with carry select at bits 16 and 32, which keeps every carry chain to 17 bits
  function automatic logic [AXI_ADDR_W-1:0] address_add(logic [AXI_ADDR_W-1:0] address,
                                                        logic [31:0] offset);
    logic [16:0] low;
    logic [16:0] middle_plain;
    logic [16:0] middle_carry;
    logic [16:0] middle;
    logic [AXI_ADDR_W-33:0] high;
    low = {1'b0, address[15:0]} + {1'b0, offset[15:0]};
    middle_plain = {1'b0, address[31:16]} + {1'b0, offset[31:16]};
    middle_carry = {1'b0, address[31:16]} + {1'b0, offset[31:16]} + 17'd1;
    middle = low[16] ? middle_carry : middle_plain;
    high = middle[16] ? address[AXI_ADDR_W-1:32] + 1'b1 : address[AXI_ADDR_W-1:32];
    return {high, middle[15:0], low[15:0]};
  endfunction

  // Beats of a burst from its start offset and word count
  function automatic logic [DMA_ITEM_WORDS_W-1:0] item_beats(logic first_half,
                                                             logic [DMA_ITEM_WORDS_W-1:0] words);
    return DMA_ITEM_WORDS_W'((32'(words) + 32'(first_half) + 32'd1) >> 1);
  endfunction

endpackage
