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
  localparam int StrideBytes = 4;
  localparam int PartialW = 24;
  localparam int HalfW = 32;
  localparam int TermW = 48;
  localparam int SumW = TermW + 2;
  localparam int CountW = 16;
  localparam int PadCountW = CountW + 2;
  localparam int WordsW = SAT_WORDS_W;
  localparam int Stages = 8;

  // Valid and index pipeline
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][IndexW-1:0] index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    index_q <= {index_q[Stages-2:0], in_index};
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

  // Stage 2: byte partial products of the strides, and the padded counts
  logic [Terms-1:0][StrideBytes-1:0][PartialW-1:0] partial_q;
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
        for (int part = 0; part < StrideBytes; part++) begin
          partial_q[term][part] <= PartialW'(steps_q[term]) * PartialW'(strides[term][part*8+:8]);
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

  // Stage 3: low and high halves of the stride terms, and the word product operands
  logic [Terms-1:0][HalfW-1:0] half_low_q;
  logic [Terms-1:0][HalfW-1:0] half_high_q;
  hn_cmd_sat_operands_t words_a_operands_q;
  hn_cmd_sat_operands_t words_b_operands_q;
  logic simple_ok3_q;
  logic [AXI_ADDR_W-1:0] address3_q;
  logic [15:0] run_bytes3_q;
  logic [GB_INDEX_W:0] capacity3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int term = 0; term < Terms; term++) begin
        half_low_q[term]  <= HalfW'(partial_q[term][0]) + (HalfW'(partial_q[term][1]) << 8);
        half_high_q[term] <= HalfW'(partial_q[term][2]) + (HalfW'(partial_q[term][3]) << 8);
      end
      words_a_operands_q <= sat_operands(SAT_OPERAND_W'(count3_2_q), SAT_OPERAND_W'(run_words_q));
      words_b_operands_q <= sat_operands(SAT_OPERAND_W'(span2_q), SAT_OPERAND_W'(span1_q));
      simple_ok3_q <= simple_ok2_q;
      address3_q <= address2_q;
      run_bytes3_q <= run_bytes2_q;
      capacity3_q <= capacity2_q;
    end
  end

  // Stage 4: whole stride terms, and the two word products
  logic [Terms-1:0][TermW-1:0] term_q;
  logic [WordsW:0] words_a_q;
  logic [WordsW:0] words_b_q;
  logic simple_ok4_q;
  logic [AXI_ADDR_W-1:0] address4_q;
  logic [15:0] run_bytes4_q;
  logic [GB_INDEX_W:0] capacity4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int term = 0; term < Terms; term++) begin
        term_q[term] <= TermW'(half_low_q[term]) + (TermW'(half_high_q[term]) << 16);
      end
      words_a_q <= sat_product(words_a_operands_q);
      words_b_q <= sat_product(words_b_operands_q);
      simple_ok4_q <= simple_ok3_q;
      address4_q <= address3_q;
      run_bytes4_q <= run_bytes3_q;
      capacity4_q <= capacity3_q;
    end
  end

  // Stage 5: partial sums, and the operands of the word count
  logic [SumW-1:0] sum_a_q;
  logic [SumW-1:0] sum_b_q;
  hn_cmd_sat_operands_t words_operands_q;
  logic simple_ok5_q;
  logic [AXI_ADDR_W-1:0] address5_q;
  logic [GB_INDEX_W:0] capacity5_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      sum_a_q <= SumW'(term_q[0]) + SumW'(term_q[1]);
      sum_b_q <= SumW'(term_q[2]) + SumW'(run_bytes4_q);
      words_operands_q <= sat_operands(SAT_OPERAND_W'(words_a_q), SAT_OPERAND_W'(words_b_q));
      simple_ok5_q <= simple_ok4_q;
      address5_q <= address4_q;
      capacity5_q <= capacity4_q;
    end
  end

  // Stage 6: extent and the word count
  logic [SumW-1:0] extent_q;
  logic [WordsW:0] words_q;
  logic simple_ok6_q;
  logic [AXI_ADDR_W-1:0] address6_q;
  logic [GB_INDEX_W:0] capacity6_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      extent_q <= sum_a_q + sum_b_q;
      words_q <= sat_product(words_operands_q);
      simple_ok6_q <= simple_ok5_q;
      address6_q <= address5_q;
      capacity6_q <= capacity5_q;
    end
  end

  // Stage 7: end address, and the capacity rule
  logic [SumW:0] end_address_q;
  logic fits_q;
  logic simple_ok7_q;
  logic [AXI_ADDR_W-1:0] address7_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      end_address_q <= (SumW + 1)'(address6_q) + (SumW + 1)'(extent_q);
      fits_q <= ((WordsW + 1)'(words_q) <= (WordsW + 1)'(capacity6_q));
      simple_ok7_q <= simple_ok6_q;
      address7_q <= address6_q;
    end
  end

  // Stage 8: end address below the address space
  logic legal_q;
  hn_cmd_mem_range_t range_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      legal_q <= simple_ok7_q && fits_q && (end_address_q <= (SumW + 1)'(1) << AXI_ADDR_W);
      range_q.first <= MEM_RANGE_W'(address7_q);
      range_q.last <= MEM_RANGE_W'(end_address_q);
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_index = index_q[Stages-1];
  assign out_legal = legal_q;
  assign out_range = range_q;

endmodule
