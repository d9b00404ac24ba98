// Tile transfer assembly and checks

module hn_cmd_xfers
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,

    // Parsed descriptor beats
    input logic                   beat_valid,
    input logic [DESC_BEAT_W-1:0] beat_index,
    input logic [ AXI_DATA_W-1:0] beat_data,

    // Results of the four transfers
    output logic                          done,
    output logic              [XFERS-1:0] legal,
    output hn_cmd_mem_range_t [XFERS-1:0] ranges,
    output hn_region_t        [XFERS-1:0] regions
);

  localparam int XferLastBeat = XFER_FIRST_BEAT + XFERS * XFER_BEATS - 1;
  localparam int XferIndexW = $clog2(XFERS);

  // Collect the three beats of each transfer
  logic [1:0] part_q;
  logic [XferIndexW-1:0] index_q;
  logic [XFER_BEATS-2:0][AXI_DATA_W-1:0] beats_q;
  hn_region_t [XFERS-1:0] region_q;
  logic push;
  hn_xfer_t assembled;
  logic in_beats;

  assign in_beats = beat_valid && (beat_index >= DESC_BEAT_W'(XFER_FIRST_BEAT)) &&
      (beat_index <= DESC_BEAT_W'(XferLastBeat));
  assign push = in_beats && (part_q == 2'(XFER_BEATS - 1));

  always_comb begin
    assembled = {beat_data, beats_q[1], beats_q[0]};

    // Stores have no padding
    if (index_q == XferIndexW'(XFER_STORE)) begin
      assembled.pad_before1 = '0;
      assembled.pad_after1  = '0;
      assembled.pad_before2 = '0;
      assembled.pad_after2  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q  <= '0;
      index_q <= '0;
    end else if (clear || start) begin
      part_q  <= '0;
      index_q <= '0;
    end else if (in_beats) begin
      part_q <= push ? 2'd0 : part_q + 1'b1;
      if (push) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_beats && !push) begin
      beats_q[part_q[0]] <= beat_data;
    end
    if (push) begin
      region_q[index_q] <= assembled.region;
    end
  end

  // Check each transfer as it completes
  logic result_valid;
  logic [XferIndexW-1:0] result_index;
  logic result_legal;
  hn_cmd_mem_range_t result_range;
  hn_cmd_mem_range_t [XFERS-1:0] range_q;
  logic [XFERS-1:0] legal_q;
  logic [XFERS-1:0] done_q;

  hn_cmd_xfer_check u_xfer_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push),
      .in_index (index_q),
      .in_xfer  (assembled),
      .out_valid(result_valid),
      .out_index(result_index),
      .out_legal(result_legal),
      .out_range(result_range)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (clear || start) begin
      done_q <= '0;
    end else if (result_valid) begin
      done_q[result_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      legal_q[result_index] <= result_legal;
      range_q[result_index] <= result_range;
    end
  end

  assign done = (done_q == '1);
  assign legal = legal_q;
  assign ranges = range_q;
  assign regions = region_q;

endmodule
