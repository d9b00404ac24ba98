// Descriptor tail entry checker

module hn_cmd_tails_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              retire,
    input logic [SLOT_W-1:0] head_q,
    input logic              abort_apply,
    input logic [SLOT_W-1:0] abort_tail,
    input logic [ SLOTS-1:0] ecc_fault_set,
    input logic              write_error,
    input logic [SLOT_W-1:0] write_tail,
    input logic [ SLOTS-1:0] fault_set
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Retire frees the oldest entry on the fault registered before that cycle, so a fault of any
  // source set into it in the same cycle would leave with it
  a_no_fault_at_retire :
  assert property (retire |-> !fault_set[head_q])
  else
    $error(
        "hn_cmd_tails: fault set into tail %0d as it retires (abort %0d, buffer %0d, write %0d)",
        head_q,
        abort_apply && (abort_tail == head_q),
        ecc_fault_set[head_q],
        write_error && (write_tail == head_q)
    );

endmodule
