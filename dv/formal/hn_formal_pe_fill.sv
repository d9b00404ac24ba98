// Weight fill of the PE before its first configuration

module hn_formal_pe_fill
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input logic        clk,
    input logic        reset_request,
    input logic        flush,
    input logic        cfg_valid,
    input hn_pe_cfg_t  cfg,
    input hn_flit_t    act_flit,
    input logic        act_offer,
    input hn_flit_t    weight_flit,
    input logic        weight_offer,
    input logic        preload_offer,
    input logic        psum_in_valid,
    input hn_pe_psum_t psum_in,
    input logic        psum_out_ready
);

  // Reset in the first cycle and whenever requested later
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q & ~reset_request;

  // The switch takes a flit only from a PE that is ready for it
  logic cfg_take;
  logic layer_active;
  logic act_ready;
  logic weight_ready;
  logic act_take;
  logic weight_take;
  logic preload_ready;
  logic preload_take;

  assign act_take = act_offer & act_ready;
  assign weight_take = weight_offer & weight_ready;
  assign preload_take = preload_offer & preload_ready & ~weight_take;

  hn_pe u_pe (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .cfg_valid         (cfg_valid),
      .cfg_take          (cfg_take),
      .cfg               (cfg),
      .layer_active      (layer_active),
      .layer_done        (),
      .act_flit          (act_flit),
      .act_ready         (act_ready),
      .act_room          (),
      .act_pass_parity   (),
      .act_take          (act_take),
      .weight_flit       (weight_flit),
      .weight_ready      (weight_ready),
      .weight_room       (),
      .weight_pass_parity(),
      .weight_take       (weight_take),
      .preload_open      (),
      .preload_room      (),
      .preload_ready     (preload_ready),
      .preload_take      (preload_take),
      .psum_in_valid     (psum_in_valid),
      .psum_in_ready     (),
      .psum_in           (psum_in),
      .psum_out_valid    (),
      .psum_out_ready    (psum_out_ready),
      .psum_out          (),
      .psum_out_chain_end(),
      .mac_lanes         ()
  );

  // Record a write of the fill position since the last reset
  logic written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else if (flush || cfg_take) begin
      written_q <= 1'b1;
    end
  end

  // The fill position is read only by a weight or preload take, which needs a running PE
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((!weight_take || written_q) && (!preload_take || written_q)
              && (!layer_active || written_q));
    end
  end

endmodule
