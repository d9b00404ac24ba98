// Formal harness of the DMA slot table

module hn_formal_dma_slots
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic clk,
    input hn_seq_t track_seq_in,
    input logic cmd_valid,
    input hn_dma_read_cmd_t cmd,
    input logic cancel_valid,
    input hn_seq_t cancel_seq,
    input logic take_ready,
    input hn_dma_read_slot_t take_info,
    input logic [1:0] count_valid,
    input logic [1:0][DMA_READ_SLOT_W-1:0] count_slot,
    input logic [1:0] retire_valid,
    input logic [1:0][DMA_READ_SLOT_W-1:0] retire_slot,
    input logic [1:0] issued_valid,
    input logic [1:0][DMA_READ_SLOT_W-1:0] issued_slot,
    input logic error_valid,
    input logic [DMA_READ_SLOT_W-1:0] error_slot,
    input axi_resp_e error_resp,
    input logic [AXI_ADDR_W-1:0] error_address
);

  localparam int Slots = DMA_READ_SLOTS;
  localparam int SlotW = DMA_READ_SLOT_W;
  localparam int PendingW = DMA_PENDING_W;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Take the symbolic sequence number of the tracked command in reset
  hn_seq_t track_seq_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_seq_c <= track_seq_in;
    end
  end

  // Design under proof
  logic cmd_ready;
  hn_dma_read_cmd_t command;
  logic take;
  logic [SlotW-1:0] take_slot;
  hn_dma_read_slot_t [Slots-1:0] slot_info;
  hn_seq_t [Slots-1:0] slot_seq;
  logic [Slots-1:0] slot_cancelled;
  logic done_valid;
  hn_dma_rsp_t done;
  logic active;
  logic idle;

  hn_dma_slots #(
      .CMD_T    (hn_dma_read_cmd_t),
      .INFO_T   (hn_dma_read_slot_t),
      .SLOTS    (Slots),
      .SLOT_W   (SlotW),
      .PENDING_W(PendingW)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .cancel_valid  (cancel_valid),
      .cancel_seq    (cancel_seq),
      .command       (command),
      .take_ready    (take_ready),
      .take          (take),
      .take_slot     (take_slot),
      .take_info     (take_info),
      .count_valid   (count_valid),
      .count_slot    (count_slot),
      .retire_valid  (retire_valid),
      .retire_slot   (retire_slot),
      .issued_valid  (issued_valid),
      .issued_slot   (issued_slot),
      .error_valid   (error_valid),
      .error_slot    (error_slot),
      .error_resp    (error_resp),
      .error_address (error_address),
      .slot_info     (slot_info),
      .slot_seq      (slot_seq),
      .slot_cancelled(slot_cancelled),
      .done_valid    (done_valid),
      .done          (done),
      .active        (active),
      .idle          (idle)
  );

  // Tracked command: the only one ever accepted with the tracked sequence number
  logic accepted_q;
  logic live_q;
  logic ended_q;
  logic [SlotW-1:0] slot_q;
  logic [PendingW-1:0] pending_q;
  logic issued_q;
  logic tracked_take;
  logic [1:0] count_hit;
  logic [1:0] retire_hit;
  logic [1:0] issued_hit;

  assign tracked_take = take && (command.seq == track_seq_c) && accepted_q && !live_q && !ended_q;

  always_comb begin
    for (int source = 0; source < 2; source++) begin
      count_hit[source]  = live_q && count_valid[source] && (count_slot[source] == slot_q);
      retire_hit[source] = live_q && retire_valid[source] && (retire_slot[source] == slot_q);
      issued_hit[source] = live_q && issued_valid[source] && (issued_slot[source] == slot_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
      live_q <= 1'b0;
      ended_q <= 1'b0;
      slot_q <= '0;
      pending_q <= '0;
      issued_q <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready && (cmd.seq == track_seq_c)) begin
        accepted_q <= 1'b1;
      end
      if (tracked_take) begin
        live_q <= 1'b1;
        slot_q <= take_slot;
        pending_q <= '0;
        issued_q <= 1'b0;
      end else if (live_q) begin
        pending_q <= pending_q + PendingW'(count_hit[0]) + PendingW'(count_hit[1])
            - PendingW'(retire_hit[0]) - PendingW'(retire_hit[1]);
        if (issued_hit != '0) begin
          issued_q <= 1'b1;
        end
        if ((done_valid && (done.seq == track_seq_c)) || (take && (take_slot == slot_q))) begin
          live_q  <= 1'b0;
          ended_q <= 1'b1;
        end
      end
    end
  end

  // Item events of the walker and the response path, as the slot checker asserts them
  always_comb begin
    assume (!(cmd_valid && cmd_ready && (cmd.seq == track_seq_c) && accepted_q));
    for (int source = 0; source < 2; source++) begin
      if (count_valid[source]) begin
        assume (u_slots.slot_busy_q[count_slot[source]]);
        assume (!u_slots.slot_issued_q[count_slot[source]]);
        assume (!(take && (take_slot == count_slot[source])));
      end
      if (issued_valid[source]) begin
        assume (u_slots.slot_busy_q[issued_slot[source]]);
        assume (!u_slots.slot_issued_q[issued_slot[source]]);
        assume (!(take && (take_slot == issued_slot[source])));
      end
      if (retire_valid[source]) begin
        assume (u_slots.slot_busy_q[retire_slot[source]]);
        assume (!(take && (take_slot == retire_slot[source])));
      end
    end
    assume (!((count_valid == 2'b11) && (count_slot[0] == count_slot[1])));
    assume (!((issued_valid == 2'b11) && (issued_slot[0] == issued_slot[1])));
    assume (!((retire_valid == 2'b11) && (retire_slot[0] == retire_slot[1])));
    for (int slot = 0; slot < Slots; slot++) begin
      logic [1:0] retires;
      logic [1:0] counts;
      for (int source = 0; source < 2; source++) begin
        retires[source] = retire_valid[source] && (retire_slot[source] == SlotW'(slot));
        counts[source]  = count_valid[source] && (count_slot[source] == SlotW'(slot));
      end
      if (retires != '0) begin
        assume (u_slots.slot_pending_q[slot] != '0);
      end
      if (counts != '0) begin
        assume (u_slots.slot_pending_q[slot] != '1);
      end
    end
  end

  // A slot holds one command until that command's own items have all retired, its answer
  // carries its own sequence number and comes once, and no other slot's retire moves its count
  logic complete;

  assign complete = issued_q && (pending_q == '0);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (live_q) begin
        assert (!(take && (take_slot == slot_q)) || complete);
        assert (!(done_valid && (done.seq == track_seq_c)) || complete);
        assert (slot_seq[slot_q] == track_seq_c);
        assert (u_slots.slot_pending_q[slot_q] == pending_q);
      end
      if (ended_q || !accepted_q) begin
        assert (!(done_valid && (done.seq == track_seq_c)));
      end
    end
  end

  // Strengthening invariants, so that the assertions above are inductive
  logic invariant_ok;

  always_comb begin
    invariant_ok = 1'b1;
    if (u_slots.command_valid_q && (u_slots.command_q.seq == track_seq_c)) begin
      invariant_ok &= accepted_q && !live_q && !ended_q;
    end
    if (live_q || ended_q) begin
      invariant_ok &= accepted_q;
    end
    invariant_ok &= !(live_q && ended_q);
    for (int slot = 0; slot < Slots; slot++) begin
      if (!u_slots.slot_busy_q[slot]) begin
        invariant_ok &= (u_slots.slot_pending_q[slot] == '0);
      end
      if (u_slots.slot_busy_q[slot] && (u_slots.slot_seq_q[slot] == track_seq_c)) begin
        invariant_ok &= live_q && (slot_q == SlotW'(slot));
      end
    end
    if (live_q) begin
      invariant_ok &= (u_slots.slot_seq_q[slot_q] == track_seq_c);
      invariant_ok &= (u_slots.slot_pending_q[slot_q] == pending_q);
      if (u_slots.slot_busy_q[slot_q]) begin
        invariant_ok &= (u_slots.slot_issued_q[slot_q] == issued_q);
      end else begin
        invariant_ok &= complete;
      end
    end
    if (done_valid && (done.seq == track_seq_c)) begin
      invariant_ok &= live_q && !u_slots.slot_busy_q[slot_q];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (invariant_ok);
    end
  end

endmodule
