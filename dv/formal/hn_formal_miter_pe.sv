// Reset miter of the PE

module hn_formal_miter_pe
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

  // Outputs of both PEs
  typedef struct packed {
    logic        cfg_take;
    logic        layer_active;
    logic        layer_done;
    logic        act_ready;
    logic        act_room;
    logic        act_pass_parity;
    logic        weight_ready;
    logic        weight_room;
    logic        weight_pass_parity;
    logic        preload_open;
    logic        preload_room;
    logic        preload_ready;
    logic        psum_in_ready;
    logic        psum_out_valid;
    hn_pe_psum_t psum_out;
    logic        psum_out_chain_end;
    logic [2:0]  mac_lanes;
  } pe_outputs_t;

  pe_outputs_t gold;
  pe_outputs_t gate;

  // The switch takes a flit only from a PE that is ready for it, as in the fill proof
  logic act_take;
  logic weight_take;
  logic preload_take;

  assign act_take = act_offer & gold.act_ready;
  assign weight_take = weight_offer & gold.weight_ready;
  assign preload_take = preload_offer & gold.preload_ready & ~weight_take;

  // Original and mutated PE on the same inputs
  hn_pe u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .cfg_valid         (cfg_valid),
      .cfg_take          (gold.cfg_take),
      .cfg               (cfg),
      .layer_active      (gold.layer_active),
      .layer_done        (gold.layer_done),
      .act_flit          (act_flit),
      .act_ready         (gold.act_ready),
      .act_room          (gold.act_room),
      .act_pass_parity   (gold.act_pass_parity),
      .act_take          (act_take),
      .weight_flit       (weight_flit),
      .weight_ready      (gold.weight_ready),
      .weight_room       (gold.weight_room),
      .weight_pass_parity(gold.weight_pass_parity),
      .weight_take       (weight_take),
      .preload_open      (gold.preload_open),
      .preload_room      (gold.preload_room),
      .preload_ready     (gold.preload_ready),
      .preload_take      (preload_take),
      .psum_in_valid     (psum_in_valid),
      .psum_in_ready     (gold.psum_in_ready),
      .psum_in           (psum_in),
      .psum_out_valid    (gold.psum_out_valid),
      .psum_out_ready    (psum_out_ready),
      .psum_out          (gold.psum_out),
      .psum_out_chain_end(gold.psum_out_chain_end),
      .mac_lanes         (gold.mac_lanes)
  );

  hn_pe_mutant u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .cfg_valid         (cfg_valid),
      .cfg_take          (gate.cfg_take),
      .cfg               (cfg),
      .layer_active      (gate.layer_active),
      .layer_done        (gate.layer_done),
      .act_flit          (act_flit),
      .act_ready         (gate.act_ready),
      .act_room          (gate.act_room),
      .act_pass_parity   (gate.act_pass_parity),
      .act_take          (act_take),
      .weight_flit       (weight_flit),
      .weight_ready      (gate.weight_ready),
      .weight_room       (gate.weight_room),
      .weight_pass_parity(gate.weight_pass_parity),
      .weight_take       (weight_take),
      .preload_open      (gate.preload_open),
      .preload_room      (gate.preload_room),
      .preload_ready     (gate.preload_ready),
      .preload_take      (preload_take),
      .psum_in_valid     (psum_in_valid),
      .psum_in_ready     (gate.psum_in_ready),
      .psum_in           (psum_in),
      .psum_out_valid    (gate.psum_out_valid),
      .psum_out_ready    (psum_out_ready),
      .psum_out          (gate.psum_out),
      .psum_out_chain_end(gate.psum_out_chain_end),
      .mac_lanes         (gate.mac_lanes)
  );

  // Record a configuration or flush since the last reset
  logic written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else if (flush || gold.cfg_take) begin
      written_q <= 1'b1;
    end
  end

  // Compare every output in every cycle out of reset
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (gold == gate);
    end
  end

  // Strengthening invariants, so that the comparison is inductive. The equality of every other
  // register comes from a list that the equivalence script writes from the original PE. It is
  // checked in reset too, because registers without a reset keep their contents through it.
  logic state_equal;

  `include "hn_formal_miter_pe_state.svh"

  always_ff @(posedge clk) begin
    assert (state_equal);
    if (rst_n) begin
      if (written_q) begin
        assert (u_gold.u_fetch.fill_half_q == u_gate.u_fetch.fill_half_q);
      end else begin
        assert (!gold.layer_active);
        assert (u_gold.u_fetch.preload_word_q == '0);
      end
    end
  end

endmodule
