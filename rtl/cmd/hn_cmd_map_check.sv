// Output channel block and output group rules

module hn_cmd_map_check
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                             start,
    // Each check reads only some fields of the sections
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_layer_t                        layer,
    input hn_mapping_t                      mapping,
    input hn_placement_t [MAX_CLUSTERS-1:0] placements,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done,
    output logic fail_channel_block,
    output logic fail_output_group
);

  localparam int Clusters = MESH_DIM * MESH_DIM;
  localparam int ClusterW = $clog2(Clusters + 1);
  localparam int Pes = PES_PER_CLUSTER;
  localparam int ValueW = 16;
  localparam int GroupChannels = CHANNELS_PER_WORD;
  localparam int BlockChannels = 2 * CHANNELS_PER_WORD;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_WALK,
    CHECK_DRAIN
  } check_state_e;

  check_state_e state_q;
  logic [ClusterW-1:0] cluster_q;
  logic [2:0] drain_q;

  // Walk the clusters one a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= CHECK_IDLE;
      cluster_q <= '0;
      drain_q   <= '0;
    end else if (clear) begin
      state_q   <= CHECK_IDLE;
      cluster_q <= '0;
      drain_q   <= '0;
    end else begin
      case (state_q)
        CHECK_IDLE: begin
          if (start) begin
            state_q   <= CHECK_WALK;
            cluster_q <= '0;
          end
        end
        CHECK_WALK: begin
          if (cluster_q == ClusterW'(Clusters - 1)) begin
            state_q <= CHECK_DRAIN;
            drain_q <= '0;
          end else begin
            cluster_q <= cluster_q + 1'b1;
          end
        end
        CHECK_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == 3'd3) begin
            state_q <= CHECK_IDLE;
          end
        end
        default: state_q <= CHECK_IDLE;
      endcase
    end
  end

  // Channels each chain-end PE produces per pixel
  logic depthwise;
  logic [7:0] produced;
  logic [3:0] groups;

  assign depthwise = (layer.kind == LAYER_DEPTHWISE);
  assign groups = 4'd1 << mapping.group_log2[1:0];
  assign produced = depthwise ? 8'(mapping.channels_per_flit[3:0] * groups) : mapping.filters;

  // Stage 0: pick the cluster
  logic walk_q;
  logic [7:0] lrow_q;
  logic [7:0] lcol_q;
  logic cluster_used_q;
  logic [$clog2(MAX_CLUSTERS)-1:0] cluster_index;

  localparam int DimW = (MESH_DIM > 1) ? $clog2(MESH_DIM) : 1;

  assign cluster_index = $clog2(
      MAX_CLUSTERS
  )'((32'(cluster_q >> DimW) << $clog2(
      MAX_MESH_DIM
  )) | 32'(cluster_q & ClusterW'(MESH_DIM - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
    end else begin
      walk_q <= (state_q == CHECK_WALK) & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CHECK_WALK) begin
      lrow_q <= placements[cluster_index].lrow;
      lcol_q <= placements[cluster_index].lcol;
      cluster_used_q <= mapping.cluster_enable[cluster_index] &&
          (placements[cluster_index].dest == PSUM_DEST_POST);
    end
  end

  // Stage 1: identifiers of every chain-end PE
  logic evaluate_q;
  logic [Pes-1:0] active_q;
  logic [Pes-1:0][ValueW-1:0] channel_q;
  logic [Pes-1:0][ValueW-1:0] row_q;
  logic [Pes-1:0][ValueW-1:0] col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evaluate_q <= 1'b0;
    end else begin
      evaluate_q <= walk_q & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_q) begin
      for (int pe = 0; pe < Pes; pe++) begin
        logic [7:0] logical_row;
        logic [7:0] logical_col;
        logical_row = lrow_q + 8'(pe / PE_DIM);
        logical_col = lcol_q + 8'(pe % PE_DIM);
        active_q[pe] <= cluster_used_q && mapping.pe_row_enable[pe/PE_DIM] &&
            mapping.pe_col_enable[pe%PE_DIM] && mapping.chain_end_rows[pe/PE_DIM];
        channel_q[pe] <= formula_eval(mapping.out_ch, logical_row, logical_col);
        row_q[pe] <= formula_eval(mapping.out_row, logical_row, logical_col);
        col_q[pe] <= formula_eval(mapping.out_col, logical_row, logical_col);
      end
    end
  end

  // Stage 2: channel span of the cluster and word coverage per PE
  logic judge_q;
  logic block_bad_q;
  logic group_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_q <= 1'b0;
    end else begin
      judge_q <= evaluate_q & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (evaluate_q) begin
      logic [ValueW:0] lowest;
      logic [ValueW:0] highest;
      logic any_active;
      logic group_bad;
      logic small_width;
      lowest = '1;
      highest = '0;
      any_active = 1'b0;
      group_bad = 1'b0;
      small_width = (produced == 8'd1) || (produced == 8'd2) || (produced == 8'd4);
      for (int pe = 0; pe < Pes; pe++) begin
        if (active_q[pe]) begin
          logic [ValueW:0] last_channel;
          logic [GroupChannels-1:0] covered;
          logic [GroupChannels-1:0] beyond;
          any_active   = 1'b1;
          last_channel = (ValueW + 1)'(channel_q[pe]) + (ValueW + 1)'(produced) - 1'b1;
          if ((ValueW + 1)'(channel_q[pe]) < lowest) begin
            lowest = (ValueW + 1)'(channel_q[pe]);
          end
          if (last_channel > highest) begin
            highest = last_channel;
          end

          // Whole words from one PE, or several PEs filling one word of a pixel
          if ((produced == 8'd8) || (produced == 8'd16)) begin
            if (channel_q[pe][2:0] != '0) begin
              group_bad = 1'b1;
            end
          end else if (small_width) begin
            if ((channel_q[pe][2:0] & 3'(produced - 1'b1)) != '0) begin
              group_bad = 1'b1;
            end
            covered = '0;
            for (int other = 0; other < Pes; other++) begin
              if (active_q[other] && (row_q[other] == row_q[pe]) &&
                  (col_q[other] == col_q[pe]) &&
                  (channel_q[other][ValueW-1:3] == channel_q[pe][ValueW-1:3])) begin
                covered |= GroupChannels'((16'(1) << produced) - 1'b1) << channel_q[other][2:0];
              end
            end
            for (int lane = 0; lane < GroupChannels; lane++) begin
              beyond[lane] = (32'({channel_q[pe][ValueW-1:3], 3'(lane)}) >= 32'(layer.out_channels));
            end
            if ((covered | beyond) != '1) begin
              group_bad = 1'b1;
            end
          end else begin
            group_bad = 1'b1;
          end
        end
      end
      block_bad_q <= any_active && ((lowest >> 4) != (highest >> 4));
      group_bad_q <= group_bad;
    end
  end

  // Stage 3: gather the verdicts of every cluster
  logic multi_pass;

  assign multi_pass = (mapping.passes > 16'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_channel_block <= 1'b0;
      fail_output_group  <= 1'b0;
    end else if (start) begin
      fail_channel_block <= multi_pass && (mapping.out_ch_pass_step[$clog2(
          BlockChannels
      )-1:0] != '0);
      fail_output_group <= multi_pass && (mapping.out_ch_pass_step[$clog2(
          GroupChannels
      )-1:0] != '0);
    end else if (judge_q) begin
      fail_channel_block <= fail_channel_block | block_bad_q;
      fail_output_group  <= fail_output_group | group_bad_q;
    end
  end

  assign done = (state_q == CHECK_DRAIN) && (drain_q == 3'd3);

endmodule
