// Buffer access monitor

module hn_tb_directed_monitor
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_tb_directed_pkg::*;
#(
    parameter int PORTS = 22
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic       [PORTS-1:0] port_req_valid,
    input logic       [PORTS-1:0] port_req_ready,
    input hn_gb_req_t [PORTS-1:0] port_req
);

  // Register with the testbench
  initial begin
    hn_tb_directed_globals::buffer = new(PORTS);
  end

  // Count each request the crossbar accepts
  always @(posedge clk) begin
    if (rst_n && hn_tb_directed_globals::buffer != null) begin
      for (int p = 0; p < PORTS; p++) begin
        if (port_req_valid[p] && port_req_ready[p])
          hn_tb_directed_globals::buffer.count(p, port_req[p].write, hn_tb_globals::cycle);
      end
    end
  end

endmodule

`ifndef HN_GATE_SIM

bind hn_gbuf hn_tb_directed_monitor #(
    .PORTS(PORTS)
) u_tb_directed_monitor (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_req_valid(port_req_valid),
    .port_req_ready(port_req_ready),
    .port_req      (port_req)
);

`endif
