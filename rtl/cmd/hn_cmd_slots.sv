// Descriptor slot state

module hn_cmd_slots
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic fault_active,

    // Allocation
    input logic                       alloc_valid,
    input logic    [      SLOT_W-1:0] alloc_slot,
    input hn_seq_t                    alloc_seq,
    input logic    [RING_INDEX_W-1:0] alloc_ring_index,
    input logic                       alloc_last,

    // Verdict
    input logic                         verdict_valid,
    input logic            [SLOT_W-1:0] verdict_slot,
    input logic                         verdict_accept,
    // Regions and ranges of the summary go to the scoreboard instead
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_cmd_summary_t              verdict_summary,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot order and blocking
    input logic [SLOT_W-1:0] head_q,
    input logic [ SLOTS-1:0] slot_used,
    input logic [ SLOTS-1:0] slot_blocked,

    // Phase events
    input logic                     desc_done_event,
    input logic                     desc_error_event,
    input logic                     weight_error_event,
    input logic                     weights_done_event,
    input logic [        LOADS-1:0] load_done_event,
    input logic [       SLOT_W-1:0] read_slot,
    input logic                     sem_passed,
    input logic [       SLOT_W-1:0] sem_slot,
    input logic                     weights_issue,
    input logic [       SLOT_W-1:0] weight_slot,
    input logic                     load_grant,
    input logic [       SLOT_W-1:0] load_slot,
    input logic [$clog2(LOADS)-1:0] load_xfer,
    input logic                     compute_start,
    input logic [       SLOT_W-1:0] compute_slot,
    input logic                     feeder_event,
    input logic [       SLOT_W-1:0] feeder_slot,
    input logic                     post_event,
    input logic [       SLOT_W-1:0] post_slot,
    input logic                     psum_event,
    input logic [       SLOT_W-1:0] psum_slot,
    input logic                     handoff,

    // Fault sources
    input logic abort_apply,
    input logic verdict_legal,
    input hn_fault_field_e verdict_field,
    input logic read_error,
    input axi_resp_e read_resp,
    input logic [AXI_ADDR_W-1:0] read_address,
    input logic [SLOTS-1:0] ecc_fault_set,
    input hn_cmd_fault_t [SLOTS-1:0] ecc_fault,

    // Slot state
    output hn_cmd_slot_state_e [SLOTS-1:0]                   state_q,
    output hn_seq_t            [SLOTS-1:0]                   seq_q,
    output logic               [SLOTS-1:0][RING_INDEX_W-1:0] ring_index_q,
    output logic               [SLOTS-1:0]                   last_q,
    output hn_desc_flags_t     [SLOTS-1:0]                   flags_q,
    output logic               [SLOTS-1:0][  AXI_ADDR_W-1:0] sem_wait_address_q,
    output logic               [SLOTS-1:0][            31:0] sem_wait_value_q,
    output logic               [SLOTS-1:0][  AXI_ADDR_W-1:0] signal_address_q,
    output logic               [SLOTS-1:0][            31:0] signal_value_q,
    output logic               [SLOTS-1:0]                   verdict_done_q,
    output logic               [SLOTS-1:0]                   legal_q,
    output logic               [SLOTS-1:0]                   weights_issued_q,
    output logic               [SLOTS-1:0]                   weights_pending_q,
    output logic               [SLOTS-1:0][       LOADS-1:0] load_todo_q,
    output logic               [SLOTS-1:0][       LOADS-1:0] load_pending_q,
    output logic               [SLOTS-1:0]                   handed_q,
    output logic               [SLOTS-1:0]                   feeder_done_q,
    output logic               [SLOTS-1:0]                   post_done_q,
    output logic               [SLOTS-1:0]                   psum_done_q,
    output logic               [SLOTS-1:0]                   fault_q,
    output hn_cmd_fault_t      [SLOTS-1:0]                   fault_info_q,

    // Faults found this cycle, which a handoff carries into the tail entry
    output logic          [SLOTS-1:0] fault_set,
    output hn_cmd_fault_t [SLOTS-1:0] fault_new,
    output logic          [SLOTS-1:0] fault_held,

    // Power and status
    output logic [MESH_DIM*MESH_DIM-1:0] cluster_hold,
    output logic                         layer_active
);

  localparam int LoadW = $clog2(LOADS);

  logic [SLOTS-1:0] desc_done_q;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] cluster_enable_q;

  function automatic hn_fault_code_e read_code(axi_resp_e resp);
    return (resp == AXI_RESP_DECERR) ? FAULT_READ_DECERR : FAULT_READ_SLVERR;
  endfunction

  // Hold an illegal verdict or a weight read error until the slot has both its verdict and an OKAY
  // answer of its ring read. Either can come from errored beats, so an error answer replaces
  // them with the read fault. The verdict wins over the weight read error.
  logic [SLOTS-1:0] held_q;
  hn_cmd_fault_t [SLOTS-1:0] held_info_q;
  logic [SLOTS-1:0] settled;
  logic [SLOTS-1:0] answered;
  logic [SLOTS-1:0] illegal_now;
  logic [SLOTS-1:0] weight_error_now;
  logic [SLOTS-1:0] read_fault_now;
  hn_cmd_fault_t read_fault;

  assign read_fault = '{
          code: read_code(read_resp),
          detail: read_address[31:0],
          detail_hi: 32'(read_address[AXI_ADDR_W-1:32])
      };

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      answered[slot] = desc_done_q[slot] || (desc_done_event && (read_slot == SLOT_W'(slot)));
      settled[slot] = answered[slot] &&
          (verdict_done_q[slot] || (verdict_valid && (verdict_slot == SLOT_W'(slot))));
      illegal_now[slot] = verdict_valid && !verdict_legal && (verdict_slot == SLOT_W'(slot));
      weight_error_now[slot] = weight_error_event && (read_slot == SLOT_W'(slot));
      read_fault_now[slot] = read_error && (read_slot == SLOT_W'(slot)) &&
          !(weight_error_now[slot] && (!settled[slot] || illegal_now[slot]));
    end
  end

  assign fault_held = held_q;

  // Faults found this cycle, one per slot, the first one kept
  always_comb begin
    fault_set = '0;
    fault_new = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (abort_apply && (head_q == SLOT_W'(slot))) begin
        fault_set[slot] = 1'b1;
        fault_new[slot] = '{code: FAULT_ABORT, detail: '0, detail_hi: '0};
      end
      if (held_q[slot] && settled[slot]) begin
        fault_set[slot] = 1'b1;
        fault_new[slot] = held_info_q[slot];
      end
      if (illegal_now[slot] && answered[slot]) begin
        fault_set[slot] = 1'b1;
        fault_new[slot] = '{code: FAULT_ILLEGAL_DESC, detail: 32'(verdict_field), detail_hi: '0};
      end
      if (ecc_fault_set[slot]) begin
        fault_set[slot] = 1'b1;
        fault_new[slot] = ecc_fault[slot];
      end
      if (read_fault_now[slot]) begin
        fault_set[slot] = 1'b1;
        fault_new[slot] = read_fault;
      end
    end
  end


  // Phase sequence and progress of every slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    localparam logic [SLOT_W-1:0] Slot = SLOT_W'(slot);

    logic allocate;
    logic accept;
    logic read_here;

    assign allocate = alloc_valid && (alloc_slot == Slot);
    assign accept = verdict_accept && (verdict_slot == Slot);
    assign read_here = read_slot == Slot;

    // Phase sequence
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot] <= SLOT_FREE;
      end else if (clear) begin
        state_q[slot] <= SLOT_FREE;
      end else if (allocate) begin
        state_q[slot] <= SLOT_FETCH;
      end else if (!slot_blocked[slot]) begin
        case (state_q[slot])
          SLOT_FETCH: begin
            if (legal_q[slot] && desc_done_q[slot]) begin
              state_q[slot] <= flags_q[slot].sem_wait ? SLOT_SEM_WAIT : SLOT_LOAD;
            end
          end
          SLOT_SEM_WAIT: begin
            if (sem_passed && (sem_slot == Slot)) begin
              state_q[slot] <= SLOT_LOAD;
            end
          end
          SLOT_LOAD: begin
            if (load_todo_q[slot] == '0) begin
              state_q[slot] <= flags_q[slot].compute ? SLOT_COMPUTE : SLOT_TAIL;
            end
          end
          SLOT_COMPUTE: begin
            if (compute_start && (compute_slot == Slot)) begin
              state_q[slot] <= SLOT_FEED;
            end
          end
          SLOT_FEED: begin
            if (feeder_done_q[slot]) begin
              state_q[slot] <= SLOT_DRAIN;
            end
          end
          SLOT_DRAIN: begin
            if (post_done_q[slot] && psum_done_q[slot]) begin
              state_q[slot] <= SLOT_TAIL;
            end
          end
          SLOT_TAIL: begin
            if (handoff && (head_q == Slot)) begin
              state_q[slot] <= SLOT_FREE;
            end
          end
          default: state_q[slot] <= SLOT_FREE;
        endcase
      end
    end

    // Identity of the descriptor in the slot
    always_ff @(posedge clk) begin
      if (allocate) begin
        seq_q[slot] <= alloc_seq;
        ring_index_q[slot] <= alloc_ring_index;
        last_q[slot] <= alloc_last;
      end
    end

    // Validated fields
    always_ff @(posedge clk) begin
      if (accept) begin
        flags_q[slot] <= verdict_summary.flags;
        cluster_enable_q[slot] <= verdict_summary.cluster_enable;
        sem_wait_address_q[slot] <= verdict_summary.sem_wait_address;
        sem_wait_value_q[slot] <= verdict_summary.sem_wait_value;
        signal_address_q[slot] <= verdict_summary.sem_signal_address;
        signal_value_q[slot] <= verdict_summary.sem_signal_value;
      end
    end

    // Progress flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_done_q[slot] <= 1'b0;
        verdict_done_q[slot] <= 1'b0;
        legal_q[slot] <= 1'b0;
        weights_issued_q[slot] <= 1'b0;
        weights_pending_q[slot] <= 1'b0;
        load_todo_q[slot] <= '0;
        load_pending_q[slot] <= '0;
        handed_q[slot] <= 1'b0;
        feeder_done_q[slot] <= 1'b0;
        post_done_q[slot] <= 1'b0;
        psum_done_q[slot] <= 1'b0;
      end else if (clear || allocate) begin
        desc_done_q[slot] <= 1'b0;
        verdict_done_q[slot] <= 1'b0;
        legal_q[slot] <= 1'b0;
        weights_issued_q[slot] <= 1'b0;
        weights_pending_q[slot] <= 1'b0;
        load_todo_q[slot] <= '0;
        load_pending_q[slot] <= '0;
        handed_q[slot] <= 1'b0;
        feeder_done_q[slot] <= 1'b0;
        post_done_q[slot] <= 1'b0;
        psum_done_q[slot] <= 1'b0;
      end else begin
        if (desc_done_event && read_here) begin
          desc_done_q[slot] <= 1'b1;
        end
        if (verdict_valid && (verdict_slot == Slot)) begin
          verdict_done_q[slot] <= 1'b1;
          legal_q[slot] <= accept;
        end
        if (accept) begin
          load_todo_q[slot] <= {
            verdict_summary.flags.load_param,
            verdict_summary.flags.load_residual,
            verdict_summary.flags.load_input
          };
        end else if (load_grant && (load_slot == Slot)) begin
          load_todo_q[slot][load_xfer] <= 1'b0;
        end
        for (int xfer = 0; xfer < LOADS; xfer++) begin
          if (load_grant && (load_slot == Slot) && (load_xfer == LoadW'(xfer))) begin
            load_pending_q[slot][xfer] <= 1'b1;
          end else if (load_done_event[xfer] && read_here) begin
            load_pending_q[slot][xfer] <= 1'b0;
          end
        end
        if (weights_issue && (weight_slot == Slot)) begin
          weights_issued_q[slot]  <= 1'b1;
          weights_pending_q[slot] <= 1'b1;
        end else if (weights_done_event && read_here) begin
          weights_pending_q[slot] <= 1'b0;
        end
        if (compute_start && (compute_slot == Slot)) begin
          handed_q[slot] <= 1'b1;
        end
        if (feeder_event && (feeder_slot == Slot)) begin
          feeder_done_q[slot] <= 1'b1;
        end
        if (post_event && (post_slot == Slot)) begin
          post_done_q[slot] <= 1'b1;
        end
        if (psum_event && (psum_slot == Slot)) begin
          psum_done_q[slot] <= 1'b1;
        end
      end
    end

    // Early fault, held until the slot settles
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[slot] <= 1'b0;
      end else if (clear || allocate) begin
        held_q[slot] <= 1'b0;
      end else if (settled[slot] || fault_q[slot] || (desc_error_event && read_here)) begin
        held_q[slot] <= 1'b0;
      end else if (illegal_now[slot] || weight_error_now[slot]) begin
        held_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (illegal_now[slot] && !answered[slot]) begin
        held_info_q[slot] <= '{
            code: FAULT_ILLEGAL_DESC,
            detail: 32'(verdict_field),
            detail_hi: '0
        };
      end else if (weight_error_now[slot] && !settled[slot] && !held_q[slot]) begin
        held_info_q[slot] <= read_fault;
      end
    end

    // Fault of the slot, the first one kept
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fault_q[slot] <= 1'b0;
      end else if (clear || allocate) begin
        fault_q[slot] <= 1'b0;
      end else if (fault_set[slot] && !fault_q[slot] && !fault_active) begin
        fault_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (fault_set[slot] && !fault_q[slot]) begin
        fault_info_q[slot] <= fault_new[slot];
      end
    end
  end

  // Power holds and layer activity
  logic [MESH_DIM*MESH_DIM-1:0] cluster_hold_q;
  logic layer_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_hold_q <= '0;
      layer_active_q <= 1'b0;
    end else begin
      logic [MAX_CLUSTERS-1:0] hold;
      logic active;
      hold   = '0;
      active = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_used[slot] && legal_q[slot] && flags_q[slot].compute && !post_done_q[slot]) begin
          hold |= cluster_enable_q[slot];
        end
        if (slot_used[slot] && handed_q[slot] && !post_done_q[slot]) begin
          active = 1'b1;
        end
      end
      for (int row = 0; row < MESH_DIM; row++) begin
        for (int col = 0; col < MESH_DIM; col++) begin
          cluster_hold_q[row*MESH_DIM+col] <= hold[row*MAX_MESH_DIM+col];
        end
      end
      layer_active_q <= active;
    end
  end

  assign cluster_hold = cluster_hold_q;
  assign layer_active = layer_active_q;

endmodule
