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
    input logic fault_active,

    // Descriptor in decode, and whether it is the oldest in flight
    input logic                          oldest,
    input logic                          early_clusters,
    input logic       [  SB_REGIONS-1:0] early_regions,
    input logic       [MAX_CLUSTERS-1:0] cluster_enable,
    input hn_region_t [  SB_REGIONS-1:0] regions,

    output logic [MESH_DIM*MESH_DIM-1:0] cluster_hold,
    output logic [         GB_BANKS-1:0] bank_hold
);

  // Gather the banks of every parsed region the descriptor uses
  logic [GB_BANKS-1:0] banks;

  always_comb begin
    banks = '0;
    for (int region = 0; region < SB_REGIONS; region++) begin
      if (early_regions[region] && (regions[region].row_count != '0)) begin
        banks |= sb_region_of(regions[region]).banks;
      end
    end
  end

  // Wake only for the oldest descriptor, so no running layer's unused cluster is woken
  logic armed;

  assign armed = oldest && !fault_active && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_hold <= '0;
      bank_hold <= '0;
    end else begin
      for (int row = 0; row < MESH_DIM; row++) begin
        for (int col = 0; col < MESH_DIM; col++) begin
          cluster_hold[row*MESH_DIM+col] <= armed && early_clusters &&
              cluster_enable[row*MAX_MESH_DIM+col];
        end
      end
      bank_hold <= armed ? banks : '0;
    end
  end

endmodule
