// Buffer error owners

module hn_cmd_ecc
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic fault_active,

    // Slot and tail order
    input logic [ SLOTS-1:0] slot_used,
    input logic [SLOT_W-1:0] head_slot,
    input logic              handoff,
    input logic [ SLOTS-1:0] tail_used,
    input logic [SLOT_W-1:0] tail_head,
    input logic              retire,

    // Configurations taken and errors reported, one of each per unit
    input hn_cmd_take_t     [ECC_SOURCES-1:0] layer_take,
    input logic             [ECC_SOURCES-1:0] report_valid,
    input hn_gb_ecc_fault_t [ECC_SOURCES-1:0] report,

    // Faults charged this cycle, to slots and to tail entries
    output logic          [SLOTS-1:0] fault_set,
    output hn_cmd_fault_t [SLOTS-1:0] fault,
    output logic          [SLOTS-1:0] tail_fault_set,
    output hn_cmd_fault_t [SLOTS-1:0] tail_fault
);

  // A unit holds at most two layers, one of each parity, and takes a layer only after it has
  // released the older layer of that parity. The descriptor of its last take of a parity therefore
  // owns every report of that parity. A report can come a few cycles after the unit's layer end,
  // so the owner follows its descriptor from the slot into the tail entry of the same index, and
  // it is dropped only at the retire. A report after the retire charges no younger descriptor.
  logic [ECC_SOURCES-1:0][1:0] owner_valid_q;
  logic [ECC_SOURCES-1:0][1:0] owner_moved_q;
  logic [ECC_SOURCES-1:0][1:0][SLOT_W-1:0] owner_slot_q;
  hn_cmd_owner_t [ECC_SOURCES-1:0][1:0] owner;

  for (genvar source = 0; source < ECC_SOURCES; source++) begin : gen_source
    for (genvar parity = 0; parity < 2; parity++) begin : gen_parity
      logic take;
      logic move;
      logic drop;

      assign take = layer_take[source].valid && (layer_take[source].parity == 1'(parity));
      assign move = handoff && !owner_moved_q[source][parity] &&
          (owner_slot_q[source][parity] == head_slot);
      assign drop = retire && owner_moved_q[source][parity] &&
          (owner_slot_q[source][parity] == tail_head);
      assign owner[source][parity] = '{
              valid: owner_valid_q[source][parity],
              slot: owner_slot_q[source][parity]
          };

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owner_valid_q[source][parity] <= 1'b0;
          owner_moved_q[source][parity] <= 1'b0;
        end else if (clear) begin
          owner_valid_q[source][parity] <= 1'b0;
          owner_moved_q[source][parity] <= 1'b0;
        end else if (take) begin
          owner_valid_q[source][parity] <= 1'b1;
          owner_moved_q[source][parity] <= 1'b0;
        end else if (drop) begin
          owner_valid_q[source][parity] <= 1'b0;
        end else if (move) begin
          owner_moved_q[source][parity] <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (take) begin
          owner_slot_q[source][parity] <= layer_take[source].slot;
        end
      end
    end
  end

  // Charge each report to its owner. Reports are ignored during the fault sequence, and the
  // feeders win over the psum unit and the psum unit over post-processing for one slot.
  always_comb begin
    fault_set = '0;
    fault = '0;
    tail_fault_set = '0;
    tail_fault = '0;
    for (int source = ECC_SOURCES - 1; source >= 0; source--) begin
      hn_cmd_owner_t found;
      logic moved;
      hn_cmd_fault_t charge;
      found = owner[source][report[source].layer_parity];
      moved = owner_moved_q[source][report[source].layer_parity];
      charge = '{
          code: FAULT_GB_ECC,
          detail: gb_ecc_detail(report[source].location),
          detail_hi: '0
      };
      if (report_valid[source] && !fault_active && found.valid) begin
        if (!moved && slot_used[found.slot]) begin
          fault_set[found.slot] = 1'b1;
          fault[found.slot] = charge;
        end
        if (moved && tail_used[found.slot]) begin
          tail_fault_set[found.slot] = 1'b1;
          tail_fault[found.slot] = charge;
        end
      end
    end
  end

endmodule
