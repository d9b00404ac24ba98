// Early wake of a descriptor's clusters and banks

module hn_cmd_wake
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Parsed beats of a compute descriptor, and its verdict
    input logic                   compute,
    input logic                   beat_valid,
    input logic [DESC_BEAT_W-1:0] beat_index,
    input logic                   verdict,

    // Captured sections
    // Only the regions and the cluster mask are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_layer_t   layer,
    input hn_mapping_t mapping,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [MESH_DIM*MESH_DIM-1:0] cluster_hold,
    output logic [         GB_BANKS-1:0] bank_hold
);

  localparam int MappingLastBeat = DESC_OFF_PLACEMENT / AXI_BEAT_BYTES - 1;

  // Arm once the layer and mapping sections are captured, and let go two cycles after the
  // verdict, when a legal descriptor's own holds have taken over
  logic armed_q;
  logic [1:0] release_q;
  logic arm;

  assign arm = beat_valid && compute && (beat_index == DESC_BEAT_W'(MappingLastBeat));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      release_q <= '0;
    end else if (clear) begin
      armed_q   <= 1'b0;
      release_q <= '0;
    end else begin
      release_q <= {release_q[0], verdict};
      if (arm) begin
        armed_q <= 1'b1;
      end else if (release_q[1]) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Hold the named clusters and the banks of the regions the layer reads and writes
  function automatic logic [GB_BANKS-1:0] region_banks(hn_region_t region);
    return (region.row_count == '0) ? '0 : sb_region_of(region).banks;
  endfunction

  logic [GB_BANKS-1:0] banks;

  always_comb begin
    banks = region_banks(layer.input_region) | region_banks(layer.output_region) |
        region_banks(layer.param_region);
    if (layer.residual_enable[0]) begin
      banks |= region_banks(layer.residual_region);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_hold <= '0;
      bank_hold <= '0;
    end else if (clear || !armed_q) begin
      cluster_hold <= '0;
      bank_hold <= '0;
    end else begin
      for (int row = 0; row < MESH_DIM; row++) begin
        for (int col = 0; col < MESH_DIM; col++) begin
          cluster_hold[row*MESH_DIM+col] <= mapping.cluster_enable[row*MAX_MESH_DIM+col];
        end
      end
      bank_hold <= banks;
    end
  end

endmodule
