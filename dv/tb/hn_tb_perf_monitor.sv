// Bank, feeder and output-stage cycle monitors

module hn_tb_bank_monitor
  import hn_pkg::*;
  import hn_tb_directed_pkg::*;
#(
    parameter int PORTS = 22
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [GB_BANKS-1:0]            bank_open,
    input logic [GB_BANKS-1:0][PORTS-1:0] bank_port_request
);

  // Count busy banks and banks that refuse a request in the same cycle. Write through the static
  // handle, because the simulator drops a block whose only effect is a write through a local copy.
  always @(posedge clk) begin
    if (rst_n && hn_tb_directed_globals::buffer != null
        && hn_tb_directed_globals::buffer.enabled) begin
      hn_tb_directed_globals::buffer.span++;
      for (int b = 0; b < GB_BANKS; b++) begin
        if (bank_open[b] && bank_port_request[b] != '0)
          hn_tb_directed_globals::buffer.bank_busy[b]++;
        if (bank_open[b] && $countones(bank_port_request[b]) > 1)
          hn_tb_directed_globals::buffer.bank_conflict[b]++;
      end
    end
  end

endmodule

module hn_tb_feeder_monitor
  import hn_tb_directed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic gbuf_valid,
    input logic gbuf_ready,
    input logic issue_valid,
    input logic credit_ok,
    input logic row_wait,
    input logic mesh_valid,
    input logic mesh_ready
);

  int slot = -1;

  // Take a counter slot once the buffer monitor has made the counts
  always @(posedge clk) begin
    hn_tb_buffer_counts counts;
    counts = hn_tb_directed_globals::buffer;
    if (counts != null && slot < 0) slot = counts.add_feeder();
    if (rst_n && counts != null && counts.enabled && slot >= 0) begin
      if (busy) counts.feeder_busy[slot]++;
      if (gbuf_valid && !gbuf_ready) counts.feeder_buffer_wait[slot]++;
      if (issue_valid && !credit_ok) counts.feeder_credit_wait[slot]++;
      if (row_wait) counts.feeder_row_wait[slot]++;
      if (mesh_valid && !mesh_ready) counts.feeder_mesh_wait[slot]++;
    end
  end

endmodule

module hn_tb_out_monitor
  import hn_tb_directed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic post_valid,
    input logic post_ready,
    input logic chain_out_valid,
    input logic chain_out_ready,
    input logic spill_valid,
    input logic spill_ready
);

  int slot = -1;

  always @(posedge clk) begin
    hn_tb_buffer_counts counts;
    logic valid;
    logic fire;
    counts = hn_tb_directed_globals::buffer;
    if (counts != null && slot < 0) slot = counts.add_output();
    valid = post_valid | chain_out_valid | spill_valid;
    fire = (post_valid & post_ready) | (chain_out_valid & chain_out_ready) | (spill_valid & spill_ready);
    if (rst_n && counts != null && counts.enabled && slot >= 0) begin
      if (valid) counts.out_valid[slot]++;
      if (fire) counts.out_pairs[slot]++;
      if (valid && !fire) counts.out_wait[slot]++;
    end
  end

endmodule

`ifndef HN_GATE_SIM

bind hn_gbuf hn_tb_bank_monitor #(
    .PORTS(PORTS)
) u_tb_bank_monitor (
    .clk              (clk),
    .rst_n            (rst_n),
    .bank_open        (bank_open),
    .bank_port_request(bank_port_request)
);

bind hn_feeder hn_tb_feeder_monitor u_tb_feeder_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy       (busy),
    .gbuf_valid (gbuf_valid),
    .gbuf_ready (gbuf_ready),
    .issue_valid(issue_valid),
    .credit_ok  (credit_ok),
    .row_wait   (issue_valid & credit_ok & ~row_ok),
    .mesh_valid (mesh_valid),
    .mesh_ready (mesh_ready)
);

bind hn_cluster_out hn_tb_out_monitor u_tb_out_monitor (
    .clk            (clk),
    .rst_n          (rst_n),
    .post_valid     (post_valid),
    .post_ready     (post_ready),
    .chain_out_valid(chain_out_valid),
    .chain_out_ready(chain_out_ready),
    .spill_valid    (spill_valid),
    .spill_ready    (spill_ready)
);

`endif
