// Hazard scoreboard checker

module hn_cmd_scoreboard_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              clear,
    input logic                              insert_valid,
    input logic [SLOT_W-1:0]                 insert_slot,
    input logic [ SLOTS-1:0][SB_REGIONS-1:0] release_regions,
    input logic [ SLOTS-1:0][SB_REGIONS-1:0] pending_q,
    input logic                              load_query_valid,
    input logic                              load_ok,
    input logic                              compute_query_valid,
    input logic                              compute_ok,
    input logic                              store_query_valid,
    input logic                              store_ok,
    input logic                              load_conflict,
    input logic                              compute_conflict,
    input logic                              store_conflict,
    input logic                              load_query_q,
    input logic                              compute_query_q,
    input logic                              store_query_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A slot is reused only once every region of its last descriptor is released
  a_insert_into_idle_slot :
  assert property (insert_valid && !clear |-> pending_q[insert_slot] == '0)
  else $error("hn_cmd_scoreboard: insert over pending regions of slot %0d", insert_slot);

  // A clear empties the scoreboard
  a_clear_empties :
  assert property (clear |=> pending_q == '0)
  else $error("hn_cmd_scoreboard: regions left after clear");

  // Pending regions leave only by their release
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    for (genvar region = 0; region < SB_REGIONS; region++) begin : gen_region
      a_release_only :
      assert property (pending_q[slot][region] && !release_regions[slot][region] && !clear &&
                       !(insert_valid && (insert_slot == SLOT_W'(slot)))
                       |=> pending_q[slot][region])
      else $error("hn_cmd_scoreboard: region %0d of slot %0d left without release", region, slot);
    end
  end

  // No phase passes while it overlaps an older unfinished conflicting access
  a_load_ok_clean :
  assert property (load_ok |-> $past(load_query_q && !load_conflict && load_query_valid))
  else $error("hn_cmd_scoreboard: load passed over a conflict");

  a_compute_ok_clean :
  assert property (compute_ok |-> $past(
      compute_query_q && !compute_conflict && compute_query_valid
  ))
  else $error("hn_cmd_scoreboard: compute passed over a conflict");

  a_store_ok_clean :
  assert property (store_ok |-> $past(store_query_q && !store_conflict && store_query_valid))
  else $error("hn_cmd_scoreboard: store passed over a conflict");

  a_ok_needs_query :
  assert property (load_ok || compute_ok || store_ok |-> $past(
      load_query_valid || compute_query_valid || store_query_valid, 2
  ))
  else $error("hn_cmd_scoreboard: result without a query");

  c_load_waits :
  cover property (load_query_q && load_conflict);

  c_compute_waits :
  cover property (compute_query_q && compute_conflict);

endmodule
