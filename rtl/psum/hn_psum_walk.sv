// Psum stream word walk

module hn_psum_walk
  import hn_pkg::*;
  import hn_psum_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    start,
    input  logic                    enable,
    input  logic [PSUM_COUNT_W-1:0] last_word,
    input  logic [PSUM_COUNT_W-1:0] last_pass,
    input  logic [PSUM_COUNT_W-1:0] channel_passes,
    input  logic [PSUM_COUNT_W-1:0] passes,
    input  logic [  GB_INDEX_W-1:0] base,
    input  logic                    step,
    output logic                    active,
    output logic [  GB_INDEX_W-1:0] index,
    output logic                    last
);

  logic active_q;
  logic [PSUM_COUNT_W-1:0] word_q;
  logic [PSUM_COUNT_W-1:0] pass_q;
  logic [PSUM_COUNT_W-1:0] passes_left_q;
  logic [GB_INDEX_W-1:0] base_q;
  logic [GB_INDEX_W-1:0] index_q;

  logic word_last;
  logic pass_last;
  logic block_last;

  // Decode the end of a pass, of a block of spilled passes and of the layer
  assign word_last = (word_q == last_word);
  assign pass_last = (pass_q == last_pass);
  assign block_last = (passes_left_q <= channel_passes);

  assign active = active_q;
  assign index = index_q;
  assign last = active_q & word_last & pass_last & block_last;

  // Start and end the walk. Only the active flag sees the flush, because the flush arrives late
  // in the cycle and the counters are loaded again at every start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (flush) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= enable;
    end else if (step && word_last && pass_last && block_last) begin
      active_q <= 1'b0;
    end
  end

  // Step through the words of each spilled pass, and the spilled passes of each output pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      pass_q <= '0;
      passes_left_q <= '0;
      base_q <= '0;
      index_q <= '0;
    end else if (start) begin
      word_q <= '0;
      pass_q <= '0;
      passes_left_q <= passes;
      base_q <= base;
      index_q <= base;
    end else if (step) begin
      if (!word_last) begin
        word_q  <= word_q + 1'b1;
        index_q <= index_q + 1'b1;
      end else begin
        word_q  <= '0;
        index_q <= base_q;
        if (!pass_last) begin
          pass_q <= pass_q + 1'b1;
        end else begin
          pass_q <= '0;
          passes_left_q <= passes_left_q - channel_passes;
        end
      end
    end
  end

endmodule
