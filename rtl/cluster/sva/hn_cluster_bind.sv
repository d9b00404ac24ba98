// Checker binds for the cluster

bind hn_pe hn_pe_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_take           (cfg_take),
    .layer_active       (layer_active),
    .act_take           (act_take),
    .act_ready          (act_ready),
    .weight_take        (weight_take),
    .weight_ready       (weight_ready),
    .psum_in_valid      (psum_in_valid),
    .psum_in_ready      (psum_in_ready),
    .psum_in            (psum_in),
    .psum_out_valid     (psum_out_valid),
    .psum_out_ready     (psum_out_ready),
    .psum_out           (psum_out),
    .psum_out_chain_end (psum_out_chain_end),
    .mac_lanes          (mac_lanes),
    .drain_count_q      (drain_count_q),
    .accum_done_q       (accum_done_q),
    .drain_fire         (drain_fire),
    .drain_expect_parity(drain_head.parity),
    .drain_expect_end   (drain_head.last & drain_last_pair),
    .drain_expect_lanes ({~(drain_last_pair & drain_head.odd), 1'b1}),
    .psum_write         (psum_write),
    .psum_clear         (psum_clear)
);

bind hn_cluster_switch hn_cluster_switch_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_common    (slot_common),
    .slot_ids       (slot_ids),
    .pe_active      (pe_active),
    .pe_slot        (pe_slot),
    .pe_act_ready   (pe_act_ready),
    .pe_weight_ready(pe_weight_ready),
    .pe_act_flit    (pe_act_flit),
    .pe_act_take    (pe_act_take),
    .pe_weight_flit (pe_weight_flit),
    .pe_weight_take (pe_weight_take),
    .head_valid     (head_valid),
    .head_fire      (head_fire),
    .head_flit      (head_flit)
);

bind hn_cluster_out hn_cluster_out_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .take           (take),
    .pair_last      (pair_last),
    .pixel_last     (pixel_last),
    .pass_last      (pass_last),
    .selected       (selected),
    .stage_valid_q  (stage_valid_q),
    .stage_pair     (stage_q.pair),
    .chain_in_valid (chain_in_valid),
    .chain_in_ready (chain_in_ready),
    .chain_in       (chain_in),
    .reload_valid   (reload_valid),
    .reload_ready   (reload_ready),
    .reload         (reload),
    .post_valid     (post_valid),
    .post_ready     (post_ready),
    .post           (post),
    .chain_out_valid(chain_out_valid),
    .chain_out_ready(chain_out_ready),
    .chain_out      (chain_out)
);

bind hn_cluster hn_cluster_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_valid            (cfg_valid),
    .cfg_ready            (cfg_ready),
    .cfg                  (cfg),
    .pe_psum_in_valid     (pe_psum_in_valid),
    .pe_psum_in_ready     (pe_psum_in_ready),
    .pe_psum_out_valid    (pe_psum_out_valid),
    .pe_psum_out_ready    (pe_psum_out_ready),
    .pe_psum_out_chain_end(pe_psum_out_chain_end),
    .out_pe_valid         (out_pe_valid),
    .out_pe_ready         (out_pe_ready),
    .mac_lanes            (mac_lanes)
);
