// Post-processing

module hn_post
  import hn_pkg::*;
  import hn_post_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 cmd_post_cfg_valid,
    output logic                                                 post_cmd_cfg_ready,
    input  hn_post_cfg_t                                         cmd_post_cfg,
    input  logic             [MESH_DIM*MESH_DIM-1:0]             cluster_post_valid,
    output logic             [MESH_DIM*MESH_DIM-1:0]             post_cluster_ready,
    input  hn_psum_pair_t    [MESH_DIM*MESH_DIM-1:0]             cluster_post_psum,
    output logic             [         MESH_DIM-1:0]             post_gbuf_write_valid,
    input  logic             [         MESH_DIM-1:0]             gbuf_post_write_ready,
    output hn_gb_req_t       [         MESH_DIM-1:0]             post_gbuf_write_req,
    output logic             [         MESH_DIM-1:0]             post_gbuf_read_valid,
    input  logic             [         MESH_DIM-1:0]             gbuf_post_read_ready,
    output hn_gb_req_t       [         MESH_DIM-1:0]             post_gbuf_read_req,
    input  logic             [         MESH_DIM-1:0]             gbuf_post_rsp_valid,
    input  logic             [         MESH_DIM-1:0][WORD_W-1:0] gbuf_post_rsp_data,
    input  logic             [         MESH_DIM-1:0]             gbuf_post_rsp_error,
    input  hn_gb_location_t  [         MESH_DIM-1:0]             gbuf_post_rsp_location,
    output logic                                                 post_cmd_done,
    output logic                                                 post_cmd_ecc_valid,
    output hn_gb_ecc_fault_t                                     post_cmd_ecc,
    input  logic                                                 cmd_flush,
    input  logic                                                 cmd_flush_next
);

  localparam int NC = MESH_DIM * MESH_DIM;

  // Layer slots, one per parity
  logic [1:0] slot_valid_q;
  hn_post_layer_t [1:0] slot_layer_q;
  logic [1:0][NC-1:0] slot_clusters_q;
  logic oldest_q;
  logic [1:0] release_q;
  logic done_q;
  logic active_q;

  // Psum inputs behind the reset gate
  logic [NC-1:0] group_cluster_valid;
  logic [NC-1:0] group_cluster_ready;

  // Trim the configuration to what the lanes and packer use
  hn_post_layer_t cfg_layer;
  logic [NC-1:0] cfg_clusters;
  logic cfg_take;
  logic [GB_INDEX_W-1:0] cfg_cgroups;
  logic cfg_pooled;

  assign cfg_cgroups = GB_INDEX_W'((cmd_post_cfg.layer.out_channels + 16'd7) >> 3);
  assign cfg_pooled  = (cmd_post_cfg.layer.pool_mode != POOL_NONE);

  always_comb begin
    cfg_layer.out_channels = cmd_post_cfg.layer.out_channels;
    cfg_layer.out_width = GB_INDEX_W'(cmd_post_cfg.layer.out_width);
    cfg_layer.out_w_eff = cfg_pooled ? GB_INDEX_W'(cmd_post_cfg.layer.out_width >> 1)
        : GB_INDEX_W'(cmd_post_cfg.layer.out_width);
    cfg_layer.pooled_rows = cmd_post_cfg.layer.out_height >> 1;
    cfg_layer.pooled = cfg_pooled;
    cfg_layer.average = (cmd_post_cfg.layer.pool_mode == POOL_AVG);
    cfg_layer.cgroups = cfg_cgroups;
    cfg_layer.act_mode = cmd_post_cfg.layer.act_mode;
    cfg_layer.act_max = cmd_post_cfg.layer.act_max;
    cfg_layer.residual_enable = (cmd_post_cfg.layer.residual_enable != '0);
    cfg_layer.output_region = cmd_post_cfg.layer.output_region;
    cfg_layer.residual_region = cmd_post_cfg.layer.residual_region;
    cfg_layer.param_region = cmd_post_cfg.layer.param_region;
  end

  // The command processor packs the cluster mask densely, row * MESH_DIM + col
  assign cfg_clusters = cmd_post_cfg.cluster_to_post[NC-1:0];

  // Keep the configuration port and the psum inputs closed through reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Gate each psum valid with its ready, so no group takes a pair its cluster saw refused
  assign group_cluster_valid = cluster_post_valid & {NC{active_q}};
  assign post_cluster_ready = group_cluster_ready & {NC{active_q}};

  assign post_cmd_cfg_ready = active_q & ~(slot_valid_q[0] & slot_valid_q[1]) & ~cmd_flush;
  assign cfg_take = cmd_post_cfg_valid & post_cmd_cfg_ready;

  // Step the write slot of every group together
  logic [GB_BANK_W-1:0] slot_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else begin
      slot_count_q <= slot_count_q + 1'b1;
    end
  end

  // Load a copy of the flush per group a cycle ahead from the early flush, so that the masks of
  // the buffer request valids start at registers of this unit
  logic [MESH_DIM-1:0] request_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_flush_q <= '0;
    end else begin
      request_flush_q <= {MESH_DIM{cmd_flush_next}};
    end
  end

  // Groups
  logic [MESH_DIM-1:0][1:0][MESH_DIM-1:0] group_done;
  logic [1:0][NC-1:0] cluster_done;
  logic [MESH_DIM-1:0] group_ecc_valid;
  hn_gb_ecc_fault_t [MESH_DIM-1:0] group_ecc_fault;

  for (genvar group = 0; group < MESH_DIM; group++) begin : gen_group
    hn_post_group #(
        .MESH_DIM(MESH_DIM),
        .GROUP   (group)
    ) u_group (
        .clk(clk),
        .rst_n(rst_n),
        .flush(cmd_flush),
        .request_flush(request_flush_q[group]),
        .layer(slot_layer_q),
        .layer_valid(slot_valid_q),
        .layer_member({
          slot_clusters_q[1][group*MESH_DIM+:MESH_DIM], slot_clusters_q[0][group*MESH_DIM+:MESH_DIM]
        }),
        .layer_release(release_q),
        .slot_count(slot_count_q),
        .cluster_valid(group_cluster_valid[group*MESH_DIM+:MESH_DIM]),
        .cluster_ready(group_cluster_ready[group*MESH_DIM+:MESH_DIM]),
        .cluster_psum(cluster_post_psum[group*MESH_DIM+:MESH_DIM]),
        .write_valid(post_gbuf_write_valid[group]),
        .write_ready(gbuf_post_write_ready[group]),
        .write_req(post_gbuf_write_req[group]),
        .read_valid(post_gbuf_read_valid[group]),
        .read_ready(gbuf_post_read_ready[group]),
        .read_req(post_gbuf_read_req[group]),
        .rsp_valid(gbuf_post_rsp_valid[group]),
        .rsp_data(gbuf_post_rsp_data[group]),
        .rsp_error(gbuf_post_rsp_error[group]),
        .rsp_location(gbuf_post_rsp_location[group]),
        .ecc_valid(group_ecc_valid[group]),
        .ecc_fault(group_ecc_fault[group]),
        .layer_done(group_done[group])
    );

    assign cluster_done[0][group*MESH_DIM+:MESH_DIM] = group_done[group][0];
    assign cluster_done[1][group*MESH_DIM+:MESH_DIM] = group_done[group][1];
  end

  // Retire the oldest layer once every cluster sending to it has drained
  logic oldest_done;

  assign oldest_done = slot_valid_q[oldest_q] & ~release_q[oldest_q]
      & ((cluster_done[oldest_q] | ~slot_clusters_q[oldest_q]) == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_clusters_q <= '0;
      oldest_q <= 1'b0;
      release_q <= '0;
      done_q <= 1'b0;
    end else if (cmd_flush) begin
      slot_valid_q <= '0;
      slot_clusters_q <= '0;
      oldest_q <= 1'b0;
      release_q <= '0;
      done_q <= 1'b0;
    end else begin
      release_q <= '0;
      done_q <= oldest_done;
      if (oldest_done) begin
        slot_valid_q[oldest_q] <= 1'b0;
        release_q[oldest_q] <= 1'b1;
        oldest_q <= ~oldest_q;
      end
      if (cfg_take) begin
        slot_valid_q[cmd_post_cfg.layer_parity] <= 1'b1;
        slot_clusters_q[cmd_post_cfg.layer_parity] <= cfg_clusters;
        if (slot_valid_q == '0 || (oldest_done && !slot_valid_q[~oldest_q])) begin
          oldest_q <= cmd_post_cfg.layer_parity;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      slot_layer_q[cmd_post_cfg.layer_parity] <= cfg_layer;
    end
  end

  assign post_cmd_done = done_q;

  // Merge the flagged words of every group into one report a cycle
  hn_gbuf_ecc_report #(
      .SOURCES(MESH_DIM)
  ) u_ecc_report (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_valid(group_ecc_valid),
      .source_fault(group_ecc_fault),
      .report_valid(post_cmd_ecc_valid),
      .report      (post_cmd_ecc)
  );

endmodule
