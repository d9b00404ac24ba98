// DMA command intake and slot table

module hn_dma_slots
  import hn_pkg::*;
  import hn_dma_pkg::*;
#(
    parameter type CMD_T = hn_dma_read_cmd_t,
    parameter type INFO_T = hn_region_t,
    parameter int SLOTS = 4,
    parameter int SLOT_W = 2,
    parameter int PENDING_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Command intake
    input  logic    cmd_valid,
    output logic    cmd_ready,
    input  CMD_T    cmd,
    input  logic    cancel_valid,
    input  hn_seq_t cancel_seq,
    output CMD_T    command,

    // Hand the held command to the walker
    input  logic               take_ready,
    output logic               take,
    output logic  [SLOT_W-1:0] take_slot,
    input  INFO_T              take_info,

    // Item accounting
    input logic [1:0]             count_valid,
    input logic [1:0][SLOT_W-1:0] count_slot,
    input logic [1:0]             retire_valid,
    input logic [1:0][SLOT_W-1:0] retire_slot,
    input logic [1:0]             issued_valid,
    input logic [1:0][SLOT_W-1:0] issued_slot,

    // First error of a slot
    input logic                       error_valid,
    input logic      [    SLOT_W-1:0] error_slot,
    input axi_resp_e                  error_resp,
    input logic      [AXI_ADDR_W-1:0] error_address,

    // Uncorrectable buffer words of a slot, from the write engine only. The defaults hold the
    // inputs low where an instance leaves them open, as the formal harness does.
    input logic                         ecc_valid = 1'b0,
    input logic            [SLOT_W-1:0] ecc_slot = '0,
    input hn_gb_location_t              ecc_location = '0,

    // Slot table
    output INFO_T   [SLOTS-1:0] slot_info,
    output hn_seq_t [SLOTS-1:0] slot_seq,
    output logic    [SLOTS-1:0] slot_cancelled,

    // Responses
    output logic        done_valid,
    output hn_dma_rsp_t done,
    output logic        active,
    output logic        idle
);

  logic            [ SLOTS-1:0]                 slot_busy_q;
  hn_seq_t         [ SLOTS-1:0]                 slot_seq_q;
  INFO_T           [ SLOTS-1:0]                 slot_info_q;
  logic            [ SLOTS-1:0]                 slot_cancelled_q;
  logic            [ SLOTS-1:0]                 slot_issued_q;
  logic            [ SLOTS-1:0][ PENDING_W-1:0] slot_pending_q;
  logic            [ SLOTS-1:0]                 slot_error_q;
  axi_resp_e       [ SLOTS-1:0]                 slot_resp_q;
  logic            [ SLOTS-1:0][AXI_ADDR_W-1:0] slot_address_q;
  logic            [ SLOTS-1:0]                 slot_ecc_q;
  hn_gb_location_t [ SLOTS-1:0]                 slot_ecc_location_q;

  logic                                         active_q;
  logic                                         command_valid_q;
  logic                                         command_cancelled_q;
  logic                                         command_drop;
  CMD_T                                         command_q;
  logic            [ SLOTS-1:0]                 slot_free;
  logic            [ SLOTS-1:0]                 slot_alloc_onehot;
  logic            [ SLOTS-1:0]                 slot_closing;
  logic            [ SLOTS-1:0]                 slot_close_onehot;
  logic            [SLOT_W-1:0]                 slot_close;
  logic                                         close_valid;

  // Pick the lowest free slot
  assign slot_free = ~slot_busy_q;
  assign slot_alloc_onehot = slot_free & (~slot_free + 1'b1);

  always_comb begin
    take_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_alloc_onehot[slot]) begin
        take_slot = SLOT_W'(slot);
      end
    end
  end

  // Accept nothing until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Hold each command one cycle so its walk shape is computed from a register
  assign command_drop = command_valid_q & command_cancelled_q;
  assign take = command_valid_q & ~command_cancelled_q & take_ready & (slot_free != '0);
  assign cmd_ready = active_q & (~command_valid_q | take | command_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q     <= 1'b0;
      command_cancelled_q <= 1'b0;
    end else if (cmd_ready) begin
      command_valid_q     <= cmd_valid;
      command_cancelled_q <= cancel_valid && seq_cancelled(cmd.seq, cancel_seq);
    end else if (cancel_valid && seq_cancelled(command_q.seq, cancel_seq)) begin
      command_cancelled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_ready && cmd_valid) begin
      command_q <= cmd;
    end
  end

  assign command = command_q;

  // Close the lowest slot whose last item is issued and whose items have all retired
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_closing[slot] = slot_busy_q[slot] && slot_issued_q[slot] && (slot_pending_q[slot] == '0);
    end
  end

  assign slot_close_onehot = slot_closing & (~slot_closing + 1'b1);
  assign close_valid = slot_closing != '0;

  always_comb begin
    slot_close = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_close_onehot[slot]) begin
        slot_close = SLOT_W'(slot);
      end
    end
  end

  // Update slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q      <= '0;
      slot_cancelled_q <= '0;
      slot_issued_q    <= '0;
      slot_pending_q   <= '0;
      slot_error_q     <= '0;
      slot_ecc_q       <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [PENDING_W-1:0] pending;
        pending = slot_pending_q[slot];
        for (int source = 0; source < 2; source++) begin
          if (count_valid[source] && count_slot[source] == SLOT_W'(slot)) begin
            pending = pending + 1'b1;
          end
          if (retire_valid[source] && retire_slot[source] == SLOT_W'(slot)) begin
            pending = pending - 1'b1;
          end
        end
        slot_pending_q[slot] <= pending;

        if (take && take_slot == SLOT_W'(slot)) begin
          slot_busy_q[slot]      <= 1'b1;
          slot_cancelled_q[slot] <= cancel_valid && seq_cancelled(command_q.seq, cancel_seq);
          slot_issued_q[slot]    <= 1'b0;
          slot_error_q[slot]     <= 1'b0;
          slot_ecc_q[slot]       <= 1'b0;
        end else begin
          if (close_valid && slot_close == SLOT_W'(slot)) begin
            slot_busy_q[slot] <= 1'b0;
          end
          if (cancel_valid && slot_busy_q[slot] && seq_cancelled(
                  slot_seq_q[slot], cancel_seq
              )) begin
            slot_cancelled_q[slot] <= 1'b1;
          end
          for (int source = 0; source < 2; source++) begin
            if (issued_valid[source] && issued_slot[source] == SLOT_W'(slot)) begin
              slot_issued_q[slot] <= 1'b1;
            end
          end
          if (error_valid && error_slot == SLOT_W'(slot) && !slot_error_q[slot]) begin
            slot_error_q[slot] <= 1'b1;
          end
          if (ecc_valid && ecc_slot == SLOT_W'(slot)) begin
            slot_ecc_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (take && take_slot == SLOT_W'(slot)) begin
        slot_seq_q[slot]     <= command_q.seq;
        slot_info_q[slot]    <= take_info;
        slot_resp_q[slot]    <= AXI_RESP_OKAY;
        slot_address_q[slot] <= '0;
      end else if (error_valid && error_slot == SLOT_W'(slot) && !slot_error_q[slot]) begin
        slot_resp_q[slot]    <= error_resp;
        slot_address_q[slot] <= error_address;
      end
    end

    always_ff @(posedge clk) begin
      if (ecc_valid && ecc_slot == SLOT_W'(slot) && !slot_ecc_q[slot]) begin
        slot_ecc_location_q[slot] <= ecc_location;
      end
    end
  end

  assign slot_info = slot_info_q;
  assign slot_seq = slot_seq_q;
  assign slot_cancelled = slot_cancelled_q;

  // Send one response per closed slot that was not cancelled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= close_valid && !slot_cancelled_q[slot_close];
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid) begin
      done.error        <= slot_error_q[slot_close];
      done.resp         <= slot_resp_q[slot_close];
      done.seq          <= slot_seq_q[slot_close];
      done.address      <= slot_address_q[slot_close];
      done.ecc_error    <= slot_ecc_q[slot_close];
      done.ecc_location <= slot_ecc_q[slot_close] ? slot_ecc_location_q[slot_close] : '0;
    end
  end

  assign active = active_q;
  assign idle   = (slot_busy_q == '0) && !command_valid_q;

endmodule
