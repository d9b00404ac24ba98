// Cluster switch checker

// A checker reads only the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hn_cluster_switch_checker
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        flush,
    input hn_layer_common_t [                1:0]                      slot_common,
    input hn_pe_ids_t       [                1:0][PES_PER_CLUSTER-1:0] slot_ids,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_active,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_slot,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_act_room,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_act_parity,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_weight_room,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_weight_parity,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_preload_room,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_weight_preload_take,
    input logic             [                1:0][      CONSUMERS-1:0] slot_pending,
    input hn_flit_t         [PES_PER_CLUSTER-1:0]                      pe_act_flit,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_act_take,
    input hn_flit_t                                                    pe_weight_flit,
    input logic             [PES_PER_CLUSTER-1:0]                      pe_weight_take,
    input logic             [                2:0]                      head_valid,
    input logic             [                2:0]                      head_fire,
    input hn_flit_t         [                2:0]                      head_flit,
    input logic             [                2:0]                      port_layer_parity,
    input logic             [                2:0][    LAYER_SEQ_W-1:0] port_distance,
    input logic             [                2:0]                      layer_slot,
    input logic             [PES_PER_CLUSTER-1:0]                      weight_next_on_pe
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Recompute the match of every PE against its own layer identifiers
  function automatic logic key_hit(logic all, logic [TAG_ID_W-1:0] field, logic [TAG_ID_W-1:0] mask,
                                   hn_match_key_t key);
    return all || (key.ok && ((field & mask) == key.key));
  endfunction

  // A flush may drop a held item. The record is cleared by the asynchronous reset, because the gated
  // cluster clock can stop across a reset and a sampled reset would then never disable the check.
  for (genvar port = 0; port < 3; port++) begin : g_port
    logic wait_q;
    hn_flit_t wait_flit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 1'b0;
      end else begin
        wait_q <= head_valid[port] && !head_fire[port] && !flush;
      end
    end

    always_ff @(posedge clk) begin
      if (head_valid[port]) begin
        wait_flit_q <= head_flit[port];
      end
    end

    // Check a waiting flit holds still
    a_head_hold :
    assert property (wait_q |-> head_valid[port] && head_flit[port] == wait_flit_q)
    else $error("hn_cluster_switch: port %0d flit changed while waiting", port);

    a_fire_valid :
    assert property (head_fire[port] |-> head_valid[port])
    else $error("hn_cluster_switch: port %0d fired with no flit", port);

    // Check a port never lags more than the two slots and hands a flit only to its own layer
    a_layer_window :
    assert property (port_distance[port] <= LAYER_SEQ_W'(2))
    else $error("hn_cluster_switch: port %0d is %0d layers behind", port, port_distance[port]);

    a_fire_layer :
    assert property (head_fire[port] |-> head_flit[port].tag.layer_parity == port_layer_parity[port])
    else $error("hn_cluster_switch: port %0d gave a flit to a layer of the other parity", port);
  end

  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_pe
    hn_pe_ids_t ids;
    hn_layer_common_t common;
    logic act_port;
    logic act_hit;
    logic weight_hit;

    assign ids = slot_ids[pe_slot[pe]][pe];
    assign common = slot_common[pe_slot[pe]];
    assign act_port = ids.act_port;
    // Match a PE only while it runs its port's layer. Two layers of one parity can be in the
    // cluster when a middle layer leaves it out, and the port then still delivers the older one.
    assign act_hit = pe_active[pe] && (pe_slot[pe] == layer_slot[{1'b0, act_port}]) && ids.enabled
        && (pe_act_flit[pe].tag.layer_parity == common.layer_parity)
        && key_hit(
        pe_act_flit[pe].tag.row_all, pe_act_flit[pe].tag.row, common.act_row_mask, ids.act_row
    ) && key_hit(
        pe_act_flit[pe].tag.col_all, pe_act_flit[pe].tag.col, common.act_col_mask, ids.act_col
    );
    assign weight_hit = pe_active[pe] && (pe_slot[pe] == layer_slot[2]) && ids.enabled
        && (pe_weight_flit.tag.layer_parity == common.layer_parity)
        && key_hit(
        pe_weight_flit.tag.row_all, pe_weight_flit.tag.row, common.w_row_mask, ids.w_row
    ) && key_hit(
        pe_weight_flit.tag.col_all, pe_weight_flit.tag.col, common.w_col_mask, ids.w_col
    );

    // Check a PE takes only a matching flit, only when ready, and only as the flit leaves its port
    a_act_take_match :
    assert property (pe_act_take[pe] |-> act_hit && pe_act_room[pe]
                     && (pe_act_parity[pe] == pe_act_flit[pe].tag.pass_parity) && head_fire[{1'b0, act_port}])
    else $error("hn_cluster_switch: PE %0d took an activation it does not match", pe);

    a_weight_take_match :
    assert property (pe_weight_take[pe] |-> weight_hit && pe_weight_room[pe]
                     && (pe_weight_parity[pe] == pe_weight_flit.tag.pass_parity) && head_fire[2])
    else $error("hn_cluster_switch: PE %0d took a weight it does not match", pe);

    // Check a preload goes only to a PE running the layer before the weight port's layer. A PE
    // owes the slot it runs on, so that slot cannot be republished under it.
    logic [1:0] pe_slot_pending;
    logic preload_hit;

    assign pe_slot_pending = {slot_pending[1][pe], slot_pending[0][pe]};
    assign preload_hit = pe_active[pe] && (pe_slot[pe] != layer_slot[2])
        && pe_slot_pending[layer_slot[2]] && slot_ids[layer_slot[2]][pe].enabled
        && (pe_weight_flit.tag.layer_parity == slot_common[layer_slot[2]].layer_parity)
        && key_hit(
        pe_weight_flit.tag.row_all,
        pe_weight_flit.tag.row,
        slot_common[layer_slot[2]].w_row_mask,
        slot_ids[layer_slot[2]][pe].w_row
    ) && key_hit(
        pe_weight_flit.tag.col_all,
        pe_weight_flit.tag.col,
        slot_common[layer_slot[2]].w_col_mask,
        slot_ids[layer_slot[2]][pe].w_col
    );

    a_pe_owes_slot :
    assert property (pe_active[pe] |-> pe_slot_pending[pe_slot[pe]])
    else $error("hn_cluster_switch: PE %0d runs on a slot it does not owe", pe);

    a_preload_take_match :
    assert property (pe_weight_preload_take[pe] |-> preload_hit && pe_preload_room[pe]
                     && !pe_weight_flit.tag.pass_parity && head_fire[2])
    else $error("hn_cluster_switch: PE %0d preloaded a weight it does not match", pe);

    a_preload_not_both :
    assert property (!(pe_weight_preload_take[pe] && pe_weight_take[pe]))
    else $error("hn_cluster_switch: PE %0d took one weight twice", pe);

    a_preload_lockstep :
    assert property (head_fire[2] && preload_hit && weight_next_on_pe[pe] |-> pe_weight_preload_take[pe])
    else $error("hn_cluster_switch: PE %0d missed a multicast preload weight", pe);

    // Check lockstep: a leaving flit is taken by every matching PE of its port
    a_act_lockstep :
    assert property (head_fire[{1'b0, act_port}] && act_hit |-> pe_act_take[pe])
    else $error("hn_cluster_switch: PE %0d missed a multicast activation", pe);

    a_weight_lockstep :
    assert property (head_fire[2] && weight_hit |-> pe_weight_take[pe])
    else $error("hn_cluster_switch: PE %0d missed a multicast weight", pe);
  end

  c_multicast :
  cover property (head_fire[0] && $countones(pe_act_take) > 1);

  c_port_wait :
  cover property (head_valid[2] && !head_fire[2]);

  c_preload :
  cover property (head_fire[2] && pe_weight_preload_take != '0);

  c_preload_mixed :
  cover property (head_fire[2] && pe_weight_preload_take != '0 && pe_weight_take != '0);

  c_early_weight :
  cover property (head_valid[2] && port_distance[2] == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
