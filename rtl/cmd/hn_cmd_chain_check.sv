// Chain output coordinate rule

module hn_cmd_chain_check
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                             start,
    // Only the output formulas, the enables and the placements are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_mapping_t                      mapping,
    input hn_placement_t [MAX_CLUSTERS-1:0] placements,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done,
    output logic fail_chain
);

  localparam int Links = (MESH_DIM > 1) ? (MESH_DIM - 1) * MESH_DIM : 1;
  localparam int LinkW = $clog2(Links + 1);
  localparam int DimW = (MESH_DIM > 1) ? $clog2(MESH_DIM) : 1;
  localparam int ClusterIndexW = $clog2(MAX_CLUSTERS);
  localparam int Pes = PES_PER_CLUSTER;
  localparam int Sides = 2;
  localparam int Stages = 5;
  localparam int StageTerms = 0;
  localparam int StageProducts = 1;
  localparam int StageIds = 2;
  localparam int StageCompare = 3;
  localparam int StageGather = 4;

  // Walk every cluster that has a cluster below it
  logic walking;
  logic [LinkW-1:0] link_q;
  logic walk_last;

  hn_cmd_cluster_walk #(
      .COUNT  (Links),
      .INDEX_W(LinkW)
  ) u_walk (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start),
      .advance(1'b1),
      .walking(walking),
      .index  (link_q),
      .last   (walk_last)
  );

  // Pick the upper cluster of the link and the cluster below it
  logic [ClusterIndexW-1:0] upper_index;
  logic [ClusterIndexW-1:0] lower_index;
  logic [Sides-1:0][7:0] lrow_q;
  logic [Sides-1:0][7:0] lcol_q;
  logic linked_q;
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] last_q;

  assign upper_index = ClusterIndexW'((32'(link_q >> DimW) << $clog2(
      MAX_MESH_DIM
  )) | 32'(link_q & LinkW'(MESH_DIM - 1)));
  assign lower_index = upper_index + ClusterIndexW'(MAX_MESH_DIM);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      last_q  <= '0;
    end else if (clear) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], walking};
      last_q  <= {last_q[Stages-2:0], walking && walk_last};
    end
  end

  always_ff @(posedge clk) begin
    if (walking) begin
      lrow_q[0] <= placements[upper_index].lrow;
      lcol_q[0] <= placements[upper_index].lcol;
      lrow_q[1] <= placements[lower_index].lrow;
      lcol_q[1] <= placements[lower_index].lcol;
      linked_q <= mapping.cluster_enable[upper_index] &&
          (placements[upper_index].dest == PSUM_DEST_CHAIN);
    end
  end

  // Evaluate the output formulas of every chain-end PE on both sides, checked only for a link
  logic [Sides-1:0][Pes-1:0] active;
  logic [Sides-1:0][Pes-1:0][15:0] channel;
  logic [Sides-1:0][Pes-1:0][15:0] row;
  logic [Sides-1:0][Pes-1:0][15:0] col;

  for (genvar side = 0; side < Sides; side++) begin : g_side
    hn_cmd_end_ids u_end_ids (
        .clk            (clk),
        .terms_enable   (valid_q[StageTerms]),
        .products_enable(valid_q[StageProducts]),
        .ids_enable     (valid_q[StageIds]),
        .lrow           (lrow_q[side]),
        .lcol           (lcol_q[side]),
        .used           (linked_q),
        .mapping        (mapping),
        .active         (active[side]),
        .channel        (channel[side]),
        .row            (row[side]),
        .col            (col[side])
    );
  end

  // Compare the two sides
  logic link_bad_q;

  always_ff @(posedge clk) begin
    if (valid_q[StageCompare]) begin
      logic bad;
      bad = 1'b0;
      for (int pe = 0; pe < Pes; pe++) begin
        bad |= active[0][pe] && ((channel[0][pe] != channel[1][pe]) ||
                                 (row[0][pe] != row[1][pe]) || (col[0][pe] != col[1][pe]));
      end
      link_bad_q <= bad;
    end
  end

  logic unused_signals;
  assign unused_signals = ^active[1];

  // Gather the links
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_chain <= 1'b0;
      done <= 1'b0;
    end else if (clear || start) begin
      fail_chain <= 1'b0;
      done <= 1'b0;
    end else begin
      if (valid_q[StageGather]) begin
        fail_chain <= fail_chain || link_bad_q;
      end
      done <= valid_q[StageGather] && last_q[StageGather];
    end
  end

endmodule
