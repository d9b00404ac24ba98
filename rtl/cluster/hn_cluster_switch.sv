// Cluster all-to-all switch

module hn_cluster_switch
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        flush,
    // Local ports from the routers
    input  logic             [                1:0]                      act_valid,
    output logic             [                1:0]                      act_ready,
    input  hn_flit_t         [                1:0]                      act_flit,
    input  logic                                                        weight_valid,
    output logic                                                        weight_ready,
    input  hn_flit_t                                                    weight_flit,
    // Layer slots
    input  hn_layer_common_t [                1:0]                      slot_common,
    input  hn_pe_ids_t       [                1:0][PES_PER_CLUSTER-1:0] slot_ids,
    input  logic             [                1:0][      CONSUMERS-1:0] slot_pending,
    input  logic             [    LAYER_SEQ_W-1:0]                      publish_count,
    // PE state
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_active,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_slot,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_act_ready,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_weight_ready,
    // Delivery
    output hn_flit_t         [PES_PER_CLUSTER-1:0]                      pe_act_flit,
    output logic             [PES_PER_CLUSTER-1:0]                      pe_act_take,
    output hn_flit_t                                                    pe_weight_flit,
    output logic             [PES_PER_CLUSTER-1:0]                      pe_weight_take
);

  localparam int Ports = 3;
  localparam int PortWeight = 2;

  hn_flit_t [Ports-1:0] in_flit;
  logic [Ports-1:0] in_valid;
  logic [Ports-1:0] in_ready;
  hn_flit_t [Ports-1:0] head_flit;
  logic [Ports-1:0] head_valid;
  logic [Ports-1:0] head_fire;
  logic [Ports-1:0][PES_PER_CLUSTER-1:0] port_match;

  assign in_flit = {weight_flit, act_flit};
  assign in_valid = {weight_valid, act_valid};
  assign act_ready = in_ready[1:0];
  assign weight_ready = in_ready[PortWeight];

  // Register each flit at its port
  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic head_parity;
    logic layer_slot;
    logic slot_ok;
    logic [LAYER_SEQ_W-1:0] layer_q;
    logic [LAYER_SEQ_W-1:0] layer_distance;
    logic layer_live;
    logic layer_stale;
    logic layer_passed;
    logic blocked;
    logic all_ready;
    logic [PES_PER_CLUSTER-1:0] on_slot;
    logic [PES_PER_CLUSTER-1:0] listening;
    logic [PES_PER_CLUSTER-1:0] pe_ready;
    // Only the masks and the parity of the layer are read here
    /* verilator lint_off UNUSEDSIGNAL */
    hn_layer_common_t common;
    /* verilator lint_on UNUSEDSIGNAL */

    hn_cluster_skid #(
        .WIDTH($bits(hn_flit_t))
    ) u_port_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid[port]),
        .in_ready (in_ready[port]),
        .in_data  (in_flit[port]),
        .out_valid(head_valid[port]),
        .out_ready(head_fire[port]),
        .out_data (head_flit[port])
    );

    // Follow the layers in publish order; the two newest layers sit in the slots
    assign head_parity = head_flit[port].tag.layer_parity;
    assign layer_distance = publish_count - layer_q;
    assign layer_live = (layer_distance == LAYER_SEQ_W'(1)) | (layer_distance == LAYER_SEQ_W'(2));
    assign layer_stale = (layer_distance > LAYER_SEQ_W'(2));
    assign layer_slot = layer_q[0];
    assign common = slot_common[layer_slot];
    assign slot_ok = layer_live & (common.layer_parity == head_parity);

    // A flit of the other parity means the port's layer ended without its own traffic
    assign layer_passed = layer_live & head_valid[port] & (common.layer_parity != head_parity);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        layer_q <= '0;
      end else if (flush) begin
        layer_q <= '0;
      end else if (layer_stale) begin
        layer_q <= publish_count - LAYER_SEQ_W'(2);
      end else if (layer_passed || (head_fire[port] && head_flit[port].tag.last)) begin
        layer_q <= layer_q + 1'b1;
      end
    end

    // Hold the flit while a PE that still owes this layer has not switched to it
    for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_pe
      // Only the match fields of the identifiers are read here
      /* verilator lint_off UNUSEDSIGNAL */
      hn_pe_ids_t ids;
      /* verilator lint_on UNUSEDSIGNAL */
      logic row_hit;
      logic col_hit;

      assign ids = slot_ids[layer_slot][pe];
      assign on_slot[pe] = pe_active[pe] & (pe_slot[pe] == layer_slot);

      if (port == PortWeight) begin : g_weight
        assign listening[pe] = ids.enabled;
        assign row_hit = head_flit[port].tag.row_all
            | (ids.w_row.ok & ((head_flit[port].tag.row & common.w_row_mask) == ids.w_row.key));
        assign col_hit = head_flit[port].tag.col_all
            | (ids.w_col.ok & ((head_flit[port].tag.col & common.w_col_mask) == ids.w_col.key));
        assign pe_ready[pe] = pe_weight_ready[pe];
      end else begin : g_act
        assign listening[pe] = ids.enabled & (ids.act_port == 1'(port));
        assign row_hit = head_flit[port].tag.row_all
            | (ids.act_row.ok & ((head_flit[port].tag.row & common.act_row_mask) == ids.act_row.key));
        assign col_hit = head_flit[port].tag.col_all
            | (ids.act_col.ok & ((head_flit[port].tag.col & common.act_col_mask) == ids.act_col.key));
        assign pe_ready[pe] = pe_act_ready[pe];
      end

      assign port_match[port][pe] = on_slot[pe] & listening[pe] & row_hit & col_hit;
    end

    assign blocked = ((slot_pending[layer_slot][PES_PER_CLUSTER-1:0] & ~on_slot) != '0);
    assign all_ready = ((port_match[port] & ~pe_ready) == '0);
    assign head_fire[port] = head_valid[port] & slot_ok & ~blocked & all_ready;
  end

  // Each PE sees the head of the activation port it listens to in its own layer
  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_deliver
    logic port;
    assign port = slot_ids[pe_slot[pe]][pe].act_port;
    assign pe_act_flit[pe] = head_flit[{1'b0, port}];
    assign pe_act_take[pe] = head_fire[{1'b0, port}] & port_match[{1'b0, port}][pe];
    assign pe_weight_take[pe] = head_fire[PortWeight] & port_match[PortWeight][pe];
  end

  assign pe_weight_flit = head_flit[PortWeight];

endmodule
