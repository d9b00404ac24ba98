// Descriptor phases, in-order retire

module hn_cmd_phase
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic fault_active,
    input logic [SLOT_W-1:0] restart_slot,

    // Job
    input  logic job_valid,
    input  logic abort,
    output logic job_retire,

    // Allocation and first beats
    input logic                                              alloc_valid,
    input logic           [      SLOT_W-1:0]                 alloc_slot,
    input hn_seq_t                                           alloc_seq,
    input logic           [RING_INDEX_W-1:0]                 alloc_ring_index,
    input logic                                              alloc_last,
    input logic           [       SLOTS-1:0]                 head_arrived,
    input hn_desc_flags_t [       SLOTS-1:0]                 head_flags,
    input logic           [       SLOTS-1:0][AXI_ADDR_W-1:0] head_weight_address,
    input logic           [       SLOTS-1:0][          31:0] head_weight_bytes,
    input logic           [       SLOTS-1:0]                 head_weight_ok,

    // Slot status
    output logic [SLOTS-1:0] slot_free,
    output logic [SLOTS-1:0] slot_fetching,
    output logic [SLOTS-1:0] slot_blocked,
    output logic [SLOT_W-1:0] head_slot,
    output logic slot_handoff,
    output logic [SLOTS-1:0] tail_used,
    output logic [SLOT_W-1:0] tail_head,
    output logic slot_retire,
    output logic busy,

    // Verdict
    input logic                         verdict_valid,
    input logic            [SLOT_W-1:0] verdict_slot,
    input logic                         verdict_legal,
    input hn_fault_field_e              verdict_field,
    // Regions and ranges of the summary go to the scoreboard instead
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_cmd_summary_t              verdict_summary,
    /* verilator lint_on UNUSEDSIGNAL */

    // DMA responses
    input logic               dma_cmd_read_done_valid,
    input hn_dma_rsp_t        dma_cmd_read_done,
    input logic               dma_cmd_write_done_valid,
    input hn_dma_rsp_t        dma_cmd_write_done,
    input logic               dma_cmd_sem_valid,
    input logic        [31:0] dma_cmd_sem_value,

    // Requests to the issue unit
    output logic                        weights_request,
    input  logic                        weights_grant,
    output hn_seq_t                     weights_seq,
    output logic    [   AXI_ADDR_W-1:0] weights_address,
    output logic    [             31:0] weights_bytes,
    output logic                        sem_read_request,
    input  logic                        sem_read_grant,
    output hn_seq_t                     sem_read_seq,
    output logic    [   AXI_ADDR_W-1:0] sem_read_address,
    output logic                        load_request,
    input  logic                        load_grant,
    output hn_seq_t                     load_seq,
    output logic    [       SLOT_W-1:0] load_slot,
    output logic    [$clog2(LOADS)-1:0] load_xfer,
    output logic                        store_request,
    input  logic                        store_grant,
    output hn_seq_t                     store_seq,
    output logic    [       SLOT_W-1:0] store_slot,
    output logic                        signal_request,
    input  logic                        signal_grant,
    output hn_seq_t                     signal_seq,
    output logic    [   AXI_ADDR_W-1:0] signal_address,
    output logic    [             31:0] signal_value,

    // Scoreboard
    output logic                                     sb_insert_valid,
    output logic [       SLOT_W-1:0]                 sb_insert_slot,
    output logic [        SLOTS-1:0][SB_REGIONS-1:0] sb_release,
    output logic [        SLOTS-1:0]                 sb_release_tails,
    output logic                                     sb_load_query_valid,
    output logic [       SLOT_W-1:0]                 sb_load_query_slot,
    output logic [$clog2(LOADS)-1:0]                 sb_load_query_xfer,
    input  logic                                     sb_load_ok,
    input  logic [       SLOT_W-1:0]                 sb_load_ok_slot,
    input  logic [$clog2(LOADS)-1:0]                 sb_load_ok_xfer,
    output logic                                     sb_compute_query_valid,
    output logic [       SLOT_W-1:0]                 sb_compute_query_slot,
    input  logic                                     sb_compute_ok,
    input  logic [       SLOT_W-1:0]                 sb_compute_ok_slot,

    // Configuration
    output logic        config_commit,
    output logic [31:0] config_commit_bytes,
    output logic        config_discard,
    output logic [31:0] config_discard_bytes,
    output logic        feeder_handover,

    // Layer progress
    input logic feeder_cmd_done,
    input logic post_cmd_done,
    input logic psum_cmd_done,

    // Buffer errors charged by their owners
    input logic          [SLOTS-1:0] ecc_fault_set,
    input hn_cmd_fault_t [SLOTS-1:0] ecc_fault,
    input logic          [SLOTS-1:0] ecc_tail_fault_set,
    input hn_cmd_fault_t [SLOTS-1:0] ecc_tail_fault,

    // Records and faults
    output logic               record_valid,
    input  logic               record_ready,
    output hn_cmd_record_req_t record,
    output logic               fault_ready,
    output hn_cmd_record_req_t fault_record,
    input  logic               records_pending,

    // Power and status
    output logic [MESH_DIM*MESH_DIM-1:0] cluster_hold,
    output logic                         layer_active
);

  localparam int LoadW = $clog2(LOADS);

  hn_cmd_slot_state_e [SLOTS-1:0] state_q;
  hn_seq_t [SLOTS-1:0] seq_q;
  logic [SLOTS-1:0][RING_INDEX_W-1:0] ring_index_q;
  logic [SLOTS-1:0] last_q;
  logic [SLOTS-1:0] verdict_done_q;
  logic [SLOTS-1:0] legal_q;
  hn_desc_flags_t [SLOTS-1:0] flags_q;
  logic [SLOTS-1:0][AXI_ADDR_W-1:0] sem_wait_address_q;
  logic [SLOTS-1:0][31:0] sem_wait_value_q;
  logic [SLOTS-1:0][AXI_ADDR_W-1:0] signal_address_q;
  logic [SLOTS-1:0][31:0] signal_value_q;
  logic [SLOTS-1:0] weights_issued_q;
  logic [SLOTS-1:0] weights_pending_q;
  logic [SLOTS-1:0][LOADS-1:0] load_todo_q;
  logic [SLOTS-1:0][LOADS-1:0] load_pending_q;
  logic [SLOTS-1:0] handed_q;
  logic [SLOTS-1:0] feeder_done_q;
  logic [SLOTS-1:0] post_done_q;
  logic [SLOTS-1:0] psum_done_q;
  logic [SLOTS-1:0] fault_q;
  hn_cmd_fault_t [SLOTS-1:0] fault_info_q;
  logic [SLOTS-1:0] fault_set;
  hn_cmd_fault_t [SLOTS-1:0] fault_new;
  logic [SLOTS-1:0] fault_held;
  logic [SLOT_W-1:0] head_q;
  logic [31:0] retired_q;

  // Tail entries
  logic [SLOT_W-1:0] tail_head_q;
  hn_cmd_tail_state_e [SLOTS-1:0] tail_state_q;
  hn_cmd_tail_t [SLOTS-1:0] tail_entry_q;
  logic [SLOTS-1:0] tail_store_issued_q;
  logic [SLOTS-1:0] tail_signal_issued_q;
  logic [SLOTS-1:0] tail_fault_q;
  hn_cmd_tail_fault_t [SLOTS-1:0] tail_fault_info_q;
  logic tail_waiting;
  logic tail_faulted;

  // Age order behind the oldest slot
  function automatic logic [SLOT_W-1:0] age_of(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] head);
    return slot - head;
  endfunction

  logic [SLOTS-1:0] slot_used;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_used[slot] = (state_q[slot] != SLOT_FREE);
      slot_free[slot] = !slot_used[slot];
      slot_fetching[slot] = (state_q[slot] == SLOT_FETCH);
    end
  end

  // A fault blocks its own slot and every younger one, and a held fault every younger one. Every
  // tail entry is older than every slot.
  assign tail_waiting = tail_used[tail_head_q];
  assign tail_faulted = (tail_fault_q & tail_used) != '0;

  always_comb begin
    slot_blocked = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tail_faulted && slot_used[slot]) begin
        slot_blocked[slot] = 1'b1;
      end
      for (int faulted = 0; faulted < SLOTS; faulted++) begin
        if (fault_q[faulted] && slot_used[faulted] && slot_used[slot] && (age_of(
                SLOT_W'(faulted), head_q
            ) <= age_of(
                SLOT_W'(slot), head_q
            ))) begin
          slot_blocked[slot] = 1'b1;
        end
        if (fault_held[faulted] && slot_used[slot] && (age_of(
                SLOT_W'(faulted), head_q
            ) < age_of(
                SLOT_W'(slot), head_q
            ))) begin
          slot_blocked[slot] = 1'b1;
        end
      end
    end
  end

  assign head_slot = head_q;
  assign tail_head = tail_head_q;
  assign busy = (slot_used != '0) || (tail_used != '0);

  // Oldest slot with a property
  function automatic logic [SLOT_W:0] oldest(logic [SLOTS-1:0] match, logic [SLOT_W-1:0] head);
    logic [SLOT_W:0] found;
    found = '0;
    for (int step = SLOTS - 1; step >= 0; step--) begin
      logic [SLOT_W-1:0] slot;
      slot = head + SLOT_W'(step);
      if (match[slot]) begin
        found = {1'b1, slot};
      end
    end
    return found;
  endfunction

  // Route DMA responses to their slots
  logic [SLOT_W-1:0] read_slot;
  logic [SLOT_W-1:0] write_tail;
  logic read_error;
  logic write_error;
  logic write_ecc;
  logic desc_done_event;
  logic desc_error_event;
  logic weight_error_event;
  logic sem_done_event;
  logic weights_done_event;
  logic [LOADS-1:0] load_done_event;
  logic store_done_event;
  logic signal_done_event;
  hn_seq_t [SLOTS-1:0] tail_seq;

  always_comb begin
    for (int tail = 0; tail < SLOTS; tail++) begin
      tail_seq[tail] = tail_entry_q[tail].seq;
    end
  end

  hn_cmd_responses u_responses (
      .fault_active            (fault_active),
      .slot_used               (slot_used),
      .slot_state              (state_q),
      .slot_seq                (seq_q),
      .tail_used               (tail_used),
      .tail_seq                (tail_seq),
      .dma_cmd_read_done_valid (dma_cmd_read_done_valid),
      .dma_cmd_read_done       (dma_cmd_read_done),
      .dma_cmd_write_done_valid(dma_cmd_write_done_valid),
      .dma_cmd_write_done      (dma_cmd_write_done),
      .read_slot               (read_slot),
      .write_tail              (write_tail),
      .read_error              (read_error),
      .write_error             (write_error),
      .write_ecc               (write_ecc),
      .desc_done_event         (desc_done_event),
      .desc_error_event        (desc_error_event),
      .weight_error_event      (weight_error_event),
      .sem_done_event          (sem_done_event),
      .weights_done_event      (weights_done_event),
      .load_done_event         (load_done_event),
      .store_done_event        (store_done_event),
      .signal_done_event       (signal_done_event)
  );

  // Semaphore engine serves the oldest waiting slot
  logic [SLOTS-1:0] sem_waiting;
  logic [SLOT_W:0] sem_candidate;
  logic sem_passed;
  logic [SLOT_W-1:0] sem_slot;
  logic sem_busy;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      sem_waiting[slot] = (state_q[slot] == SLOT_SEM_WAIT);
    end
  end

  assign sem_candidate = oldest(sem_waiting, head_q);

  hn_cmd_sem u_sem (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .candidate_valid  (sem_candidate[SLOT_W]),
      .candidate_slot   (sem_candidate[SLOT_W-1:0]),
      .candidate_blocked(slot_blocked[sem_candidate[SLOT_W-1:0]]),
      .candidate_address(sem_wait_address_q[sem_candidate[SLOT_W-1:0]]),
      .candidate_value  (sem_wait_value_q[sem_candidate[SLOT_W-1:0]]),
      .candidate_seq    (seq_q[sem_candidate[SLOT_W-1:0]]),
      .read_request     (sem_read_request),
      .read_grant       (sem_read_grant),
      .read_seq         (sem_read_seq),
      .read_address     (sem_read_address),
      .read_done        (sem_done_event),
      .dma_cmd_sem_valid(dma_cmd_sem_valid),
      .dma_cmd_sem_value(dma_cmd_sem_value),
      .passed           (sem_passed),
      .slot             (sem_slot),
      .busy             (sem_busy)
  );

  // Weight reads leave in slot order, from the first beat or after the wait
  logic [SLOT_W-1:0] weight_slot_q;
  logic weight_older_legal;
  logic weight_ready;
  logic weight_skip;
  logic weight_sem_clear;
  logic weight_advance;
  logic [SLOTS-1:0] weight_handled_q;

  always_comb begin
    weight_older_legal = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_used[slot] && (age_of(
              SLOT_W'(slot), head_q
          ) < age_of(
              weight_slot_q, head_q
          )) && !(verdict_done_q[slot] && legal_q[slot])) begin
        weight_older_legal = 1'b0;
      end
    end
    weight_sem_clear = !head_flags[weight_slot_q].sem_wait ||
        ((state_q[weight_slot_q] != SLOT_FETCH) && (state_q[weight_slot_q] != SLOT_SEM_WAIT));
    weight_ready = slot_used[weight_slot_q] && head_arrived[weight_slot_q] &&
        !weight_handled_q[weight_slot_q] &&
        !slot_blocked[weight_slot_q] && weight_older_legal && !fault_active &&
        !(verdict_valid && (verdict_slot == weight_slot_q)) &&
        !(verdict_done_q[weight_slot_q] && !legal_q[weight_slot_q]);
    weight_skip = weight_ready && !head_weight_ok[weight_slot_q];
  end

  assign weights_request = weight_ready && head_weight_ok[weight_slot_q] && weight_sem_clear;
  assign weight_advance = weight_skip || (weights_request && weights_grant);
  assign weights_seq = '{
          job: seq_q[weight_slot_q].job,
          desc: {seq_q[weight_slot_q].desc[DESC_SEQ_W-1:PURPOSE_W], READ_WEIGHTS}
      };
  assign weights_address = head_weight_address[weight_slot_q];
  assign weights_bytes = head_weight_bytes[weight_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_slot_q <= '0;
    end else if (clear) begin
      weight_slot_q <= restart_slot;
    end else if (weight_advance) begin
      weight_slot_q <= weight_slot_q + 1'b1;
    end
  end

  // Hold a slot's weights as handled until the slot takes its next descriptor. The pointer
  // wraps to a slot that may still hold a running descriptor, whose stream must not be read again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_handled_q <= '0;
    end else if (clear) begin
      weight_handled_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!head_arrived[slot]) begin
          weight_handled_q[slot] <= 1'b0;
        end else if (weight_advance && (weight_slot_q == SLOT_W'(slot))) begin
          weight_handled_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Loads of the oldest loading slot, one transfer at a time
  logic [SLOTS-1:0] loading;
  logic [SLOT_W:0] load_candidate;
  logic [SLOT_W-1:0] load_slot_now;
  logic [LoadW-1:0] load_xfer_now;
  logic load_active;
  logic load_requested_q;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      loading[slot] = (state_q[slot] == SLOT_LOAD) && !slot_blocked[slot] &&
          (load_todo_q[slot] != '0);
    end
  end

  assign load_candidate = oldest(loading, head_q);
  assign load_slot_now = load_candidate[SLOT_W-1:0];
  assign load_active = load_candidate[SLOT_W] && !fault_active;

  always_comb begin
    load_xfer_now = '0;
    for (int xfer = LOADS - 1; xfer >= 0; xfer--) begin
      if (load_todo_q[load_slot_now][xfer]) begin
        load_xfer_now = LoadW'(xfer);
      end
    end
  end

  assign sb_load_query_valid = load_active;
  assign sb_load_query_slot  = load_slot_now;
  assign sb_load_query_xfer  = load_xfer_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_requested_q <= 1'b0;
    end else if (clear || load_grant) begin
      load_requested_q <= 1'b0;
    end else if (load_active && sb_load_ok && (sb_load_ok_slot == load_slot_now) &&
                 (sb_load_ok_xfer == load_xfer_now)) begin
      load_requested_q <= 1'b1;
    end
  end

  logic [PURPOSE_W-1:0] load_purpose;

  always_comb begin
    case (load_xfer)
      LoadW'(XFER_RESIDUAL): load_purpose = READ_RESIDUAL;
      LoadW'(XFER_PARAM): load_purpose = READ_PARAM;
      default: load_purpose = READ_MAIN;
    endcase
  end

  // Keep a requested load until its grant. The issue unit starts building the transfer from the
  // request and grants it later without looking back, and a younger slot blocked by a fault or an
  // older slot entering its load phase must not take over the grant meanwhile.
  logic [SLOT_W-1:0] load_held_slot_q;
  logic [ LoadW-1:0] load_held_xfer_q;

  always_ff @(posedge clk) begin
    if (!load_requested_q) begin
      load_held_slot_q <= load_slot_now;
      load_held_xfer_q <= load_xfer_now;
    end
  end

  assign load_request = load_requested_q && !fault_active;
  assign load_slot = load_requested_q ? load_held_slot_q : load_slot_now;
  assign load_xfer = load_requested_q ? load_held_xfer_q : load_xfer_now;
  assign load_seq = '{
          job: seq_q[load_slot].job,
          desc: {seq_q[load_slot].desc[DESC_SEQ_W-1:PURPOSE_W], load_purpose}
      };

  // Compute phases start in layer order
  logic [SLOTS-1:0] compute_waiting;
  logic [SLOT_W:0] compute_candidate;
  logic compute_ready;
  logic compute_start;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      compute_waiting[slot] = slot_used[slot] && legal_q[slot] && flags_q[slot].compute &&
          !handed_q[slot];
    end
  end

  assign compute_candidate = oldest(compute_waiting, head_q);
  assign compute_ready = compute_candidate[SLOT_W] &&
      (state_q[compute_candidate[SLOT_W-1:0]] == SLOT_COMPUTE) &&
      !slot_blocked[compute_candidate[SLOT_W-1:0]] && !fault_active;
  assign sb_compute_query_valid = compute_ready;
  assign sb_compute_query_slot = compute_candidate[SLOT_W-1:0];
  assign compute_start = compute_ready && sb_compute_ok &&
      (sb_compute_ok_slot == compute_candidate[SLOT_W-1:0]);
  assign feeder_handover = compute_start;

  // Layer ends, matched to layers in order
  logic [SLOTS-1:0] feeding;
  logic [SLOTS-1:0] draining;
  logic [SLOT_W:0] feeder_target;
  logic [SLOT_W:0] post_target;
  logic feeder_event;
  logic post_event;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      feeding[slot]  = slot_used[slot] && handed_q[slot] && !feeder_done_q[slot];
      draining[slot] = slot_used[slot] && handed_q[slot] && !post_done_q[slot];
    end
  end

  assign feeder_target = oldest(feeding, head_q);
  assign post_target = oldest(draining, head_q);
  assign feeder_event = feeder_cmd_done && feeder_target[SLOT_W] && !fault_active;
  assign post_event = post_cmd_done && post_target[SLOT_W] && !fault_active;

  // The psum unit reports every configuration it took, in order, so its reports follow the
  // committed layers rather than the started ones
  logic [SLOTS-1:0] spilling;
  logic [SLOT_W:0] psum_target;
  logic psum_event;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      spilling[slot] = slot_used[slot] && legal_q[slot] && flags_q[slot].compute &&
          !psum_done_q[slot];
    end
  end

  assign psum_target = oldest(spilling, head_q);
  assign psum_event  = psum_cmd_done && psum_target[SLOT_W] && !fault_active;

  // Move the oldest slot into its tail entry once its layer has drained and the entry is free.
  // The slot is freed in the same cycle, and the entry carries a fault found in that cycle.
  logic handoff;
  hn_cmd_tail_t handoff_entry;

  assign handoff = (state_q[head_q] == SLOT_TAIL) && !slot_blocked[head_q] &&
      (load_pending_q[head_q] == '0) && !weights_pending_q[head_q] && !tail_used[head_q] &&
      !fault_active;
  assign slot_handoff = handoff;

  always_comb begin
    handoff_entry = '0;
    handoff_entry.seq = seq_q[head_q];
    handoff_entry.ring_index = ring_index_q[head_q];
    handoff_entry.last = last_q[head_q];
    handoff_entry.store = flags_q[head_q].store;
    handoff_entry.sem_signal = flags_q[head_q].sem_signal;
    handoff_entry.record = flags_q[head_q].record;
    handoff_entry.signal_address = signal_address_q[head_q];
    handoff_entry.signal_value = signal_value_q[head_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (clear) begin
      head_q <= restart_slot;
    end else if (handoff) begin
      head_q <= head_q + 1'b1;
    end
  end

  // Stores and semaphore writes of the oldest tail entry only. Every older access has ended and
  // the descriptor's own earlier phases were released before its handoff, so a store needs no
  // scoreboard query. Both also wait until every older record has been answered, because software
  // may free a record only after reading that descriptor's output.
  logic head_storing;
  logic store_requested_q;
  logic head_signalling;
  // The store and signal flags drive the tail entry's own sequence
  /* verilator lint_off UNUSEDSIGNAL */
  hn_cmd_tail_t tail_head_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tail_head_entry = tail_entry_q[tail_head_q];
  assign head_storing = (tail_state_q[tail_head_q] == TAIL_STORE) && !tail_fault_q[tail_head_q] &&
      !tail_store_issued_q[tail_head_q] && !fault_active && !records_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_requested_q <= 1'b0;
    end else if (clear || store_grant) begin
      store_requested_q <= 1'b0;
    end else if (head_storing) begin
      store_requested_q <= 1'b1;
    end
  end

  // Keep a requested store until its grant, like a load
  assign store_request = store_requested_q && !fault_active;
  assign store_seq = '{
          job: tail_head_entry.seq.job,
          desc: {tail_head_entry.seq.desc[DESC_SEQ_W-1:PURPOSE_W], WRITE_STORE}
      };
  assign store_slot = tail_head_q;

  assign head_signalling = (tail_state_q[tail_head_q] == TAIL_SIGNAL) &&
      !tail_fault_q[tail_head_q] && !tail_signal_issued_q[tail_head_q] && !fault_active &&
      !records_pending;
  assign signal_request = head_signalling;
  assign signal_seq = '{
          job: tail_head_entry.seq.job,
          desc: {tail_head_entry.seq.desc[DESC_SEQ_W-1:PURPOSE_W], WRITE_SIGNAL}
      };
  assign signal_address = tail_head_entry.signal_address;
  assign signal_value = tail_head_entry.signal_value;

  // Retire the oldest tail entry with its record
  logic retire_ready;
  logic retire_needs_record;
  logic retire;

  assign retire_needs_record = tail_head_entry.record || tail_head_entry.last;
  assign retire_ready = (tail_state_q[tail_head_q] == TAIL_RETIRE) && !tail_fault_q[tail_head_q] &&
      !fault_active;
  assign retire = retire_ready && (!retire_needs_record || record_ready);
  assign slot_retire = retire;
  assign record_valid = retire_ready && retire_needs_record;
  assign job_retire = retire && tail_head_entry.last;

  always_comb begin
    record = '0;
    record.kind = RECORD_COMPLETION;
    record.code = FAULT_NONE;
    record.job = tail_head_entry.seq.job;
    record.ring_index = tail_head_entry.ring_index;
    record.descriptors = retired_q + 1'b1;
    record.seq = tail_head_entry.seq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else if (job_retire || clear) begin
      retired_q <= '0;
    end else if (retire) begin
      retired_q <= retired_q + 1'b1;
    end
  end

  // Fault of the oldest descriptor starts the drain: the oldest tail entry, or the oldest slot
  // when no tail entry is in use
  assign fault_ready = !fault_active &&
      (tail_waiting ? tail_fault_q[tail_head_q] : (fault_q[head_q] && slot_used[head_q]));

  always_comb begin
    fault_record = '0;
    fault_record.kind = RECORD_FAULT;
    fault_record.descriptors = retired_q;
    if (tail_waiting) begin
      fault_record.code = tail_fault_info_q[tail_head_q].code;
      fault_record.job = tail_head_entry.seq.job;
      fault_record.ring_index = tail_head_entry.ring_index;
      fault_record.detail = tail_fault_info_q[tail_head_q].detail;
      fault_record.detail_hi = 32'(tail_fault_info_q[tail_head_q].detail_hi);
      fault_record.seq = tail_head_entry.seq;
    end else begin
      fault_record.code = fault_info_q[head_q].code;
      fault_record.job = seq_q[head_q].job;
      fault_record.ring_index = ring_index_q[head_q];
      fault_record.detail = fault_info_q[head_q].detail;
      fault_record.detail_hi = fault_info_q[head_q].detail_hi;
      fault_record.seq = seq_q[head_q];
    end
  end

  // Abort charges the oldest unretired descriptor of the active job. While the oldest tail entry
  // retires, the abort falls on the descriptor behind it, because a fault written into the entry
  // that the retire frees would be lost. Past a job's last descriptor it waits for the next job.
  logic abort_pending_q;
  logic abort_apply;
  logic abort_due;
  logic abort_on_tail;
  logic abort_on_slot;
  logic [SLOT_W-1:0] abort_tail;
  logic [SLOT_W-1:0] tail_next;

  assign abort_due = abort_pending_q && !fault_active;
  assign tail_next = tail_head_q + 1'b1;

  // Choose the abort's entry
  always_comb begin
    abort_on_tail = 1'b0;
    abort_on_slot = 1'b0;
    abort_tail = tail_head_q;
    if (!tail_waiting) begin
      abort_on_slot = slot_used[head_q];
    end else if (!retire) begin
      abort_on_tail = 1'b1;
    end else if (!tail_head_entry.last) begin
      if (tail_used[tail_next]) begin
        abort_on_tail = 1'b1;
        abort_tail = tail_next;
      end else begin
        abort_on_slot = slot_used[head_q];
      end
    end
  end

  assign abort_apply = abort_due && (abort_on_tail || abort_on_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= 1'b0;
    end else if (clear || abort_apply || !job_valid) begin
      abort_pending_q <= 1'b0;
    end else if (abort && !fault_active) begin
      abort_pending_q <= 1'b1;
    end
  end

  // Insert and commit a legal descriptor that no fault blocks
  logic verdict_accept;

  assign verdict_accept = verdict_valid && verdict_legal && !slot_blocked[verdict_slot] &&
      !fault_held[verdict_slot] && !fault_active;
  assign sb_insert_valid = verdict_accept;
  assign sb_insert_slot = verdict_slot;
  assign config_commit = verdict_accept && verdict_summary.flags.compute;
  assign config_commit_bytes = head_weight_bytes[verdict_slot];
  assign config_discard = verdict_valid && !verdict_legal && weights_issued_q[verdict_slot] &&
      !fault_active;
  assign config_discard_bytes = head_weight_bytes[verdict_slot];

  // Releases by last access
  always_comb begin
    sb_release = '0;
    for (int xfer = 0; xfer < LOADS; xfer++) begin
      if (load_done_event[xfer]) begin
        sb_release[read_slot][SB_LOAD_INPUT+xfer] = 1'b1;
      end
    end
    if (feeder_event) begin
      sb_release[feeder_target[SLOT_W-1:0]][SB_COMPUTE_INPUT] = 1'b1;
    end
    if (post_event) begin
      sb_release[post_target[SLOT_W-1:0]][SB_COMPUTE_RESIDUAL] = 1'b1;
      sb_release[post_target[SLOT_W-1:0]][SB_COMPUTE_PARAM] = 1'b1;
      sb_release[post_target[SLOT_W-1:0]][SB_COMPUTE_OUTPUT] = 1'b1;
    end
    if (psum_event) begin
      sb_release[psum_target[SLOT_W-1:0]][SB_COMPUTE_SPILL] = 1'b1;
    end
  end

  // The store's region and memory range are released together at its last write response
  always_comb begin
    sb_release_tails = '0;
    if (store_done_event) begin
      sb_release_tails[write_tail] = 1'b1;
    end
  end

  // Phase sequence and progress of every slot
  hn_cmd_slots #(
      .MESH_DIM(MESH_DIM)
  ) u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .fault_active      (fault_active),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_seq         (alloc_seq),
      .alloc_ring_index  (alloc_ring_index),
      .alloc_last        (alloc_last),
      .verdict_valid     (verdict_valid),
      .verdict_slot      (verdict_slot),
      .verdict_accept    (verdict_accept),
      .verdict_summary   (verdict_summary),
      .head_q            (head_q),
      .slot_used         (slot_used),
      .slot_blocked      (slot_blocked),
      .desc_done_event   (desc_done_event),
      .desc_error_event  (desc_error_event),
      .weight_error_event(weight_error_event),
      .weights_done_event(weights_done_event),
      .load_done_event   (load_done_event),
      .read_slot         (read_slot),
      .sem_passed        (sem_passed),
      .sem_slot          (sem_slot),
      .weights_issue     (weights_request && weights_grant),
      .weight_slot       (weight_slot_q),
      .load_grant        (load_grant),
      .load_slot         (load_slot),
      .load_xfer         (load_xfer),
      .compute_start     (compute_start),
      .compute_slot      (compute_candidate[SLOT_W-1:0]),
      .feeder_event      (feeder_event),
      .feeder_slot       (feeder_target[SLOT_W-1:0]),
      .post_event        (post_event),
      .post_slot         (post_target[SLOT_W-1:0]),
      .psum_event        (psum_event),
      .psum_slot         (psum_target[SLOT_W-1:0]),
      .handoff           (handoff),
      .abort_apply       (abort_due && abort_on_slot),
      .verdict_legal     (verdict_legal),
      .verdict_field     (verdict_field),
      .read_error        (read_error),
      .read_resp         (dma_cmd_read_done.resp),
      .read_address      (dma_cmd_read_done.address),
      .ecc_fault_set     (ecc_fault_set),
      .ecc_fault         (ecc_fault),
      .state_q           (state_q),
      .seq_q             (seq_q),
      .ring_index_q      (ring_index_q),
      .last_q            (last_q),
      .flags_q           (flags_q),
      .sem_wait_address_q(sem_wait_address_q),
      .sem_wait_value_q  (sem_wait_value_q),
      .signal_address_q  (signal_address_q),
      .signal_value_q    (signal_value_q),
      .verdict_done_q    (verdict_done_q),
      .legal_q           (legal_q),
      .weights_issued_q  (weights_issued_q),
      .weights_pending_q (weights_pending_q),
      .load_todo_q       (load_todo_q),
      .load_pending_q    (load_pending_q),
      .handed_q          (handed_q),
      .feeder_done_q     (feeder_done_q),
      .post_done_q       (post_done_q),
      .psum_done_q       (psum_done_q),
      .fault_q           (fault_q),
      .fault_info_q      (fault_info_q),
      .fault_set         (fault_set),
      .fault_new         (fault_new),
      .fault_held        (fault_held),
      .cluster_hold      (cluster_hold),
      .layer_active      (layer_active)
  );

  // Store, semaphore write, record and fault of every drained descriptor
  hn_cmd_tails u_tails (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .fault_active      (fault_active),
      .restart_slot      (restart_slot),
      .handoff           (handoff),
      .handoff_slot      (head_q),
      .handoff_entry     (handoff_entry),
      .handoff_fault     (fault_set[head_q]),
      .handoff_fault_info(fault_new[head_q]),
      .store_grant       (store_grant),
      .signal_grant      (signal_grant),
      .store_done_event  (store_done_event),
      .signal_done_event (signal_done_event),
      .write_tail        (write_tail),
      .retire            (retire),
      .abort_apply       (abort_due && abort_on_tail),
      .abort_tail        (abort_tail),
      .write_error       (write_error),
      .write_resp        (dma_cmd_write_done.resp),
      .write_address     (dma_cmd_write_done.address),
      .write_ecc         (write_ecc),
      .write_ecc_location(dma_cmd_write_done.ecc_location),
      .ecc_fault_set     (ecc_tail_fault_set),
      .ecc_fault         (ecc_tail_fault),
      .head_q            (tail_head_q),
      .used              (tail_used),
      .state_q           (tail_state_q),
      .entry_q           (tail_entry_q),
      .store_issued_q    (tail_store_issued_q),
      .signal_issued_q   (tail_signal_issued_q),
      .fault_q           (tail_fault_q),
      .fault_info_q      (tail_fault_info_q)
  );

  logic unused_signals;
  assign unused_signals = sem_busy;

endmodule
