// DMA burst splitter

module hn_dma_split
  import hn_pkg::*;
  import hn_dma_pkg::*;
#(
    parameter int SLOT_W      = 3,
    parameter int BURST_WORDS = 32
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      run_valid,
    output logic                      run_ready,
    input  logic         [SLOT_W-1:0] run_slot,
    input  hn_dma_run_t               run,
    output logic         [SLOT_W-1:0] split_slot,
    input  logic                      split_cancel,
    output logic                      item_valid,
    output logic                      item_present,
    input  logic                      item_ready,
    output logic         [SLOT_W-1:0] item_slot,
    output hn_dma_item_t              item,
    input  logic                      item_cancel,
    output logic                      issued_valid,
    output logic         [SLOT_W-1:0] issued_slot
);

  localparam int OffsetW = $clog2(BURST_WORDS);

  logic                                current_valid_q;
  logic         [          SLOT_W-1:0] current_slot_q;
  hn_dma_run_t                         current_q;
  logic                                item_valid_q;
  logic         [          SLOT_W-1:0] item_slot_q;
  hn_dma_item_t                        item_q;

  logic         [         OffsetW-1:0] boundary_offset;
  logic         [DMA_ITEM_WORDS_W-1:0] room_words;
  logic         [DMA_ITEM_WORDS_W-1:0] limit_words;
  logic                                final_piece;
  logic         [DMA_ITEM_WORDS_W-1:0] piece_words;
  logic                                marker;
  logic                                item_free;
  logic                                item_drop;
  logic                                piece_load;
  logic                                marker_done;
  logic                                current_done;
  logic         [                10:0] address_low;
  logic         [      AXI_ADDR_W-1:0] next_address;
  logic         [  DMA_ITEM_WORDS_W:0] words_low;
  logic         [ DMA_RUN_WORDS_W-1:0] next_words;

  // Size the next piece: a burst stops at the boundary, padding goes in pairs
  assign boundary_offset = current_q.address[OffsetW+2:3];
  assign room_words = DMA_ITEM_WORDS_W'(BURST_WORDS) - DMA_ITEM_WORDS_W'(boundary_offset);
  assign limit_words = current_q.pad ? DMA_ITEM_WORDS_W'(2) : room_words;
  assign final_piece = current_q.words <= DMA_RUN_WORDS_W'(limit_words);
  assign piece_words = final_piece ? DMA_ITEM_WORDS_W'(current_q.words) : limit_words;

  // Advance past the piece; the upper bits only carry or borrow, so they are selected rather than added
  assign address_low = {1'b0, current_q.address[9:0]} + {1'b0, piece_words, 3'b000};
  assign next_address = {
    address_low[10] ? current_q.address[AXI_ADDR_W-1:10] + 1'b1 : current_q.address[AXI_ADDR_W-1:10],
    address_low[9:0]
  };
  assign words_low = {1'b0, current_q.words[DMA_ITEM_WORDS_W-1:0]} - {1'b0, piece_words};
  assign next_words = {
    words_low[DMA_ITEM_WORDS_W] ? current_q.words[DMA_RUN_WORDS_W-1:DMA_ITEM_WORDS_W] - 1'b1
                                : current_q.words[DMA_RUN_WORDS_W-1:DMA_ITEM_WORDS_W],
    words_low[DMA_ITEM_WORDS_W-1:0]
  };

  // An empty run or a cancelled slot produces no item
  assign marker = (current_q.words == '0) | split_cancel;

  // Drop a queued item whose slot was cancelled
  assign item_drop = item_valid_q & item_cancel;
  assign item_free = ~item_valid_q | item_ready | item_cancel;
  assign piece_load = current_valid_q & ~marker & item_free;

  // Close a marker only once the item register is empty, so every older item of its slot has been counted
  assign marker_done = current_valid_q & marker & ~item_valid_q;
  assign current_done = marker_done | (piece_load & final_piece);
  assign run_ready = ~current_valid_q | current_done;

  assign split_slot = current_slot_q;

  // Hold the run being split
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
    end else if (run_ready) begin
      current_valid_q <= run_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (run_ready && run_valid) begin
      current_slot_q <= run_slot;
      current_q      <= run;
    end else if (piece_load) begin
      current_q.address <= next_address;
      current_q.words   <= next_words;
      current_q.index   <= current_q.index + GB_INDEX_W'(piece_words);
    end
  end

  // Register the item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
    end else if (item_free) begin
      item_valid_q <= piece_load;
    end
  end

  always_ff @(posedge clk) begin
    if (piece_load) begin
      item_slot_q    <= current_slot_q;
      item_q.pad     <= current_q.pad;
      item_q.last    <= current_q.last & final_piece;
      item_q.address <= current_q.address;
      item_q.words   <= piece_words;
      item_q.index   <= current_q.index;
    end
  end

  assign item_valid = item_valid_q & ~item_cancel;
  assign item_present = item_valid_q;
  assign item_slot = item_slot_q;
  assign item = item_q;

  // Report the end of issue for a slot: its last item leaves or is dropped, or a marker closes it
  always_comb begin
    issued_valid = 1'b0;
    issued_slot  = item_slot_q;
    if (item_valid_q && item_q.last && (item_drop || item_ready)) begin
      issued_valid = 1'b1;
    end else if (marker_done && current_q.last) begin
      issued_valid = 1'b1;
      issued_slot  = current_slot_q;
    end
  end

endmodule
