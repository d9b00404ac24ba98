// DMA load landing into the buffer

module hn_dma_land
  import hn_pkg::*;
  import hn_dma_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  beat_valid,
    input  logic                                  beat_pending,
    output logic                                  beat_ready,
    input  hn_dma_land_op_t                       beat_op,
    input  logic                                  pad_valid,
    output logic                                  pad_ready,
    input  hn_dma_land_op_t                       pad_op,
    input  hn_region_t      [ DMA_READ_SLOTS-1:0] slot_region,
    input  logic            [ DMA_READ_SLOTS-1:0] slot_cancelled,
    output logic            [                1:0] dma_gbuf_write_valid,
    input  logic            [                1:0] gbuf_dma_write_ready,
    output hn_gb_req_t      [                1:0] dma_gbuf_write_req,
    output logic                                  retire_valid,
    output logic            [DMA_READ_SLOT_W-1:0] retire_slot,
    output logic                                  land_empty
);

  localparam int OpW = $bits(hn_dma_land_op_t);

  logic                                  fifo_in_valid;
  logic                                  fifo_in_ready;
  hn_dma_land_op_t                       fifo_in_op;
  logic                                  head_valid;
  logic                                  head_ready;
  hn_dma_land_op_t                       head_op;
  logic            [$clog2(DEPTH+1)-1:0] fifo_level;

  logic            [                1:0] written_q;
  logic            [                1:0] word_needed;
  logic            [                1:0] word_accept;
  logic                                  head_cancelled;

  // Merge beats and padding; padding waits while any beat is in the read stage, which keeps the tag lookup off its path
  assign fifo_in_valid = beat_valid | (pad_valid & pad_ready);
  assign fifo_in_op = beat_valid ? beat_op : pad_op;
  assign beat_ready = fifo_in_ready;
  assign pad_ready = fifo_in_ready & ~beat_pending;

  hn_fifo #(
      .WIDTH(OpW),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_op),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_op),
      .level    (fifo_level)
  );

  // Issue the head words on both ports; a cancelled slot writes nothing
  assign head_cancelled = slot_cancelled[head_op.slot];
  assign word_needed = head_valid && !head_cancelled ? {head_op.high_valid, head_op.low_valid} & ~written_q : 2'b00;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      dma_gbuf_write_valid[lane]      = word_needed[lane];
      dma_gbuf_write_req[lane].write  = 1'b1;
      dma_gbuf_write_req[lane].region = slot_region[head_op.slot];
      dma_gbuf_write_req[lane].index  = head_op.index + GB_INDEX_W'(lane);
      dma_gbuf_write_req[lane].wdata  = head_op.data[lane*WORD_W+:WORD_W];
    end
  end

  assign word_accept = word_needed & gbuf_dma_write_ready;
  assign head_ready  = head_valid && ((word_needed & ~word_accept) == 2'b00);

  // Remember words written while the other lane waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 2'b00;
    end else if (head_valid) begin
      written_q <= head_ready ? 2'b00 : written_q | word_accept;
    end
  end

  // Report completed items
  assign retire_valid = head_ready & head_op.item_last;
  assign retire_slot  = head_op.slot;
  assign land_empty   = (fifo_level == '0);

endmodule
