// PE take monitor

module hn_tb_pe_monitor
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic act_take,
    input hn_flit_t act_flit,
    input logic weight_take,
    input hn_flit_t weight_flit,
    input logic [2:0] mac_lanes
);

  int cluster;
  int pe;

  // Find the PE from the instance path
  initial begin
    string path;
    path = $sformatf("%m");
    cluster = hn_tb_name_index(path, "g_cluster[");
    pe = hn_tb_name_index(path, "g_pe[");
    if (cluster < 0 || pe < 0) $error("PE monitor cannot place itself: %s", path);
  end

  always @(posedge clk) begin
    if (rst_n && hn_tb_globals::flits != null) begin
      if (act_take) hn_tb_globals::flits.take(1'b0, cluster, pe, act_flit);
      if (weight_take) hn_tb_globals::flits.take(1'b1, cluster, pe, weight_flit);
      if (act_take || weight_take)
        hn_tb_globals::note_step("first flit at a PE", hn_tb_edge(), 1'b0);
      hn_tb_globals::flits.mac_lanes_total += longint'(mac_lanes);
      if (mac_lanes != 0) begin
        longint now;
        now = hn_tb_edge();
        if (hn_tb_globals::lane_edge != now) begin
          hn_tb_globals::lane_edge = now;
          hn_tb_globals::lane_cycles++;
        end
        if (hn_tb_globals::first_lane_edge < 0) hn_tb_globals::first_lane_edge = now;
      end
    end
  end

endmodule
