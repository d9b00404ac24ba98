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
    output logic                                                        layer_hold,
    // PE state
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_active,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_slot,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_act_room,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_act_parity,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_weight_room,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_weight_parity,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_preload_open,
    input  logic             [PES_PER_CLUSTER-1:0]                      pe_preload_room,
    // Delivery
    output hn_flit_t         [PES_PER_CLUSTER-1:0]                      pe_act_flit,
    output logic             [PES_PER_CLUSTER-1:0]                      pe_act_take,
    output hn_flit_t                                                    pe_weight_flit,
    output logic             [PES_PER_CLUSTER-1:0]                      pe_weight_take,
    output logic             [PES_PER_CLUSTER-1:0]                      pe_weight_preload_take
);

  localparam int Ports = 3;
  localparam int PortWeight = 2;

  hn_flit_t [Ports-1:0] in_flit;
  logic [Ports-1:0] in_valid;
  logic [Ports-1:0] in_ready;
  hn_flit_t [Ports-1:0] skid_flit;
  logic [Ports-1:0] skid_valid;
  logic [Ports-1:0] skid_ready;
  hn_flit_t [Ports-1:0] head_flit;
  // Head valid is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ports-1:0] head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Ports-1:0] head_fire;
  logic [Ports-1:0][PES_PER_CLUSTER-1:0] port_match;
  logic [Ports-1:0][PES_PER_CLUSTER-1:0] port_on_slot;
  logic [Ports-1:0] port_hold;
  // Port layer state is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ports-1:0] port_layer_parity;
  logic [Ports-1:0][LAYER_SEQ_W-1:0] port_distance;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_flit = {weight_flit, act_flit};
  assign in_valid = {weight_valid, act_valid};
  assign act_ready = in_ready[1:0];
  assign weight_ready = in_ready[PortWeight];

  // Match one PE against the identifiers of one slot, reading only the match fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_match(hn_tag_t tag, hn_layer_common_t common, hn_pe_ids_t ids,
                                     logic weight, logic port);
    logic listening;
    logic row_hit;
    logic col_hit;
    if (weight) begin
      listening = ids.enabled;
      row_hit   = tag.row_all | (ids.w_row.ok & ((tag.row & common.w_row_mask) == ids.w_row.key));
      col_hit   = tag.col_all | (ids.w_col.ok & ((tag.col & common.w_col_mask) == ids.w_col.key));
    end else begin
      listening = ids.enabled & (ids.act_port == port);
      row_hit = tag.row_all | (ids.act_row.ok & ((tag.row & common.act_row_mask) == ids.act_row.key));
      col_hit = tag.col_all | (ids.act_col.ok & ((tag.col & common.act_col_mask) == ids.act_col.key));
    end
    return listening & row_hit & col_hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Each port registers the flit, matches it against both slots, then delivers it in the next stage
  for (genvar port = 0; port < Ports; port++) begin : g_port
    localparam logic IsWeight = (port == PortWeight);
    localparam logic PortBit = 1'(port);
    logic layer_slot;
    logic head_load;
    logic head_free;
    logic [LAYER_SEQ_W-1:0] layer_q;
    logic [LAYER_SEQ_W-1:0] layer_distance;
    logic layer_published;
    logic layer_skip;
    // The PEs reached ahead of their layer are read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PES_PER_CLUSTER-1:0] next_on_pe;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [1:0] slot_listened;
    logic [1:0] slot_blocked;
    logic [1:0] slot_fire;
    logic [1:0][PES_PER_CLUSTER-1:0] slot_match;
    logic [1:0][PES_PER_CLUSTER-1:0] slot_on;
    logic [1:0][PES_PER_CLUSTER-1:0] slot_next_on_pe;
    logic [1:0][PES_PER_CLUSTER-1:0] match_next;
    logic [1:0][PES_PER_CLUSTER-1:0] match_held;
    logic [1:0][PES_PER_CLUSTER-1:0] match_q;
    logic head_valid_q;
    hn_flit_t head_flit_q;
    // Only the masks and the parity of the layer are read here
    /* verilator lint_off UNUSEDSIGNAL */
    hn_layer_common_t common;
    /* verilator lint_on UNUSEDSIGNAL */

    hn_skid #(
        .WIDTH($bits(hn_flit_t))
    ) u_port_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid[port]),
        .in_ready (in_ready[port]),
        .in_data  (in_flit[port]),
        .out_valid(skid_valid[port]),
        .out_ready(skid_ready[port]),
        .out_data (skid_flit[port])
    );

    // Load the head register when it is empty or its flit leaves
    assign head_free = ~head_valid_q | head_fire[port];
    assign head_load = head_free & skid_valid[port];
    assign skid_ready[port] = head_free;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
      end else if (flush) begin
        head_valid_q <= 1'b0;
      end else if (head_free) begin
        head_valid_q <= skid_valid[port];
      end
    end

    always_ff @(posedge clk) begin
      if (head_load) begin
        head_flit_q <= skid_flit[port];
      end
    end

    // Match the incoming and the held flit against both slots. The held flit is matched again
    // every cycle so that identifiers written into a slot reach its match bits.
    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_match
        assign match_next[slot][pe] = tag_match(
            skid_flit[port].tag, slot_common[slot], slot_ids[slot][pe], IsWeight, PortBit
        );
        assign match_held[slot][pe] = tag_match(
            head_flit_q.tag, slot_common[slot], slot_ids[slot][pe], IsWeight, PortBit
        );
      end
    end

    always_ff @(posedge clk) begin
      if (head_load || head_valid_q) begin
        match_q <= head_load ? match_next : match_held;
      end
    end

    assign head_valid[port] = head_valid_q;
    assign head_flit[port] = head_flit_q;

    // Follow the layers in publish order; the two newest layers sit in the slots
    assign layer_distance = publish_count - layer_q;
    assign layer_published = (publish_count != layer_q);
    assign layer_slot = layer_q[0];
    assign common = slot_common[layer_slot];

    // Work out the delivery for the layer of either slot, and pick the port's own slot last,
    // because the layer count arrives late and every PE's scratchpad write waits on the take
    for (genvar slot = 0; slot < 2; slot++) begin : g_candidate
      localparam logic SlotBit = 1'(slot);
      logic [PES_PER_CLUSTER-1:0] listener;
      logic [PES_PER_CLUSTER-1:0] on_slot;
      logic [PES_PER_CLUSTER-1:0] next_layer_on_pe;
      logic [PES_PER_CLUSTER-1:0] reach;
      logic [PES_PER_CLUSTER-1:0] pe_ready;
      logic [PES_PER_CLUSTER-1:0] match;

      // Find the PEs of the slot's layer that listen on this port
      for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_listener
        assign listener[pe] = slot_ids[slot][pe].enabled
            & (IsWeight | (slot_ids[slot][pe].act_port == PortBit));
      end

      // Hold the flit while a PE that still owes this layer has not switched to it. A PE is on
      // the port's layer only on its own slot, because a slot is republished only after every PE
      // has finished its layer there.
      for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_pe
        assign on_slot[pe] = pe_active[pe] & (pe_slot[pe] == SlotBit);
        if (port == PortWeight) begin : g_weight
          // Reach a PE that still runs the layer before the port's layer and can preload it. The
          // pending bit tells the PE's next layer from the one it has already finished.
          assign next_layer_on_pe[pe] = pe_active[pe] & (pe_slot[pe] != SlotBit)
              & slot_pending[slot][pe] & pe_preload_open[pe];
          assign pe_ready[pe] = on_slot[pe]
              ? pe_weight_room[pe] & (pe_weight_parity[pe] == head_flit_q.tag.pass_parity)
              : pe_preload_room[pe] & ~head_flit_q.tag.pass_parity;
        end else begin : g_act
          assign next_layer_on_pe[pe] = 1'b0;
          assign pe_ready[pe] = pe_act_room[pe]
              & (pe_act_parity[pe] == head_flit_q.tag.pass_parity);
        end
        assign reach[pe] = on_slot[pe] | next_layer_on_pe[pe];
        assign match[pe] = reach[pe] & match_q[slot][pe];
      end

      // Let a weight flit pass the PEs it does not match, so that a PE the next layer leaves out
      // never holds the preload of the others
      if (port == PortWeight) begin : g_weight_block
        assign slot_blocked[slot] = ((slot_pending[slot][PES_PER_CLUSTER-1:0] & ~reach
            & match_q[slot]) != '0);
      end else begin : g_act_block
        assign slot_blocked[slot] = ((slot_pending[slot][PES_PER_CLUSTER-1:0] & ~on_slot) != '0);
      end

      assign slot_listened[slot] = (listener != '0);
      assign slot_fire[slot] = head_valid_q & slot_listened[slot] & ~slot_blocked[slot]
          & ((match & ~pe_ready) == '0);
      assign slot_match[slot] = match;
      assign slot_on[slot] = on_slot;
      assign slot_next_on_pe[slot] = next_layer_on_pe;
    end

    // Skip a published layer that has no listener on this port, because the routes send it no
    // flits. A flit that arrives ahead of its layer's publication waits at the head.
    assign layer_skip = layer_published & ~slot_listened[layer_slot];

    // Close the layer at its last flit or when it is skipped
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        layer_q <= '0;
      end else if (flush) begin
        layer_q <= '0;
      end else if (layer_skip || (head_fire[port] && head_flit_q.tag.last)) begin
        layer_q <= layer_q + 1'b1;
      end
    end

    // Keep the older slot while this port has not passed its layer, so trailing flits that match
    // no PE still find their layer after every PE has finished it
    assign port_hold[port] = (layer_distance == LAYER_SEQ_W'(2));
    assign port_layer_parity[port] = common.layer_parity;
    assign port_distance[port] = layer_distance;

    assign next_on_pe = slot_next_on_pe[layer_slot];
    assign port_match[port] = slot_match[layer_slot];
    assign port_on_slot[port] = slot_on[layer_slot];
    assign head_fire[port] = layer_published & slot_fire[layer_slot];
  end

  // Each PE sees the head of the activation port it listens to in its own layer
  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_deliver
    logic port;
    assign port = slot_ids[pe_slot[pe]][pe].act_port;
    assign pe_act_flit[pe] = head_flit[{1'b0, port}];
    assign pe_act_take[pe] = head_fire[{1'b0, port}] & port_match[{1'b0, port}][pe];
    assign pe_weight_take[pe] = head_fire[PortWeight] & port_match[PortWeight][pe]
        & port_on_slot[PortWeight][pe];
    assign pe_weight_preload_take[pe] = head_fire[PortWeight] & port_match[PortWeight][pe]
        & ~port_on_slot[PortWeight][pe];
  end

  assign pe_weight_flit = head_flit[PortWeight];
  assign layer_hold = (port_hold != '0);

endmodule
