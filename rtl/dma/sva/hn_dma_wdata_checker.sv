// DMA write data checker

module hn_dma_wdata_checker
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic            [                 1:0] dma_gbuf_read_valid,
    input logic            [                 1:0] gbuf_dma_read_ready,
    input logic            [                 1:0] gbuf_dma_read_data_valid,
    input logic            [                 1:0] data_in_ready,
    input logic                                   beat_out_ready,
    input logic            [DMA_WRITE_SLOT_W-1:0] beat_slot,
    input logic                                   beat_last,
    input logic            [                 1:0] data_pop,
    input logic            [                 1:0] data_error,
    input hn_gb_location_t [                 1:0] data_location,
    input logic            [ DMA_WRITE_SLOTS-1:0] slot_cancelled,
    input logic                                   w_in_valid,
    input logic                                   w_in_ready,
    input logic            [      AXI_STRB_W-1:0] w_in_strobe,
    input logic                                   ecc_valid,
    input logic            [DMA_WRITE_SLOT_W-1:0] ecc_slot,
    input hn_gb_location_t                        ecc_location
);

  logic            [1:0]      popped_flagged;
  logic                       flagged_beat;
  logic                       flagged_live;
  logic                       flagged_cancelled;
  logic                       flagged_burst_q;
  hn_gb_location_t            first_location;
  logic            [1:0][7:0] in_flight_q;

  // Words of the leaving beat that the buffer flagged
  assign popped_flagged = data_pop & data_error;
  assign flagged_beat = beat_out_ready && (popped_flagged != '0);
  assign flagged_live = flagged_beat && !slot_cancelled[beat_slot];
  assign flagged_cancelled = flagged_beat && slot_cancelled[beat_slot];
  assign first_location = popped_flagged[0] ? data_location[0] : data_location[1];

  // Count reads the buffer has taken and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        in_flight_q[lane] <= in_flight_q[lane]
            + 8'(dma_gbuf_read_valid[lane] && gbuf_dma_read_ready[lane])
            - 8'(gbuf_dma_read_data_valid[lane]);
      end
    end
  end

  // Track the rest of a burst after its flagged beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_burst_q <= 1'b0;
    end else if (beat_out_ready) begin
      flagged_burst_q <= (flagged_burst_q || flagged_beat) && !beat_last;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check every returning word was requested and finds room
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_data_room :
    assert property (gbuf_dma_read_data_valid[lane] |-> data_in_ready[lane])
    else $error("hn_dma_wdata: lane %0d read data with its queue full", lane);

    a_data_requested :
    assert property (gbuf_dma_read_data_valid[lane] |-> in_flight_q[lane] != '0)
    else $error("hn_dma_wdata: lane %0d read data without a read in flight", lane);
  end

  // Check no byte is enabled from a flagged word to the end of its burst
  a_flagged_strobe :
  assert property (w_in_valid && w_in_ready && (flagged_beat || flagged_burst_q) |-> w_in_strobe == '0)
  else $error("hn_dma_wdata: strobe enabled after an uncorrectable word in its burst");

  // Check exactly the flagged words of live slots are reported, the first in address order
  a_ecc_live :
  assert property (ecc_valid |-> flagged_live && ecc_slot == beat_slot)
  else $error("hn_dma_wdata: error report without a flagged word of a live slot");

  a_ecc_reported :
  assert property (flagged_live |-> ecc_valid && ecc_location == first_location)
  else $error("hn_dma_wdata: flagged word of a live slot not reported");

  c_flagged_live :
  cover property (flagged_live);

  c_flagged_cancelled :
  cover property (flagged_cancelled);

  c_flagged_burst_rest :
  cover property (flagged_burst_q && beat_out_ready);

endmodule
