// Write order monitor at the AXI4 manager port

module hn_tb_write_order_monitor
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid
);

  bit address_waiting;

  // Report each write address at its first valid cycle, ahead of a response in the same cycle,
  // so that an address raised in the cycle of the record's response counts as early
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_waiting <= 1'b0;
    end else begin
      hn_tb_write_order order;
      order = hn_tb_globals::write_order;
      if (order != null) begin
        if (awvalid && !address_waiting) order.write_address(int'(awid), awaddr, int'(awlen), hn_tb_edge());
        if (bvalid && bready) order.write_response(int'(bid));
      end
      address_waiting <= awvalid && !awready;
    end
  end

endmodule
