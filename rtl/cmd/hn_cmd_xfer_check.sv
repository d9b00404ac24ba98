// Tile transfer legality and memory range

module hn_cmd_xfer_check
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                         in_valid,
    input logic     [$clog2(XFERS)-1:0] in_index,
    input hn_xfer_t                     in_xfer,

    output logic                                  out_valid,
    output logic              [$clog2(XFERS)-1:0] out_index,
    output logic                                  out_legal,
    output hn_cmd_mem_range_t                     out_range
);

  localparam int IndexW = $clog2(XFERS);
  localparam int Terms = 3;
  localparam int StrideNibbles = 8;
  localparam int NibbleProductW = 20;
  localparam int HalfW = 32;
  localparam int HalfShift = 16;
  localparam int TermW = 48;
  localparam int SumW = TermW + 2;
  // Wide adds are split at bit LowW to meet the clock. A low half and its carry lead the high
  // half by one stage, so the next add starts on the low halves without waiting.
  localparam int LowW = 24;
  localparam int TermHighW = TermW - LowW;
  localparam int HighTopW = HalfW - (LowW - HalfShift);
  localparam int SumHighW = SumW - LowW;
  localparam int EndHighW = SumW + 1 - LowW;
  localparam int CountW = 16;
  localparam int PadCountW = CountW + 2;
  localparam int WordsW = SAT_WORDS_W;
  localparam int Stages = 9;

  // Valid and index pipeline, moving only while it holds or takes a transfer
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][IndexW-1:0] index_q;
  logic pipe_enable;

  assign pipe_enable = in_valid || (valid_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else if (pipe_enable) begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  // Move each index with its valid
  always_ff @(posedge clk) begin
    if (in_valid) begin
      index_q[0] <= in_index;
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        index_q[stage] <= index_q[stage-1];
      end
    end
  end

  // Stage 1: register the fields and the simple rules
  // The reserved words of the transfer are not used
  /* verilator lint_off UNUSEDSIGNAL */
  hn_xfer_t xfer_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic simple_ok_q;
  logic [Terms-1:0][CountW-1:0] steps_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      xfer_q <= in_xfer;
      steps_q[0] <= in_xfer.count1 - 1'b1;
      steps_q[1] <= in_xfer.count2 - 1'b1;
      steps_q[2] <= in_xfer.count3 - 1'b1;
      simple_ok_q <= (in_xfer.address[2:0] == '0) && (in_xfer.run_bytes[2:0] == '0) &&
          (in_xfer.run_bytes != '0) && (in_xfer.count1 != '0) && (in_xfer.count2 != '0) &&
          (in_xfer.count3 != '0) && (in_xfer.address[63:AXI_ADDR_W] == '0) &&
          region_legal(
          in_xfer.region
      );
    end
  end

  // Stage 2: nibble products of the strides, and the padded counts
  logic [Terms-1:0][StrideNibbles-1:0][NibbleProductW-1:0] partial_q;
  logic [PadCountW-1:0] span2_q;
  logic [PadCountW-1:0] span1_q;
  logic [WordsW:0] run_words_q;
  logic simple_ok2_q;
  logic [AXI_ADDR_W-1:0] address2_q;
  logic [15:0] run_bytes2_q;
  logic [15:0] count3_2_q;
  logic [GB_INDEX_W:0] capacity2_q;
  logic [Terms-1:0][31:0] strides;

  assign strides[0] = xfer_q.stride1;
  assign strides[1] = xfer_q.stride2;
  assign strides[2] = xfer_q.stride3;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int term = 0; term < Terms; term++) begin
        for (int part = 0; part < StrideNibbles; part++) begin
          partial_q[term][part] <= NibbleProductW'(steps_q[term]) *
              NibbleProductW'(strides[term][part*4+:4]);
        end
      end
      span2_q <= PadCountW'(xfer_q.count2) + PadCountW'(xfer_q.pad_before2) +
          PadCountW'(xfer_q.pad_after2);
      span1_q <= PadCountW'(xfer_q.count1) + PadCountW'(xfer_q.pad_before1) +
          PadCountW'(xfer_q.pad_after1);
      run_words_q <= (WordsW + 1)'(xfer_q.run_bytes >> 3);
      simple_ok2_q <= simple_ok_q;
      address2_q <= xfer_q.address[AXI_ADDR_W-1:0];
      run_bytes2_q <= xfer_q.run_bytes;
      count3_2_q <= xfer_q.count3;
      capacity2_q <= region_words(xfer_q.region);
    end
  end

  // Sum the nibble products of one half of a stride
  function automatic logic [HalfW-1:0] nibble_sum(
      logic [StrideNibbles/2-1:0][NibbleProductW-1:0] partials);
    logic [HalfW-1:0] sum;
    sum = '0;
    for (int part = 0; part < StrideNibbles / 2; part++) begin
      sum += HalfW'(partials[part]) << (4 * part);
    end
    return sum;
  endfunction

  // Stage 3: low and high halves of the stride terms, and byte products of the word counts
  logic [Terms-1:0][HalfW-1:0] half_low_q;
  logic [Terms-1:0][HalfW-1:0] half_high_q;
  hn_cmd_sat_partials_t words_a_partials_q;
  hn_cmd_sat_partials_t words_b_partials_q;
  logic simple_ok3_q;
  logic [AXI_ADDR_W-1:0] address3_q;
  logic [15:0] run_bytes3_q;
  logic [GB_INDEX_W:0] capacity3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int term = 0; term < Terms; term++) begin
        half_low_q[term]  <= nibble_sum(partial_q[term][3:0]);
        half_high_q[term] <= nibble_sum(partial_q[term][7:4]);
      end
      words_a_partials_q <= sat_partials(SAT_OPERAND_W'(count3_2_q), SAT_OPERAND_W'(run_words_q));
      words_b_partials_q <= sat_partials(SAT_OPERAND_W'(span2_q), SAT_OPERAND_W'(span1_q));
      simple_ok3_q <= simple_ok2_q;
      address3_q <= address2_q;
      run_bytes3_q <= run_bytes2_q;
      capacity3_q <= capacity2_q;
    end
  end

  // Stage 4: low halves of the stride terms, and the two word products
  logic [Terms-1:0][LowW:0] term_low_q;
  logic [Terms-1:0][HalfW-LowW-1:0] half_low_top_q;
  logic [Terms-1:0][HighTopW-1:0] half_high_top_q;
  logic [WordsW:0] words_a_q;
  logic [WordsW:0] words_b_q;
  logic simple_ok4_q;
  logic [AXI_ADDR_W-1:0] address4_q;
  logic [15:0] run_bytes4_q;
  logic [GB_INDEX_W:0] capacity4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int term = 0; term < Terms; term++) begin
        term_low_q[term] <= (LowW + 1)'(half_low_q[term][LowW-1:0]) +
            ((LowW + 1)'(half_high_q[term][LowW-HalfShift-1:0]) << HalfShift);
        half_low_top_q[term] <= half_low_q[term][HalfW-1:LowW];
        half_high_top_q[term] <= half_high_q[term][HalfW-1:LowW-HalfShift];
      end
      words_a_q <= sat_total(words_a_partials_q);
      words_b_q <= sat_total(words_b_partials_q);
      simple_ok4_q <= simple_ok3_q;
      address4_q <= address3_q;
      run_bytes4_q <= run_bytes3_q;
      capacity4_q <= capacity3_q;
    end
  end

  // Stage 5: high halves of the terms, low halves of the partial sums, byte products of the words
  logic [Terms-1:0][TermHighW-1:0] term_high_q;
  logic [LowW:0] sum_a_low_q;
  logic [LowW:0] sum_b_low_q;
  hn_cmd_sat_partials_t words_partials_q;
  logic simple_ok5_q;
  logic [AXI_ADDR_W-1:0] address5_q;
  logic [GB_INDEX_W:0] capacity5_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int term = 0; term < Terms; term++) begin
        term_high_q[term] <= TermHighW'(half_low_top_q[term]) +
            TermHighW'(half_high_top_q[term]) + TermHighW'(term_low_q[term][LowW]);
      end
      sum_a_low_q <= (LowW + 1)'(term_low_q[0][LowW-1:0]) + (LowW + 1)'(term_low_q[1][LowW-1:0]);
      sum_b_low_q <= (LowW + 1)'(term_low_q[2][LowW-1:0]) + (LowW + 1)'(run_bytes4_q);
      words_partials_q <= sat_partials(SAT_OPERAND_W'(words_a_q), SAT_OPERAND_W'(words_b_q));
      simple_ok5_q <= simple_ok4_q;
      address5_q <= address4_q;
      capacity5_q <= capacity4_q;
    end
  end

  // Stage 6: high halves of the partial sums, low half of the extent, and the word product
  logic [SumHighW-1:0] sum_a_high_q;
  logic [SumHighW-1:0] sum_b_high_q;
  logic [LowW:0] extent_low_q;
  logic [WordsW:0] words_q;
  logic simple_ok6_q;
  logic [AXI_ADDR_W-1:0] address6_q;
  logic [GB_INDEX_W:0] capacity6_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      sum_a_high_q <= SumHighW'(term_high_q[0]) + SumHighW'(term_high_q[1]) +
          SumHighW'(sum_a_low_q[LowW]);
      sum_b_high_q <= SumHighW'(term_high_q[2]) + SumHighW'(sum_b_low_q[LowW]);
      extent_low_q <= (LowW + 1)'(sum_a_low_q[LowW-1:0]) + (LowW + 1)'(sum_b_low_q[LowW-1:0]);
      words_q <= sat_total(words_partials_q);
      simple_ok6_q <= simple_ok5_q;
      address6_q <= address5_q;
      capacity6_q <= capacity5_q;
    end
  end

  // Stage 7: high half of the extent, low half of the end address, and the capacity rule
  logic [SumHighW-1:0] extent_high_q;
  logic [LowW:0] end_low_q;
  logic fits_q;
  logic simple_ok7_q;
  logic [AXI_ADDR_W-1:0] address7_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      extent_high_q <= sum_a_high_q + sum_b_high_q + SumHighW'(extent_low_q[LowW]);
      end_low_q <= (LowW + 1)'(address6_q[LowW-1:0]) + (LowW + 1)'(extent_low_q[LowW-1:0]);
      fits_q <= ((WordsW + 1)'(words_q) <= (WordsW + 1)'(capacity6_q));
      simple_ok7_q <= simple_ok6_q;
      address7_q <= address6_q;
    end
  end

  // Stage 8: high half of the end address
  logic [EndHighW-1:0] end_high_q;
  logic [LowW-1:0] end_low8_q;
  logic fits8_q;
  logic simple_ok8_q;
  logic [AXI_ADDR_W-1:0] address8_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      end_high_q <= EndHighW'(address7_q[AXI_ADDR_W-1:LowW]) + EndHighW'(extent_high_q) +
          EndHighW'(end_low_q[LowW]);
      end_low8_q <= end_low_q[LowW-1:0];
      fits8_q <= fits_q;
      simple_ok8_q <= simple_ok7_q;
      address8_q <= address7_q;
    end
  end

  // Stage 9: end address below the address space
  logic [SumW:0] end_address;
  logic legal_q;
  hn_cmd_mem_range_t range_q;

  assign end_address = {end_high_q, end_low8_q};

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      legal_q <= simple_ok8_q && fits8_q && (end_address <= (SumW + 1)'(1) << AXI_ADDR_W);
      range_q.first <= MEM_RANGE_W'(address8_q);
      range_q.last <= MEM_RANGE_W'(end_address);
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_index = index_q[Stages-1];
  assign out_legal = legal_q;
  assign out_range = range_q;

endmodule
