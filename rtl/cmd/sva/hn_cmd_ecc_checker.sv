// Buffer error charge checker

// A checker reads only the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hn_cmd_ecc_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic                               fault_active,
    input logic                               commit,
    input logic             [     SLOT_W-1:0] commit_slot,
    input logic                               parity_q,
    input logic             [      SLOTS-1:0] slot_used,
    input logic             [     SLOT_W-1:0] head_slot,
    input logic                               handoff,
    input logic             [      SLOTS-1:0] tail_used,
    input logic             [     SLOT_W-1:0] tail_head,
    input logic                               retire,
    input hn_cmd_take_t     [ECC_SOURCES-1:0] layer_take,
    input logic             [ECC_SOURCES-1:0] report_valid,
    input hn_gb_ecc_fault_t [ECC_SOURCES-1:0] report,
    input logic             [      SLOTS-1:0] fault_set,
    input hn_cmd_fault_t    [      SLOTS-1:0] fault,
    input logic             [      SLOTS-1:0] tail_fault_set,
    input hn_cmd_fault_t    [      SLOTS-1:0] tail_fault,
    input logic             [ECC_SOURCES-1:0] unit_done,
    input logic                               dma_cmd_write_done_valid,
    input hn_dma_rsp_t                        dma_cmd_write_done,
    input logic                               write_ecc
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Parity of each committed slot and the slots and tail entries each unit took, kept apart from
  // the design. A descriptor keeps its parity and its takes when it moves to its tail entry.
  logic [SLOTS-1:0] slot_parity_q;
  logic [SLOTS-1:0] tail_parity_q;
  logic [ECC_SOURCES-1:0][SLOTS-1:0] taken_q;
  logic [ECC_SOURCES-1:0][SLOTS-1:0] tail_taken_q;

  always_ff @(posedge clk) begin
    if (commit) begin
      slot_parity_q[commit_slot] <= parity_q;
    end
    if (handoff) begin
      tail_parity_q[head_slot] <= slot_parity_q[head_slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      tail_taken_q <= '0;
    end else if (clear) begin
      taken_q <= '0;
      tail_taken_q <= '0;
    end else begin
      for (int source = 0; source < ECC_SOURCES; source++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (layer_take[source].valid && (layer_take[source].slot == SLOT_W'(slot))) begin
            taken_q[source][slot] <= 1'b1;
          end else if (handoff && (head_slot == SLOT_W'(slot))) begin
            taken_q[source][slot] <= 1'b0;
          end
          if (handoff && (head_slot == SLOT_W'(slot))) begin
            tail_taken_q[source][slot] <= taken_q[source][slot];
          end else if (retire && (tail_head == SLOT_W'(slot))) begin
            tail_taken_q[source][slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Youngest live entry that a unit took with a given parity, in age order: tail entries from
  // the oldest, then slots from the oldest. Bit SLOT_W+1 marks a tail entry.
  function automatic logic [SLOT_W+1:0] youngest(
      logic [SLOTS-1:0] taken, logic [SLOTS-1:0] parity, logic [SLOTS-1:0] used,
      logic [SLOT_W-1:0] head, logic [SLOTS-1:0] tail_taken, logic [SLOTS-1:0] tail_parity,
      logic [SLOTS-1:0] tails, logic [SLOT_W-1:0] tail_first, logic wanted);
    logic [SLOT_W+1:0] found;
    found = '0;
    for (int step = 0; step < SLOTS; step++) begin
      logic [SLOT_W-1:0] tail;
      tail = tail_first + SLOT_W'(step);
      if (tail_taken[tail] && tails[tail] && (tail_parity[tail] == wanted)) begin
        found = {1'b1, 1'b1, tail};
      end
    end
    for (int step = 0; step < SLOTS; step++) begin
      logic [SLOT_W-1:0] slot;
      slot = head + SLOT_W'(step);
      if (taken[slot] && used[slot] && (parity[slot] == wanted)) begin
        found = {1'b0, 1'b1, slot};
      end
    end
    return found;
  endfunction

  logic [ECC_SOURCES-1:0][1:0][SLOT_W+1:0] newest;
  logic [ECC_SOURCES-1:0][SLOT_W+1:0] owner;
  logic [ECC_SOURCES-1:0][SLOT_W+1:0] other;
  logic [ECC_SOURCES-1:0] charged;
  logic [SLOTS-1:0] expected_set;
  logic [SLOTS-1:0] expected_tail_set;

  always_comb begin
    expected_set = '0;
    expected_tail_set = '0;
    for (int source = 0; source < ECC_SOURCES; source++) begin
      // Find the youngest take of each parity, then the report's and the other one
      for (int parity = 0; parity < 2; parity++) begin
        newest[source][parity] = youngest(
          taken_q[source],
          slot_parity_q,
          slot_used,
          head_slot,
          tail_taken_q[source],
          tail_parity_q,
          tail_used,
          tail_head,
          1'(parity)
        );
      end
      owner[source]   = newest[source][report[source].layer_parity];
      other[source]   = newest[source][!report[source].layer_parity];
      charged[source] = report_valid[source] && !fault_active && owner[source][SLOT_W];
      if (charged[source] && owner[source][SLOT_W+1]) begin
        expected_tail_set[owner[source][SLOT_W-1:0]] = 1'b1;
      end else if (charged[source]) begin
        expected_set[owner[source][SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  // A take carries the parity that its slot was committed with
  for (genvar source = 0; source < ECC_SOURCES; source++) begin : gen_source
    a_take_parity :
    assert property (layer_take[source].valid |->
                     slot_used[layer_take[source].slot] &&
                     (slot_parity_q[layer_take[source].slot] == layer_take[source].parity))
    else
      $error(
          "hn_cmd_ecc: unit %0d took slot %0d with parity %0d",
          source,
          layer_take[source].slot,
          layer_take[source].parity
      );

    // The unit holds a younger layer of the other parity and the report names the older one
    c_charge_older :
    cover property (charged[source] && other[source][SLOT_W] && !owner[source][SLOT_W+1] &&
                    !other[source][SLOT_W+1] &&
                    (SLOT_W'(owner[source][SLOT_W-1:0] - head_slot) <
                     SLOT_W'(other[source][SLOT_W-1:0] - head_slot)));

    // The report comes after its layer's slot has moved to the tail entry
    c_charge_tail :
    cover property (charged[source] && owner[source][SLOT_W+1]);

    c_dropped :
    cover property (report_valid[source] && !fault_active && !owner[source][SLOT_W]);
  end

  // A buffer ECC fault is set exactly for the youngest slot of the reported parity that the unit
  // took and that has not retired
  a_charge_owner :
  assert property ((fault_set == expected_set) && (tail_fault_set == expected_tail_set))
  else
    $error(
        "hn_cmd_ecc: charged slots %b and tails %b, expected %b and %b",
        fault_set,
        tail_fault_set,
        expected_set,
        expected_tail_set
    );

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    a_charge_code :
    assert property (fault_set[slot] |-> (fault[slot].code == FAULT_GB_ECC) &&
                     (fault[slot].detail_hi == '0))
    else $error("hn_cmd_ecc: charge of slot %0d without the buffer ECC code", slot);
  end

  // Nothing is charged during the fault sequence
  a_quiet_in_fault :
  assert property (fault_active |-> (fault_set == '0) && (tail_fault_set == '0))
  else $error("hn_cmd_ecc: charge during the fault sequence");

  // A charge that met the retire of its descriptor would be lost with it. No unit reports that
  // late.
  a_not_retiring :
  assert property (retire |-> !tail_fault_set[tail_head])
  else $error("hn_cmd_ecc: report charged to tail %0d as it retires", tail_head);

  // Only a store's write response carries an ECC error
  a_ecc_store_only :
  assert property (dma_cmd_write_done_valid && dma_cmd_write_done.ecc_error |->
                   dma_cmd_write_done.seq.desc[PURPOSE_W-1:0] == WRITE_STORE)
  else $error("hn_cmd_ecc: ECC error on a write that is not a store");

  // Charges from each source, and in the cycle of the unit's layer end
  c_charge_feeder :
  cover property (charged[ECC_FEEDER]);

  c_charge_psum :
  cover property (charged[ECC_PSUM]);

  c_charge_post :
  cover property (charged[ECC_POST]);

  c_charge_store :
  cover property (write_ecc);

  c_charge_feeder_done_cycle :
  cover property (charged[ECC_FEEDER] && unit_done[ECC_FEEDER]);

  c_charge_psum_done_cycle :
  cover property (charged[ECC_PSUM] && unit_done[ECC_PSUM]);

  c_charge_post_done_cycle :
  cover property (charged[ECC_POST] && unit_done[ECC_POST]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
