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

  // Beat on its way to the buffer
  typedef struct packed {
    logic [DMA_READ_SLOT_W-1:0] slot;
    logic item_last;
    logic [1:0] needed;
    hn_gb_req_t [1:0] req;
  } beat_t;

  logic                                  fifo_in_valid;
  logic                                  fifo_in_ready;
  hn_dma_land_op_t                       fifo_in_op;
  logic                                  head_valid;
  logic                                  head_ready;
  hn_dma_land_op_t                       head_op;
  logic            [$clog2(DEPTH+1)-1:0] fifo_level;

  logic                                  head_cancelled;
  beat_t                                 beat_in;
  logic                                  beat_out_valid;
  logic                                  beat_pop;
  beat_t                                 beat_out;
  logic            [                1:0] taken_q;
  logic            [                1:0] word_accept;
  logic                                  retire_valid_q;
  logic            [DMA_READ_SLOT_W-1:0] retire_slot_q;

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

  // Build the head beat's writes; a cancelled slot writes nothing
  assign head_cancelled = slot_cancelled[head_op.slot];

  always_comb begin
    beat_in.slot = head_op.slot;
    beat_in.item_last = head_op.item_last;
    beat_in.needed = head_cancelled ? 2'b00 : {head_op.high_valid, head_op.low_valid};
    for (int lane = 0; lane < 2; lane++) begin
      beat_in.req[lane].write  = 1'b1;
      beat_in.req[lane].region = slot_region[head_op.slot];
      beat_in.req[lane].index  = head_op.index + GB_INDEX_W'(lane);
      beat_in.req[lane].wdata  = head_op.data[lane*WORD_W+:WORD_W];
    end
  end

  // Queue whole beats in two slots, so that both lanes keep the beat order. The buffer's ready
  // arrives late, so it moves only the read pointer and the lane flags.
  hn_pointer_skid #(
      .WIDTH($bits(beat_t))
  ) u_beat_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (head_valid),
      .in_ready (head_ready),
      .in_data  (beat_in),
      .out_valid(beat_out_valid),
      .out_ready(beat_pop),
      .out_data (beat_out)
  );

  // Offer the words of the oldest beat that the buffer has not yet taken
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      dma_gbuf_write_valid[lane] = beat_out_valid & beat_out.needed[lane] & ~taken_q[lane];
      dma_gbuf_write_req[lane]   = beat_out.req[lane];
    end
  end

  assign word_accept = dma_gbuf_write_valid & gbuf_dma_write_ready;
  assign beat_pop = beat_out_valid && ((beat_out.needed & ~taken_q & ~word_accept) == 2'b00);

  // Remember words taken while the other lane waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 2'b00;
    end else if (beat_out_valid) begin
      taken_q <= beat_pop ? 2'b00 : taken_q | word_accept;
    end
  end

  // Report completed items a cycle after their last words are taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= beat_pop & beat_out.item_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop) begin
      retire_slot_q <= beat_out.slot;
    end
  end

  assign retire_valid = retire_valid_q;
  assign retire_slot  = retire_slot_q;
  assign land_empty   = (fifo_level == '0) && !beat_out_valid && !retire_valid_q;

endmodule
