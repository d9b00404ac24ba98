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
  localparam int Formulas = 3;
  localparam int Sides = 2;

  typedef enum logic {
    CHECK_IDLE,
    CHECK_WALK
  } check_state_e;

  // Walk every cluster that has a cluster below it
  check_state_e state_q;
  logic [LinkW-1:0] link_q;
  logic walk_last;

  assign walk_last = (link_q == LinkW'(Links - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CHECK_IDLE;
      link_q  <= '0;
    end else if (clear) begin
      state_q <= CHECK_IDLE;
      link_q  <= '0;
    end else begin
      case (state_q)
        CHECK_IDLE: begin
          if (start) begin
            state_q <= CHECK_WALK;
            link_q  <= '0;
          end
        end
        CHECK_WALK: begin
          if (walk_last) begin
            state_q <= CHECK_IDLE;
          end else begin
            link_q <= link_q + 1'b1;
          end
        end
        default: state_q <= CHECK_IDLE;
      endcase
    end
  end

  // Pick the upper cluster of the link and the cluster below it
  logic [ClusterIndexW-1:0] upper_index;
  logic [ClusterIndexW-1:0] lower_index;
  logic [Sides-1:0][7:0] lrow_q;
  logic [Sides-1:0][7:0] lcol_q;
  logic linked_q;
  logic [2:0] valid_q;
  logic [2:0] last_q;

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
      valid_q <= {valid_q[1:0], (state_q == CHECK_WALK)};
      last_q  <= {last_q[1:0], (state_q == CHECK_WALK) && walk_last};
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CHECK_WALK) begin
      lrow_q[0] <= placements[upper_index].lrow;
      lcol_q[0] <= placements[upper_index].lcol;
      lrow_q[1] <= placements[lower_index].lrow;
      lcol_q[1] <= placements[lower_index].lcol;
      linked_q <= mapping.cluster_enable[upper_index] &&
          (placements[upper_index].dest == PSUM_DEST_CHAIN);
    end
  end

  // Evaluate the output formulas of every chain-end PE on both sides
  hn_formula_t [Formulas-1:0] formulas;
  logic [Sides-1:0][Pes-1:0][Formulas-1:0][15:0] ids_q;
  logic [Pes-1:0] ends;
  logic linked_ids_q;

  assign formulas = {mapping.out_col, mapping.out_row, mapping.out_ch};

  always_comb begin
    for (int pe = 0; pe < Pes; pe++) begin
      ends[pe] = mapping.pe_row_enable[pe/PE_DIM] && mapping.pe_col_enable[pe%PE_DIM] &&
          mapping.chain_end_rows[pe/PE_DIM];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int side = 0; side < Sides; side++) begin
        for (int pe = 0; pe < Pes; pe++) begin
          for (int formula = 0; formula < Formulas; formula++) begin
            ids_q[side][pe][formula] <= formula_eval(
                formulas[formula], lrow_q[side] + 8'(pe / PE_DIM), lcol_q[side] + 8'(pe % PE_DIM));
          end
        end
      end
      linked_ids_q <= linked_q;
    end
  end

  // Compare the two sides
  logic link_bad_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      logic bad;
      bad = 1'b0;
      for (int pe = 0; pe < Pes; pe++) begin
        bad |= ends[pe] && (ids_q[0][pe] != ids_q[1][pe]);
      end
      link_bad_q <= linked_ids_q && bad;
    end
  end

  // Gather the links
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_chain <= 1'b0;
      done <= 1'b0;
    end else if (clear || start) begin
      fail_chain <= 1'b0;
      done <= 1'b0;
    end else begin
      if (valid_q[2]) begin
        fail_chain <= fail_chain || link_bad_q;
      end
      done <= valid_q[2] && last_q[2];
    end
  end

endmodule
