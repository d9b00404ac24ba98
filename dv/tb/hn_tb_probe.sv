// Handshake counter at a unit boundary

module hn_tb_probe
  import hn_tb_base_pkg::*;
#(
    parameter int WIDTH = 1,
    parameter string NAME = "probe"
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] valid,
    input logic [WIDTH-1:0] ready
);

  hn_tb_probe_counts counts;

  // Register with the testbench
  initial begin
    counts = new($sformatf("%m"), WIDTH);
    hn_tb_globals::probes.push_back(counts);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (valid[i] && ready[i]) begin
          counts.transfers[i]++;
          counts.last_transfer = hn_tb_globals::cycle;
        end
        if (valid[i] && !ready[i]) counts.stalls[i]++;
      end
    end
  end

endmodule
