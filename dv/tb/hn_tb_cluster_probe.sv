// Cluster boundary trace for the first transfers of a run

module hn_tb_cluster_probe
  import hn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_valid,
    input logic cfg_ready,
    input hn_cluster_cfg_t cfg,
    input logic [1:0] act_valid,
    input logic [1:0] act_ready,
    input hn_flit_t [1:0] act_flit,
    input logic weight_valid,
    input logic weight_ready,
    input hn_flit_t weight_flit
);

  bit enabled;
  int shown;

  initial enabled = $test$plusargs("cluster_trace");

  always @(posedge clk) begin
    if (rst_n && enabled && shown < 12) begin
      if (cfg_valid && cfg_ready) begin
        $display(
            "CLUSTER %m cfg parity %0d filters %0d q %0d G %0d passes %0d F %0d rows %b cols %b start %b end %b lrow %0d lcol %0d dest %0d",
            cfg.layer_parity, cfg.mapping.filters, cfg.mapping.channels_per_flit,
            cfg.mapping.group_log2, cfg.mapping.passes, cfg.mapping.outputs_per_pass,
            cfg.mapping.pe_row_enable, cfg.mapping.pe_col_enable, cfg.mapping.chain_start_rows,
            cfg.mapping.chain_end_rows, cfg.placement.lrow, cfg.placement.lcol, cfg.placement.dest);
        shown++;
      end
      if (act_valid[0] && act_ready[0]) begin
        $display("CLUSTER %m act %h tag %p", act_flit[0].data, act_flit[0].tag);
        shown++;
      end
      if (weight_valid && weight_ready) begin
        $display("CLUSTER %m weight %h tag %p", weight_flit.data, weight_flit.tag);
        shown++;
      end
    end
  end

endmodule
