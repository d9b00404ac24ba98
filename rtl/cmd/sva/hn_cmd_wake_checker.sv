// Early wake checker

module hn_cmd_wake_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                clear,
    input logic                                armed_q,
    input logic                                verdict,
    input logic        [                  1:0] release_q,
    // Only the cluster mask is read
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_mapping_t                         mapping,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [MESH_DIM*MESH_DIM-1:0] cluster_hold,
    input logic        [         GB_BANKS-1:0] bank_hold
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Only clusters the descriptor names are held
  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_row
    for (genvar col = 0; col < MESH_DIM; col++) begin : gen_col
      a_named_only :
      assert property (cluster_hold[row*MESH_DIM+col] |-> $past(
          mapping.cluster_enable[row*MAX_MESH_DIM+col]
      ))
      else $error("hn_cmd_wake: cluster %0d held but not named", row * MESH_DIM + col);
    end
  end

  // Nothing is held after a clear
  a_clear_drops :
  assert property (clear |=> (cluster_hold == '0) && (bank_hold == '0))
  else $error("hn_cmd_wake: hold survives a clear");

  // The hold ends four cycles after the verdict
  a_verdict_drops :
  assert property (verdict |-> ##4 (cluster_hold == '0) && (bank_hold == '0))
  else $error("hn_cmd_wake: hold outlives the verdict");

  // A hold only follows an armed cycle
  a_hold_armed :
  assert property ((cluster_hold != '0) || (bank_hold != '0) |-> $past(armed_q))
  else $error("hn_cmd_wake: hold without a parsed mapping");

  logic unused_signals;
  assign unused_signals = ^release_q;

endmodule
