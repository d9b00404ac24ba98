// Register file wrapper checker

module hn_rf_1r1w_checker #(
    parameter int ROWS  = 512,
    parameter int WIDTH = 128
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    wr_en,
    input logic [$clog2(ROWS)-1:0] wr_addr,
    input logic                    rd_en,
    input logic [$clog2(ROWS)-1:0] rd_addr,
    input logic                    rd_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check the enables are known
  a_known_controls :
  assert property (!$isunknown({wr_en, rd_en}))
  else $error("hn_rf_1r1w: unknown enable");

  // Check no read meets a write to its row, whose result would be the old row
  a_no_same_row :
  assert property (wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("hn_rf_1r1w: read and write of row %0d in one cycle (width %0d)", rd_addr, WIDTH);

  // Check the read latency is exactly two cycles
  a_read_latency :
  assert property (rd_en |-> ##2 rd_valid)
  else $error("hn_rf_1r1w: read data late");

  a_read_source :
  assert property (##2 rd_valid |-> $past(rd_en, 2))
  else $error("hn_rf_1r1w: read data without a read");

  c_back_to_back :
  cover property (rd_en ##1 rd_en);

endmodule
