// Power manager checker binds

bind hn_power hn_power_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cmd_power_cluster_hold (cmd_power_cluster_hold),
    .cluster_power_busy     (cluster_power_busy),
    .port_power_waiting     (port_power_waiting),
    .cmd_power_cluster_offer(cmd_power_cluster_offer),
    .cmd_power_cluster_used (cmd_power_cluster_used),
    .cmd_power_wake         (cmd_power_wake),
    .cmd_flush              (cmd_flush),
    .power_cluster_clk_on   (power_cluster_clk_on),
    .cmd_power_bank_hold    (cmd_power_bank_hold),
    .gbuf_power_bank_demand (gbuf_power_bank_demand),
    .power_gbuf_sleep_req   (power_gbuf_sleep_req)
);
