// DMA slot table checker

module hn_dma_slots_checker
  import hn_pkg::*;
  import hn_dma_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int SLOT_W = 2,
    parameter int PENDING_W = 6
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        cmd_valid,
    input logic                                        cmd_ready,
    input logic                                        take,
    input logic            [SLOT_W-1:0]                take_slot,
    input logic            [       1:0]                count_valid,
    input logic            [       1:0][   SLOT_W-1:0] count_slot,
    input logic            [       1:0]                retire_valid,
    input logic            [       1:0][   SLOT_W-1:0] retire_slot,
    input logic            [       1:0]                issued_valid,
    input logic            [       1:0][   SLOT_W-1:0] issued_slot,
    input logic                                        done_valid,
    input logic                                        idle,
    input logic            [ SLOTS-1:0]                slot_busy_q,
    input logic            [ SLOTS-1:0]                slot_issued_q,
    input logic            [ SLOTS-1:0]                slot_cancelled_q,
    input logic            [ SLOTS-1:0][PENDING_W-1:0] slot_pending_q,
    input logic                                        command_valid_q,
    input logic                                        command_cancelled_q,
    input logic                                        close_valid,
    input logic            [SLOT_W-1:0]                slot_close,
    input hn_seq_t         [ SLOTS-1:0]                slot_seq_q,
    input hn_seq_t                                     done_seq,
    input logic                                        ecc_valid,
    input logic            [SLOT_W-1:0]                ecc_slot,
    input hn_gb_location_t                             ecc_location,
    input logic                                        done_ecc_error,
    input hn_gb_location_t                             done_ecc_location
);

  localparam logic [PENDING_W-1:0] PendingMax = '1;

  logic [SLOTS-1:0][1:0] retire_hits;
  logic [SLOTS-1:0][1:0] count_hits;
  logic close_live;
  logic [SLOTS-1:0] ecc_seen_q;
  hn_gb_location_t [SLOTS-1:0] ecc_first_q;
  logic close_ecc_seen;
  hn_gb_location_t close_ecc_first;

  assign close_live = close_valid && !slot_cancelled_q[slot_close];

  // Remember whether each command reported an uncorrectable word, and its first location
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_seen_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (take && take_slot == SLOT_W'(slot)) begin
          ecc_seen_q[slot] <= 1'b0;
        end else if (ecc_valid && ecc_slot == SLOT_W'(slot)) begin
          ecc_seen_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (ecc_valid && ecc_slot == SLOT_W'(slot) && !ecc_seen_q[slot]) begin
        ecc_first_q[slot] <= ecc_location;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int source = 0; source < 2; source++) begin
        retire_hits[slot][source] = retire_valid[source] && retire_slot[source] == SLOT_W'(slot);
        count_hits[slot][source]  = count_valid[source] && count_slot[source] == SLOT_W'(slot);
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check intake waits for a free slot and never takes a cancelled command
  a_take_free :
  assert property (take |-> !slot_busy_q[take_slot])
  else $error("hn_dma_slots: slot %0d taken while busy", take_slot);

  a_take_held :
  assert property (take |-> command_valid_q && !command_cancelled_q)
  else $error("hn_dma_slots: take without a live command");

  a_ready_frees_hold :
  assert property (command_valid_q && !take && !command_cancelled_q |-> !cmd_ready)
  else $error("hn_dma_slots: new command accepted over a held one");

  // Check item events name busy slots
  for (genvar source = 0; source < 2; source++) begin : gen_source
    a_count_busy :
    assert property (count_valid[source]
                     |-> slot_busy_q[count_slot[source]] && !slot_issued_q[count_slot[source]])
    else $error("hn_dma_slots: item counted on slot %0d after its last item", count_slot[source]);

    a_issued_busy :
    assert property (issued_valid[source]
                     |-> slot_busy_q[issued_slot[source]] && !slot_issued_q[issued_slot[source]])
    else $error("hn_dma_slots: slot %0d issued twice", issued_slot[source]);

    a_retire_busy :
    assert property (retire_valid[source] |-> slot_busy_q[retire_slot[source]])
    else $error("hn_dma_slots: retire on idle slot %0d", retire_slot[source]);
  end

  // Check both sources never name one slot in the same cycle
  a_count_apart :
  assert property (count_valid == 2'b11 |-> count_slot[0] != count_slot[1])
  else $error("hn_dma_slots: both item sources counted on slot %0d", count_slot[0]);

  a_issued_apart :
  assert property (issued_valid == 2'b11 |-> issued_slot[0] != issued_slot[1])
  else $error("hn_dma_slots: both item sources closed slot %0d", issued_slot[0]);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    // Check the pending count neither wraps below zero nor past its width
    a_pending_floor :
    assert property (retire_hits[slot] != '0 |-> 32'(slot_pending_q[slot]) + 32'($countones(
        count_hits[slot]
    )) >= 32'($countones(
        retire_hits[slot]
    )))
    else $error("hn_dma_slots: slot %0d retires more items than it issued", slot);

    a_pending_ceiling :
    assert property (count_hits[slot] != '0 |-> slot_pending_q[slot] != PendingMax)
    else $error("hn_dma_slots: slot %0d pending count overflows", slot);

    // Check a closed slot was busy, issued and empty
    a_close_ready :
    assert property (close_valid && slot_close == SLOT_W'(slot)
                     |-> slot_busy_q[slot] && slot_issued_q[slot] && slot_pending_q[slot] == '0)
    else $error("hn_dma_slots: slot %0d closed early", slot);

    // Check a cancelled slot stays cancelled until it closes
    a_cancel_sticks :
    assert property (slot_cancelled_q[slot] && slot_busy_q[slot] |=> slot_cancelled_q[slot]
                     || !slot_busy_q[slot])
    else $error("hn_dma_slots: slot %0d lost its cancel", slot);

    c_close :
    cover property (close_valid && slot_close == SLOT_W'(slot));
  end

  // Check a slot keeps its command and its count moves only by events naming it
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_own
    a_slot_held :
    assert property (slot_busy_q[slot] && !close_valid |=> slot_busy_q[slot] && $stable(
        slot_seq_q[slot]
    ))
    else $error("hn_dma_slots: slot %0d changed owner while busy", slot);

    a_retire_own :
    assert property (count_hits[slot] == '0 && retire_hits[slot] == '0 |=> $stable(
        slot_pending_q[slot]
    ))
    else $error("hn_dma_slots: count of slot %0d moved by another slot's event", slot);
  end

  // Check each response names the command of the slot that closed
  hn_seq_t close_seq;

  assign close_seq = slot_seq_q[slot_close];

  a_done_own :
  assert property (close_live |=> done_valid && done_seq == $past(close_seq))
  else $error("hn_dma_slots: response does not carry its own command's sequence number");

  // Check a response follows exactly the closes of uncancelled slots
  a_done_close :
  assert property (done_valid |-> $past(close_live))
  else $error("hn_dma_slots: response without a close");

  assign close_ecc_seen  = ecc_seen_q[slot_close];
  assign close_ecc_first = ecc_first_q[slot_close];

  // Check an uncorrectable word reaches the answer of its own live command, and nothing else does
  a_ecc_busy :
  assert property (ecc_valid |-> slot_busy_q[ecc_slot] && !(close_valid && slot_close == ecc_slot))
  else $error("hn_dma_slots: error report for slot %0d outside its command", ecc_slot);

  a_ecc_done :
  assert property (close_live |=> done_ecc_error == $past(
      close_ecc_seen
  ) && (!done_ecc_error || done_ecc_location == $past(
      close_ecc_first
  )))
  else $error("hn_dma_slots: response error flag or location differs from the slot's reports");

  a_idle :
  assert property (idle |-> slot_busy_q == '0 && !command_valid_q)
  else $error("hn_dma_slots: idle with work held");

  // Check the engine accepts nothing in reset's first cycle
  a_first_cycle :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !cmd_ready)
  else $error("hn_dma_slots: command ready straight out of reset");

  c_cancel_held :
  cover property (command_valid_q && command_cancelled_q);

  c_full :
  cover property (slot_busy_q == '1 && cmd_valid);

endmodule
