// Processing cluster

module hn_cluster
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              cfg_valid,
    output logic                              cfg_ready,
    input  hn_cluster_cfg_t                   cfg,
    input  logic            [            1:0] act_valid,
    output logic            [            1:0] act_ready,
    input  hn_flit_t        [            1:0] act_flit,
    input  logic                              weight_valid,
    output logic                              weight_ready,
    input  hn_flit_t                          weight_flit,
    input  logic                              chain_in_valid,
    output logic                              chain_in_ready,
    input  hn_psum_pair_t                     chain_in,
    input  logic                              reload_valid,
    output logic                              reload_ready,
    input  hn_psum_pair_t                     reload,
    output logic                              post_valid,
    input  logic                              post_ready,
    output hn_psum_pair_t                     post,
    output logic                              chain_out_valid,
    input  logic                              chain_out_ready,
    output hn_psum_pair_t                     chain_out,
    output logic                              spill_valid,
    input  logic                              spill_ready,
    output hn_psum_pair_t                     spill,
    output logic            [MAC_COUNT_W-1:0] mac_lanes,
    output logic                              busy,
    input  logic                              flush
);

  localparam int PeCount = PES_PER_CLUSTER;
  localparam int LaneW = 3;
  localparam int PartialW = LaneW + 2;

  // Sequencer state
  logic [CONSUMERS-1:0] consumer_take;
  logic [CONSUMERS-1:0] consumer_done;
  logic [CONSUMERS-1:0] consumer_offer;
  logic [CONSUMERS-1:0] consumer_slot;
  hn_layer_common_t [1:0] slot_common;
  hn_pe_ids_t [1:0][PeCount-1:0] slot_ids;
  logic [1:0][CONSUMERS-1:0] slot_pending;
  logic [LAYER_SEQ_W-1:0] publish_count;
  logic switch_seq_hold;
  logic seq_busy;
  logic out_busy;

  // PE signals
  logic [PeCount-1:0] pe_active;
  logic [PeCount-1:0] pe_act_ready;
  logic [PeCount-1:0] pe_act_room;
  logic [PeCount-1:0] pe_act_parity;
  logic [PeCount-1:0] pe_act_take;
  hn_flit_t [PeCount-1:0] pe_act_flit;
  logic [PeCount-1:0] pe_weight_ready;
  logic [PeCount-1:0] pe_weight_room;
  logic [PeCount-1:0] pe_weight_parity;
  logic [PeCount-1:0] pe_weight_take;
  logic [PeCount-1:0] pe_preload_open;
  logic [PeCount-1:0] pe_preload_room;
  logic [PeCount-1:0] pe_preload_ready;
  logic [PeCount-1:0] pe_weight_preload_take;
  hn_flit_t pe_weight_flit;
  logic [PeCount-1:0] pe_psum_in_valid;
  logic [PeCount-1:0] pe_psum_in_ready;
  hn_pe_psum_t [PeCount-1:0] pe_psum_in;
  logic [PeCount-1:0] pe_psum_out_valid;
  logic [PeCount-1:0] pe_psum_out_ready;
  hn_pe_psum_t [PeCount-1:0] pe_psum_out;
  logic [PeCount-1:0] pe_psum_out_chain_end;
  logic [PeCount-1:0][LaneW-1:0] pe_mac_lanes;
  logic [PeCount-1:0] out_pe_valid;
  logic [PeCount-1:0] out_pe_ready;

  // Input ports behind the reset gate
  logic open_q;
  logic port_seq_cfg_valid;
  logic seq_port_cfg_ready;
  logic [1:0] port_switch_act_valid;
  logic [1:0] switch_port_act_ready;
  logic port_switch_weight_valid;
  logic switch_port_weight_ready;
  logic port_out_chain_valid;
  logic out_port_chain_ready;
  logic port_out_reload_valid;
  logic out_port_reload_ready;

  // Keep every input port closed through reset and up to the first cluster clock after it. Each
  // valid is gated with its ready, so no stage takes an item that its source saw refused.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign port_seq_cfg_valid = cfg_valid & open_q;
  assign cfg_ready = seq_port_cfg_ready & open_q;
  assign port_switch_act_valid = act_valid & {2{open_q}};
  assign act_ready = switch_port_act_ready & {2{open_q}};
  assign port_switch_weight_valid = weight_valid & open_q;
  assign weight_ready = switch_port_weight_ready & open_q;
  assign port_out_chain_valid = chain_in_valid & open_q;
  assign chain_in_ready = out_port_chain_ready & open_q;
  assign port_out_reload_valid = reload_valid & open_q;
  assign reload_ready = out_port_reload_ready & open_q;

  hn_cluster_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .cfg_valid     (port_seq_cfg_valid),
      .cfg_ready     (seq_port_cfg_ready),
      .cfg           (cfg),
      .consumer_take (consumer_take),
      .consumer_done (consumer_done),
      .consumer_offer(consumer_offer),
      .consumer_slot (consumer_slot),
      .slot_common   (slot_common),
      .slot_ids      (slot_ids),
      .slot_pending  (slot_pending),
      .publish_count (publish_count),
      .layer_hold    (switch_seq_hold),
      .busy          (seq_busy)
  );

  hn_cluster_switch u_switch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush                 (flush),
      .act_valid             (port_switch_act_valid),
      .act_ready             (switch_port_act_ready),
      .act_flit              (act_flit),
      .weight_valid          (port_switch_weight_valid),
      .weight_ready          (switch_port_weight_ready),
      .weight_flit           (weight_flit),
      .slot_common           (slot_common),
      .slot_ids              (slot_ids),
      .slot_pending          (slot_pending),
      .publish_count         (publish_count),
      .layer_hold            (switch_seq_hold),
      .pe_active             (pe_active),
      .pe_slot               (consumer_slot[PeCount-1:0]),
      .pe_act_room           (pe_act_room),
      .pe_act_parity         (pe_act_parity),
      .pe_weight_room        (pe_weight_room),
      .pe_weight_parity      (pe_weight_parity),
      .pe_preload_open       (pe_preload_open),
      .pe_preload_room       (pe_preload_room),
      .pe_act_flit           (pe_act_flit),
      .pe_act_take           (pe_act_take),
      .pe_weight_flit        (pe_weight_flit),
      .pe_weight_take        (pe_weight_take),
      .pe_weight_preload_take(pe_weight_preload_take)
  );

  // Processing elements and their column links
  for (genvar i = 0; i < PeCount; i++) begin : g_pe
    localparam int Row = i / PE_DIM;
    logic next_slot;
    hn_pe_cfg_t pe_cfg;

    assign next_slot = ~consumer_slot[i];
    assign pe_cfg = pe_cfg_build(slot_common[next_slot], slot_ids[next_slot][i]);

    hn_pe u_pe (
        .clk               (clk),
        .rst_n             (rst_n),
        .flush             (flush),
        .cfg_valid         (consumer_offer[i]),
        .cfg_take          (consumer_take[i]),
        .cfg               (pe_cfg),
        .layer_active      (pe_active[i]),
        .layer_done        (consumer_done[i]),
        .act_flit          (pe_act_flit[i]),
        .act_ready         (pe_act_ready[i]),
        .act_room          (pe_act_room[i]),
        .act_pass_parity   (pe_act_parity[i]),
        .act_take          (pe_act_take[i]),
        .weight_flit       (pe_weight_flit),
        .weight_ready      (pe_weight_ready[i]),
        .weight_room       (pe_weight_room[i]),
        .weight_pass_parity(pe_weight_parity[i]),
        .weight_take       (pe_weight_take[i]),
        .preload_open      (pe_preload_open[i]),
        .preload_room      (pe_preload_room[i]),
        .preload_ready     (pe_preload_ready[i]),
        .preload_take      (pe_weight_preload_take[i]),
        .psum_in_valid     (pe_psum_in_valid[i]),
        .psum_in_ready     (pe_psum_in_ready[i]),
        .psum_in           (pe_psum_in[i]),
        .psum_out_valid    (pe_psum_out_valid[i]),
        .psum_out_ready    (pe_psum_out_ready[i]),
        .psum_out          (pe_psum_out[i]),
        .psum_out_chain_end(pe_psum_out_chain_end[i]),
        .mac_lanes         (pe_mac_lanes[i])
    );

    // Route each pair down the column or to the output stage, as its own layer says
    if (Row == 0) begin : g_top
      assign pe_psum_in_valid[i] = 1'b0;
      assign pe_psum_in[i] = '0;
    end else begin : g_link
      assign pe_psum_in_valid[i] = pe_psum_out_valid[i-PE_DIM] & ~pe_psum_out_chain_end[i-PE_DIM];
      assign pe_psum_in[i] = pe_psum_out[i-PE_DIM];
    end

    if (Row == PE_DIM - 1) begin : g_bottom
      assign pe_psum_out_ready[i] = pe_psum_out_chain_end[i] & out_pe_ready[i];
    end else begin : g_down
      assign pe_psum_out_ready[i] = pe_psum_out_chain_end[i] ? out_pe_ready[i] : pe_psum_in_ready[i+PE_DIM];
    end

    assign out_pe_valid[i] = pe_psum_out_valid[i] & pe_psum_out_chain_end[i];
  end

  hn_cluster_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .cfg_offer      (consumer_offer[CONSUMER_OUT]),
      .cfg_take       (consumer_take[CONSUMER_OUT]),
      .cfg_slot       (consumer_slot[CONSUMER_OUT]),
      .layer_done     (consumer_done[CONSUMER_OUT]),
      .slot_common    (slot_common),
      .slot_ids       (slot_ids),
      .pe_valid       (out_pe_valid),
      .pe_ready       (out_pe_ready),
      .pe_psum        (pe_psum_out),
      .chain_in_valid (port_out_chain_valid),
      .chain_in_ready (out_port_chain_ready),
      .chain_in       (chain_in),
      .reload_valid   (port_out_reload_valid),
      .reload_ready   (out_port_reload_ready),
      .reload         (reload),
      .post_valid     (post_valid),
      .post_ready     (post_ready),
      .post           (post),
      .chain_out_valid(chain_out_valid),
      .chain_out_ready(chain_out_ready),
      .chain_out      (chain_out),
      .spill_valid    (spill_valid),
      .spill_ready    (spill_ready),
      .spill          (spill),
      .busy           (out_busy)
  );

  // Sum the lane counts over two registered stages. A flush leaves them alone, because they count
  // products already issued, and they drain to zero once the flushed PEs report no lanes.
  logic [PE_DIM-1:0][PartialW-1:0] lane_partial_q;
  logic [MAC_COUNT_W-1:0] mac_lanes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_partial_q <= '0;
      mac_lanes_q <= '0;
    end else begin
      for (int group = 0; group < PE_DIM; group++) begin
        lane_partial_q[group] <= PartialW'(pe_mac_lanes[group*PE_DIM]) + PartialW'(pe_mac_lanes[group*PE_DIM+1])
            + PartialW'(pe_mac_lanes[group*PE_DIM+2]) + PartialW'(pe_mac_lanes[group*PE_DIM+3]);
      end
      mac_lanes_q <= MAC_COUNT_W'(lane_partial_q[0]) + MAC_COUNT_W'(lane_partial_q[1])
          + MAC_COUNT_W'(lane_partial_q[2]) + MAC_COUNT_W'(lane_partial_q[3]);
    end
  end

  // The switch decides from room and pass parity; the full ready is for the PE checker
  logic unused_ready;
  assign unused_ready = ^{pe_act_ready, pe_weight_ready, pe_preload_ready};

  assign mac_lanes = mac_lanes_q;
  assign busy = seq_busy | out_busy | (pe_active != '0) | (pe_psum_out_valid != '0);

endmodule
