// DMA slot table checker bind

bind hn_dma_slots hn_dma_slots_checker #(
    .SLOTS    (SLOTS),
    .SLOT_W   (SLOT_W),
    .PENDING_W(PENDING_W)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_valid          (cmd_valid),
    .cmd_ready          (cmd_ready),
    .take               (take),
    .take_slot          (take_slot),
    .count_valid        (count_valid),
    .count_slot         (count_slot),
    .retire_valid       (retire_valid),
    .retire_slot        (retire_slot),
    .issued_valid       (issued_valid),
    .issued_slot        (issued_slot),
    .done_valid         (done_valid),
    .idle               (idle),
    .slot_busy_q        (slot_busy_q),
    .slot_issued_q      (slot_issued_q),
    .slot_cancelled_q   (slot_cancelled_q),
    .slot_pending_q     (slot_pending_q),
    .command_valid_q    (command_valid_q),
    .command_cancelled_q(command_cancelled_q),
    .close_valid        (close_valid),
    .slot_close         (slot_close),
    .slot_seq_q         (slot_seq_q),
    .done_seq           (done.seq),
    .ecc_valid          (ecc_valid),
    .ecc_slot           (ecc_slot),
    .ecc_location       (ecc_location),
    .done_ecc_error     (done.ecc_error),
    .done_ecc_location  (done.ecc_location)
);
