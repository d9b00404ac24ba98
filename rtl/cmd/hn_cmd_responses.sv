// DMA response routing

module hn_cmd_responses
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                           fault_active,
    input logic               [SLOTS-1:0] slot_used,
    input hn_cmd_slot_state_e [SLOTS-1:0] slot_state,
    input hn_seq_t            [SLOTS-1:0] slot_seq,
    input logic               [SLOTS-1:0] tail_used,
    input hn_seq_t            [SLOTS-1:0] tail_seq,

    // The address and the response code are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        dma_cmd_read_done_valid,
    input hn_dma_rsp_t dma_cmd_read_done,
    input logic        dma_cmd_write_done_valid,
    input hn_dma_rsp_t dma_cmd_write_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [SLOT_W-1:0] read_slot,
    output logic [SLOT_W-1:0] write_tail,
    output logic              read_error,
    output logic              write_error,
    output logic              write_ecc,
    output logic              desc_done_event,
    output logic              desc_error_event,
    output logic              weight_error_event,
    output logic              sem_done_event,
    output logic              weights_done_event,
    output logic [ LOADS-1:0] load_done_event,
    output logic              store_done_event,
    output logic              signal_done_event
);

  logic [PURPOSE_W-1:0] read_purpose;
  logic read_match;
  logic [PURPOSE_W-1:0] write_purpose;
  logic write_match;

  // Match each read response to the descriptor that still owns its slot, and each store or
  // semaphore write response to the descriptor in its tail entry
  assign read_slot = dma_cmd_read_done.seq.desc[PURPOSE_W+:SLOT_W];
  assign read_purpose = dma_cmd_read_done.seq.desc[PURPOSE_W-1:0];
  assign read_match = dma_cmd_read_done_valid && !fault_active && slot_used[read_slot] &&
      (dma_cmd_read_done.seq.job == slot_seq[read_slot].job) &&
      (dma_cmd_read_done.seq.desc[DESC_SEQ_W-1:PURPOSE_W] ==
       slot_seq[read_slot].desc[DESC_SEQ_W-1:PURPOSE_W]);
  assign write_tail = dma_cmd_write_done.seq.desc[PURPOSE_W+:SLOT_W];
  assign write_purpose = dma_cmd_write_done.seq.desc[PURPOSE_W-1:0];
  assign write_match = dma_cmd_write_done_valid && !fault_active && tail_used[write_tail] &&
      ((write_purpose == WRITE_STORE) || (write_purpose == WRITE_SIGNAL)) &&
      (dma_cmd_write_done.seq.job == tail_seq[write_tail].job) &&
      (dma_cmd_write_done.seq.desc[DESC_SEQ_W-1:PURPOSE_W] ==
       tail_seq[write_tail].desc[DESC_SEQ_W-1:PURPOSE_W]);

  // Name the event of each response
  always_comb begin
    read_error = read_match && dma_cmd_read_done.error;
    // An uncorrectable word read for a store takes precedence over the burst's response
    write_ecc = write_match && dma_cmd_write_done.ecc_error;
    write_error = write_match && (dma_cmd_write_done.error || dma_cmd_write_done.ecc_error);
    desc_done_event = read_match && !read_error && (read_purpose == READ_MAIN) &&
        (slot_state[read_slot] == SLOT_FETCH);
    desc_error_event = read_error && (read_purpose == READ_MAIN) &&
        (slot_state[read_slot] == SLOT_FETCH);
    weight_error_event = read_error && (read_purpose == READ_WEIGHTS);
    sem_done_event = read_match && !read_error && (read_purpose == READ_MAIN) &&
        (slot_state[read_slot] == SLOT_SEM_WAIT);
    weights_done_event = read_match && !read_error && (read_purpose == READ_WEIGHTS);
    load_done_event = '0;
    load_done_event[XFER_INPUT] = read_match && !read_error && (read_purpose == READ_MAIN) &&
        (slot_state[read_slot] != SLOT_FETCH) && (slot_state[read_slot] != SLOT_SEM_WAIT);
    load_done_event[XFER_RESIDUAL] = read_match && !read_error && (read_purpose == READ_RESIDUAL);
    load_done_event[XFER_PARAM] = read_match && !read_error && (read_purpose == READ_PARAM);
    store_done_event = write_match && !write_error && (write_purpose == WRITE_STORE);
    signal_done_event = write_match && !write_error && (write_purpose == WRITE_SIGNAL);
  end

endmodule
