// Descriptor phase checker

module hn_cmd_phase_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear,
    input hn_cmd_slot_state_e [ SLOTS-1:0] state_q,
    input logic               [SLOT_W-1:0] head_q,
    input logic                            handoff,
    input logic               [ SLOTS-1:0] fault_set,
    input hn_cmd_tail_state_e [ SLOTS-1:0] tail_state_q,
    input logic               [SLOT_W-1:0] tail_head_q,
    input logic               [ SLOTS-1:0] tail_fault_q,
    input logic                            retire,
    input logic                            compute_start,
    input logic                            sb_compute_ok,
    input logic                            store_request,
    input logic                            store_grant,
    input logic                            signal_request,
    input logic                            load_request,
    input logic                            load_grant,
    input logic               [SLOT_W-1:0] load_slot,
    input logic                            sb_load_ok,
    input logic               [SLOT_W-1:0] sb_load_ok_slot,
    input logic                            record_valid,
    input logic                            records_pending,
    input logic                            fault_active,
    input logic               [ SLOTS-1:0] slot_used,
    input logic               [ SLOTS-1:0] legal_q,
    input hn_desc_flags_t     [ SLOTS-1:0] flags_q,
    input logic               [ SLOTS-1:0] handed_q,
    input logic               [  SLOT_W:0] compute_candidate,
    input logic                            verdict_accept,
    input hn_cmd_fault_t      [ SLOTS-1:0] fault_new,
    input logic               [ SLOTS-1:0] fault_q,
    input logic               [ SLOTS-1:0] tail_used,
    input hn_cmd_tail_fault_t [ SLOTS-1:0] tail_fault_info_q,
    input logic                            job_valid,
    input logic                            abort_pending_q,
    input logic                            abort_apply,
    input logic                            abort_due,
    input logic                            abort_on_tail,
    input logic                            abort_on_slot,
    input logic               [SLOT_W-1:0] abort_tail,
    input logic               [SLOT_W-1:0] tail_next,
    // Only the last flag of the oldest tail entry is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_cmd_tail_t                    tail_head_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Hand off and retire in order: only the oldest slot moves to its tail entry, only the oldest
  // tail entry retires, and each head moves by one
  a_handoff_head :
  assert property (handoff |-> (state_q[head_q] == SLOT_TAIL) &&
                   (tail_state_q[head_q] == TAIL_FREE))
  else $error("hn_cmd_phase: handoff of slot %0d in state %0d", head_q, state_q[head_q]);

  a_retire_head :
  assert property (retire |-> tail_state_q[tail_head_q] == TAIL_RETIRE)
  else
    $error("hn_cmd_phase: retire of tail %0d in state %0d", tail_head_q, tail_state_q[tail_head_q]);

  a_head_step :
  assert property (handoff && !clear |=> head_q == $past(head_q) + 1'b1)
  else $error("hn_cmd_phase: head moved by more than one");

  a_head_still :
  assert property (!handoff && !clear |=> head_q == $past(head_q))
  else $error("hn_cmd_phase: head moved without a handoff");

  a_tail_head_step :
  assert property (retire && !clear |=> tail_head_q == $past(tail_head_q) + 1'b1)
  else $error("hn_cmd_phase: tail head moved by more than one");

  a_tail_head_still :
  assert property (!retire && !clear |=> tail_head_q == $past(tail_head_q))
  else $error("hn_cmd_phase: tail head moved without a retire");

  // Slots behind the head are never free while the head slot is busy, and so for tails
  a_head_oldest :
  assert property ((state_q[head_q] == SLOT_FREE) |-> (state_q == '0))
  else $error("hn_cmd_phase: busy slot behind a free head");

  a_tail_head_oldest :
  assert property ((tail_state_q[tail_head_q] == TAIL_FREE) |-> (tail_state_q == '0))
  else $error("hn_cmd_phase: busy tail entry behind a free tail head");

  // A fault found in the handoff cycle moves into the tail entry with its descriptor and code
  logic [SLOT_W-1:0] handoff_slot_q;
  hn_fault_code_e handoff_code_q;

  always_ff @(posedge clk) begin
    handoff_slot_q <= head_q;
    handoff_code_q <= fault_new[head_q].code;
  end

  a_handoff_fault :
  assert property (handoff && fault_set[head_q] && !clear |=> tail_fault_q[handoff_slot_q] &&
                   (tail_fault_info_q[handoff_slot_q].code == handoff_code_q))
  else $error("hn_cmd_phase: fault of slot %0d lost at its handoff", handoff_slot_q);

  // Charge the descriptor behind a retiring one that is not its job's last, once it holds an entry
  a_abort_behind_retire :
  assert property (abort_due && retire && !tail_head_entry.last &&
                   (tail_used[tail_next] || slot_used[head_q]) |-> abort_apply)
  else
    $error(
        "hn_cmd_phase: abort held at the retire of tail %0d with a descriptor behind it",
        tail_head_q
    );

  // Keep an abort that is not applied while its job is active
  a_abort_kept :
  assert property (abort_pending_q && !abort_apply && job_valid && !clear |=> abort_pending_q)
  else $error("hn_cmd_phase: pending abort dropped while a job is active");

  // An applied abort leaves a fault on a live entry: the chosen tail entry, or the oldest slot,
  // which can move into its tail entry in the same cycle
  logic abort_tail_q;
  logic [SLOT_W-1:0] abort_entry_q;

  always_ff @(posedge clk) begin
    abort_tail_q  <= abort_on_tail;
    abort_entry_q <= abort_on_tail ? abort_tail : head_q;
  end

  a_abort_lands :
  assert property (abort_apply && !clear |=> (tail_used[abort_entry_q] &&
                   tail_fault_q[abort_entry_q]) || (!abort_tail_q && slot_used[abort_entry_q] &&
                   fault_q[abort_entry_q]))
  else $error("hn_cmd_phase: abort applied to entry %0d, which holds no fault", abort_entry_q);

  // Phases start only with the scoreboard's consent
  a_compute_consent :
  assert property (compute_start |-> sb_compute_ok)
  else $error("hn_cmd_phase: compute started without the scoreboard");

  a_load_consent :
  assert property (load_request && !$past(
      load_request
  ) && !$past(
      clear
  ) |-> $past(
      sb_load_ok && (sb_load_ok_slot == load_slot)
  ))
  else $error("hn_cmd_phase: load requested without the scoreboard");

  // Only the oldest descriptor writes memory
  a_store_oldest :
  assert property (store_request |-> tail_state_q[tail_head_q] == TAIL_STORE)
  else $error("hn_cmd_phase: store from a younger descriptor");

  a_signal_oldest :
  assert property (signal_request |-> tail_state_q[tail_head_q] == TAIL_SIGNAL)
  else $error("hn_cmd_phase: semaphore write from a younger descriptor");

  // A store or semaphore write waits for the response of every older record
  a_store_behind_records :
  assert property (store_request |-> !records_pending)
  else $error("hn_cmd_phase: store requested while an older record waits");

  a_signal_behind_records :
  assert property (signal_request |-> !records_pending)
  else $error("hn_cmd_phase: semaphore write requested while an older record waits");

  a_record_oldest :
  assert property (record_valid |-> tail_state_q[tail_head_q] == TAIL_RETIRE)
  else $error("hn_cmd_phase: record before retire");

  // Requests hold until granted. Issue stops when the fault sequence starts, which withdraws
  // a request that the issue unit has not taken.
  a_load_hold :
  assert property (load_request && !load_grant && !clear && !fault_active |=>
                   (load_request && $stable(
      load_slot
  )) || fault_active)
  else $error("hn_cmd_phase: load request dropped");

  a_store_hold :
  assert property (store_request && !store_grant && !clear && !fault_active |=>
                   store_request || fault_active)
  else $error("hn_cmd_phase: store request dropped");

  // Compute starts follow descriptor order: no older legal compute slot is still waiting
  logic [SLOTS-1:0] older_waiting;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      older_waiting[slot] = slot_used[slot] && legal_q[slot] && flags_q[slot].compute &&
          !handed_q[slot] && (SLOT_W'(SLOT_W'(slot) - head_q) <
                              SLOT_W'(compute_candidate[SLOT_W-1:0] - head_q));
    end
  end

  a_compute_in_order :
  assert property (compute_start |-> compute_candidate[SLOT_W] && (older_waiting == '0) &&
                   (state_q[compute_candidate[SLOT_W-1:0]] == SLOT_COMPUTE))
  else
    $error(
        "hn_cmd_phase: compute start of slot %0d ahead of an older layer",
        compute_candidate[SLOT_W-1:0]
    );

  // Nothing commits or starts while the fault sequence runs
  a_quiet_in_fault :
  assert property (fault_active |-> !compute_start && !verdict_accept)
  else $error("hn_cmd_phase: commit or compute start during the fault sequence");

  c_four_in_flight :
  cover property (state_q[0] != SLOT_FREE && state_q[1] != SLOT_FREE &&
                  state_q[2] != SLOT_FREE && state_q[3] != SLOT_FREE);

  c_store_behind_record :
  cover property (records_pending && (tail_state_q[tail_head_q] == TAIL_STORE));

  c_fetch_behind_store :
  cover property (state_q[head_q] != SLOT_FREE && tail_state_q[head_q] == TAIL_STORE);

  c_abort_behind_retire :
  cover property (abort_apply && retire && abort_on_tail);

  c_abort_slot_behind_retire :
  cover property (abort_apply && retire && abort_on_slot);

  c_abort_held_at_last_retire :
  cover property (abort_due && retire && tail_head_entry.last && job_valid);

  c_abort_to_tail :
  cover property (abort_apply && abort_on_tail);

  c_abort_to_slot :
  cover property (abort_apply && abort_on_slot);

  c_abort_at_handoff :
  cover property (abort_apply && abort_on_slot && handoff);

endmodule
