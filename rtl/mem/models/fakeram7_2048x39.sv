// Simulation model of the 2048x39 SRAM macro

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  // Write the whole word; a read returns the word held before the edge
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Invert one stored bit, for error injection by the testbench
  task automatic flip_bit(input int row, input int bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endtask

  // Leave the output unknown after an idle or write cycle so no reader can rely on it
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
