// Row-stationary processing element

module hn_pe
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    // Layer configuration
    input  logic              cfg_valid,
    output logic              cfg_take,
    input  hn_pe_cfg_t        cfg,
    output logic              layer_active,
    output logic              layer_done,
    // Activations
    input  hn_flit_t          act_flit,
    output logic              act_ready,
    output logic              act_room,
    output logic              act_pass_parity,
    input  logic              act_take,
    // Weights
    input  hn_flit_t          weight_flit,
    output logic              weight_ready,
    output logic              weight_room,
    output logic              weight_pass_parity,
    input  logic              weight_take,
    // Next-layer weight preload
    output logic              preload_open,
    output logic              preload_room,
    output logic              preload_ready,
    input  logic              preload_take,
    // Psum from the PE above
    input  logic              psum_in_valid,
    output logic              psum_in_ready,
    input  hn_pe_psum_t       psum_in,
    // Psum down the column
    output logic              psum_out_valid,
    input  logic              psum_out_ready,
    output hn_pe_psum_t       psum_out,
    output logic              psum_out_chain_end,
    output logic        [2:0] mac_lanes
);

  typedef enum logic {
    PE_WAIT,
    PE_RUN
  } pe_state_e;

  pe_state_e state_q;
  hn_pe_cfg_t cfg_q;
  logic run;
  logic layer_last_product;
  logic drain_push;
  hn_pe_drain_t drain_push_entry;
  logic [1:0] drain_count;
  logic [1:0] bank_busy;
  logic operand_valid;
  hn_pe_operand_t operand;

  // Switch layers after the last product
  assign run = (state_q == PE_RUN);
  assign cfg_take = (state_q == PE_WAIT) & cfg_valid;
  assign layer_active = run;
  assign layer_done = layer_last_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PE_WAIT;
    end else if (flush) begin
      state_q <= PE_WAIT;
    end else if (cfg_take) begin
      state_q <= PE_RUN;
    end else if (layer_done) begin
      state_q <= PE_WAIT;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      cfg_q <= cfg;
    end
  end

  hn_pe_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .cfg_take          (cfg_take),
      .run               (run),
      .cfg_q             (cfg_q),
      .cfg_valid         (cfg_valid),
      .cfg               (cfg),
      .act_flit          (act_flit),
      .act_ready         (act_ready),
      .act_room          (act_room),
      .act_pass_parity   (act_pass_parity),
      .act_take          (act_take),
      .weight_flit       (weight_flit),
      .weight_ready      (weight_ready),
      .weight_room       (weight_room),
      .weight_pass_parity(weight_pass_parity),
      .weight_take       (weight_take),
      .preload_open      (preload_open),
      .preload_room      (preload_room),
      .preload_ready     (preload_ready),
      .preload_take      (preload_take),
      .drain_count       (drain_count),
      .bank_busy         (bank_busy),
      .drain_push        (drain_push),
      .drain_push_entry  (drain_push_entry),
      .layer_last_product(layer_last_product),
      .operand_valid     (operand_valid),
      .operand           (operand),
      .mac_lanes         (mac_lanes)
  );

  hn_pe_mac u_mac (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .operand_valid     (operand_valid),
      .operand           (operand),
      .drain_push        (drain_push),
      .drain_push_entry  (drain_push_entry),
      .drain_count       (drain_count),
      .bank_busy         (bank_busy),
      .psum_in_valid     (psum_in_valid),
      .psum_in_ready     (psum_in_ready),
      .psum_in           (psum_in),
      .psum_out_valid    (psum_out_valid),
      .psum_out_ready    (psum_out_ready),
      .psum_out          (psum_out),
      .psum_out_chain_end(psum_out_chain_end)
  );

endmodule
