// Descriptor slot checker

module hn_cmd_slots_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                clear,
    input logic                                fault_active,
    input hn_cmd_slot_state_e [     SLOTS-1:0] state_q,
    input logic               [    SLOT_W-1:0] head_q,
    input logic               [     SLOTS-1:0] slot_blocked,
    input logic                                abort_apply,
    input logic                                desc_error_event,
    input logic               [    SLOT_W-1:0] read_slot,
    input logic               [AXI_ADDR_W-1:0] read_address,
    input logic               [     SLOTS-1:0] answered,
    input logic               [     SLOTS-1:0] desc_done_q,
    input logic               [     SLOTS-1:0] verdict_done_q,
    input logic               [     SLOTS-1:0] legal_q,
    input logic               [     SLOTS-1:0] held_q,
    input logic               [     SLOTS-1:0] fault_set,
    input logic               [     SLOTS-1:0] fault_q,
    input hn_cmd_fault_t      [     SLOTS-1:0] fault_info_q,
    input logic                                load_grant,
    input logic               [    SLOT_W-1:0] load_slot
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    localparam logic [SLOT_W-1:0] Slot = SLOT_W'(slot);

    // Before its ring read is answered OKAY a slot takes only an abort or the read's own error
    a_no_early_fault :
    assert property (fault_set[slot] && !fault_q[slot] && (state_q[slot] == SLOT_FETCH) &&
                     !answered[slot] |-> (abort_apply && (head_q == Slot)) ||
                     (desc_error_event && (read_slot == Slot)))
    else $error("hn_cmd_slots: slot %0d faulted before its ring read was answered", slot);

    // An error answer of the ring read is the slot's fault unless it already has one
    a_fetch_error_charged :
    assert property (desc_error_event && (read_slot == Slot) && !fault_q[slot] && !fault_active &&
                     !clear |=> fault_q[slot] &&
                     (fault_info_q[slot].code inside {FAULT_READ_SLVERR, FAULT_READ_DECERR}) &&
                     ({fault_info_q[slot].detail_hi, fault_info_q[slot].detail} == 64'($past(
        read_address
    ))))
    else $error("hn_cmd_slots: ring read error of slot %0d not recorded as a read fault", slot);

    // A held fault waits only for the verdict or the answer of the same descriptor
    a_held_in_fetch :
    assert property (held_q[slot] |-> (state_q[slot] == SLOT_FETCH) &&
                     !(desc_done_q[slot] && verdict_done_q[slot]))
    else $error("hn_cmd_slots: slot %0d holds a fault after it settled", slot);

    // A slot with its verdict and its answer that is not legal is faulted or blocked
    a_settled_faulted :
    assert property ((state_q[slot] == SLOT_FETCH) && desc_done_q[slot] && verdict_done_q[slot] &&
                     !legal_q[slot] && !fault_active |-> fault_q[slot] || slot_blocked[slot])
    else $error("hn_cmd_slots: slot %0d neither legal nor faulted after its verdict", slot);

    // No phase with effects starts before the ring read is answered OKAY
    a_phase_after_answer :
    assert property ((state_q[slot] != SLOT_FREE) && (state_q[slot] != SLOT_FETCH) |->
                     desc_done_q[slot])
    else $error("hn_cmd_slots: slot %0d left its fetch before an OKAY answer", slot);

    a_load_after_answer :
    assert property (load_grant && (load_slot == Slot) |-> desc_done_q[slot])
    else $error("hn_cmd_slots: load of slot %0d before an OKAY answer", slot);

    c_held_then_settled :
    cover property (held_q[slot] ##1 !held_q[slot] && fault_q[slot]);
  end

endmodule
