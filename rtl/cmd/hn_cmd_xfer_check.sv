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
  localparam int TermW = 48;
  localparam int SumW = TermW + 2;
  localparam int CountW = 16;
  localparam int PadCountW = CountW + 2;
  localparam int WordsW = 16;
  localparam int Stages = 6;

  // Words a count product is capped at; any value past it exceeds every region
  localparam logic [WordsW:0] WordsCap = (WordsW + 1)'(1) << WordsW;

  function automatic logic [WordsW:0] saturate(logic [2*PadCountW-1:0] value);
    return (value >= (2 * PadCountW)'(WordsCap)) ? WordsCap : (WordsW + 1)'(value);
  endfunction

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

  always_ff @(posedge clk) begin
    if (in_valid) begin
      xfer_q <= in_xfer;
      simple_ok_q <= (in_xfer.address[2:0] == '0) && (in_xfer.run_bytes[2:0] == '0) &&
          (in_xfer.run_bytes != '0) && (in_xfer.count1 != '0) && (in_xfer.count2 != '0) &&
          (in_xfer.count3 != '0) && (in_xfer.address[63:AXI_ADDR_W] == '0) &&
          region_legal(
          in_xfer.region
      );
    end
  end

  // Stage 2: partial products of the strides, and the padded counts
  logic [2:0][31:0] product_low_q;
  logic [2:0][31:0] product_high_q;
  logic [PadCountW-1:0] span2_q;
  logic [PadCountW-1:0] span1_q;
  logic [WordsW:0] run_words_q;
  logic simple_ok2_q;
  logic [AXI_ADDR_W-1:0] address2_q;
  logic [15:0] run_bytes2_q;
  logic [15:0] count3_2_q;
  logic [GB_INDEX_W:0] capacity2_q;
  logic [2:0][CountW-1:0] steps;
  logic [2:0][31:0] strides;

  assign steps[0]   = xfer_q.count1 - 1'b1;
  assign steps[1]   = xfer_q.count2 - 1'b1;
  assign steps[2]   = xfer_q.count3 - 1'b1;
  assign strides[0] = xfer_q.stride1;
  assign strides[1] = xfer_q.stride2;
  assign strides[2] = xfer_q.stride3;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int term = 0; term < 3; term++) begin
        product_low_q[term]  <= steps[term] * strides[term][15:0];
        product_high_q[term] <= steps[term] * strides[term][31:16];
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

  // Stage 3: whole stride terms, and the two word products
  logic [2:0][TermW-1:0] term_q;
  logic [WordsW:0] words_a_q;
  logic [WordsW:0] words_b_q;
  logic simple_ok3_q;
  logic [AXI_ADDR_W-1:0] address3_q;
  logic [15:0] run_bytes3_q;
  logic [GB_INDEX_W:0] capacity3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int term = 0; term < 3; term++) begin
        term_q[term] <= TermW'(product_low_q[term]) + (TermW'(product_high_q[term]) << 16);
      end
      words_a_q <= saturate((2 * PadCountW)'(count3_2_q) * (2 * PadCountW)'(run_words_q));
      words_b_q <= saturate((2 * PadCountW)'(span2_q) * (2 * PadCountW)'(span1_q));
      simple_ok3_q <= simple_ok2_q;
      address3_q <= address2_q;
      run_bytes3_q <= run_bytes2_q;
      capacity3_q <= capacity2_q;
    end
  end

  // Stage 4: partial sums and the word count
  logic [SumW-1:0] sum_a_q;
  logic [SumW-1:0] sum_b_q;
  logic [WordsW:0] words_q;
  logic simple_ok4_q;
  logic [AXI_ADDR_W-1:0] address4_q;
  logic [GB_INDEX_W:0] capacity4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sum_a_q <= SumW'(term_q[0]) + SumW'(term_q[1]);
      sum_b_q <= SumW'(term_q[2]) + SumW'(run_bytes3_q);
      words_q <= saturate((2 * PadCountW)'(words_a_q) * (2 * PadCountW)'(words_b_q));
      simple_ok4_q <= simple_ok3_q;
      address4_q <= address3_q;
      capacity4_q <= capacity3_q;
    end
  end

  // Stage 5: extent and the capacity rule
  logic [SumW-1:0] extent_q;
  logic fits_q;
  logic simple_ok5_q;
  logic [AXI_ADDR_W-1:0] address5_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      extent_q <= sum_a_q + sum_b_q;
      fits_q <= ((WordsW + 1)'(words_q) <= (WordsW + 1)'(capacity4_q));
      simple_ok5_q <= simple_ok4_q;
      address5_q <= address4_q;
    end
  end

  // Stage 6: end address below the address space
  logic [SumW:0] end_address;
  logic legal_q;
  hn_cmd_mem_range_t range_q;

  assign end_address = (SumW + 1)'(address5_q) + (SumW + 1)'(extent_q);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      legal_q <= simple_ok5_q && fits_q && (end_address <= (SumW + 1)'(1) << AXI_ADDR_W);
      range_q.first <= MEM_RANGE_W'(address5_q);
      range_q.last <= MEM_RANGE_W'(end_address);
    end
  end

  assign out_valid = valid_q[5];
  assign out_index = index_q[5];
  assign out_legal = legal_q;
  assign out_range = range_q;

endmodule
