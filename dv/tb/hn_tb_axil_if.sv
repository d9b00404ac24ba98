// AXI4-Lite and sideband signals of the testbench

interface hn_tb_axil_if
  import hn_pkg::*;
(
    input logic clk
);
  logic                   rst_n;
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic [            2:0] awprot;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [            3:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic [            2:0] arprot;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   irq;
endinterface
