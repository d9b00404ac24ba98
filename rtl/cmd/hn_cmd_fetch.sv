// Descriptor fetch and descriptor store

module hn_cmd_fetch
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Job and ring
    input  logic [  AXI_ADDR_W-1:0] ring_base,
    input  logic [RING_INDEX_W-1:0] ring_size,
    input  logic                    ring_enable,
    input  logic                    job_valid,
    input  logic [   JOB_SEQ_W-1:0] job_seq,
    input  logic [RING_INDEX_W-1:0] ring_head,
    input  logic [RING_INDEX_W-1:0] job_end,
    input  logic                    job_fetch_done,
    input  logic                    fetch_block,
    output logic                    fetch_advance,

    // Slot allocation
    input  logic    [       SLOTS-1:0] slot_free,
    output logic                       alloc_valid,
    output logic    [      SLOT_W-1:0] alloc_slot,
    output hn_seq_t                    alloc_seq,
    output logic    [RING_INDEX_W-1:0] alloc_ring_index,
    output logic                       alloc_last,

    // Descriptor read request to the issue unit
    output logic                     read_request,
    input  logic                     read_grant,
    output hn_seq_t                  read_seq,
    output logic    [AXI_ADDR_W-1:0] read_address,

    // Descriptor beats
    input logic                      dma_cmd_desc_valid,
    input hn_desc_beat_t             dma_cmd_desc_beat,
    input logic          [SLOTS-1:0] slot_fetching,

    // Arrived beats and the first beat of every slot
    output logic [SLOTS-1:0][DESC_BEATS-1:0] beat_arrived,
    output logic [SLOTS-1:0] head_arrived,
    output hn_desc_flags_t [SLOTS-1:0] head_flags,
    output logic [SLOTS-1:0][AXI_ADDR_W-1:0] head_weight_address,
    output logic [SLOTS-1:0][31:0] head_weight_bytes,
    output logic [SLOTS-1:0] head_weight_ok,

    // Descriptor store reads: the issue unit first, then the decoder
    input  logic                       issue_read_valid,
    input  logic [DESC_RAM_ADDR_W-1:0] issue_read_addr,
    input  logic                       issue_read_parity,
    output logic                       issue_read_grant,
    input  logic                       decode_read_valid,
    input  logic [DESC_RAM_ADDR_W-1:0] decode_read_addr,
    output logic                       decode_read_grant,
    output logic                       ram_data_valid,
    output logic                       ram_data_for_issue,
    output logic [     AXI_DATA_W-1:0] ram_data
);

  localparam int DescAlign = $clog2(DESC_BYTES);

  logic [DESC_NUMBER_W-1:0] number_q;
  logic [SLOTS-1:0][DESC_NUMBER_W-1:0] slot_number_q;
  logic [RING_INDEX_W-1:0] ring_mask_q;
  logic [RING_INDEX_W-1:0] ring_mask_next;
  logic ring_mask_load;
  logic [RING_INDEX_W-1:0] ring_position;
  logic [SLOT_W-1:0] next_slot;

  // Keep the ring mask in a register, loaded only when the size no longer matches it. The mask
  // follows a size write a cycle late, which no fetch sees because the size is written only
  // while the ring is disabled and idle.
  assign ring_mask_next = ring_size - 1'b1;
  assign ring_mask_load = ring_mask_next != ring_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask_q <= '0;
    end else if (ring_mask_load) begin
      ring_mask_q <= ring_mask_next;
    end
  end

  // Request the next descriptor of the job while its slot is free
  assign next_slot = number_q[SLOT_W-1:0];
  assign ring_position = ring_head & ring_mask_q;
  assign read_request = ring_enable & job_valid & ~job_fetch_done & ~fetch_block &
      slot_free[next_slot] & ~clear;
  assign read_seq = '{job: job_seq, desc: {number_q, READ_MAIN}};
  assign read_address = ring_base + (AXI_ADDR_W'(ring_position) << DescAlign);

  assign fetch_advance = read_request & read_grant;
  assign alloc_valid = fetch_advance;
  assign alloc_slot = next_slot;
  assign alloc_seq = read_seq;
  assign alloc_ring_index = ring_head;
  assign alloc_last = (ring_head + 1'b1) == job_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_q <= '0;
    end else if (fetch_advance) begin
      number_q <= number_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_number_q <= '0;
    end else if (fetch_advance) begin
      slot_number_q[next_slot] <= number_q;
    end
  end

  // Register incoming beats and keep only those of a slot being fetched
  logic beat_valid_q;
  hn_desc_beat_t beat_q;
  logic [SLOT_W-1:0] beat_slot_q;
  logic beat_parity_q;
  logic [DESC_NUMBER_W-1:0] incoming_number;
  logic [SLOT_W-1:0] incoming_slot;
  logic incoming_keep;

  assign incoming_number = dma_cmd_desc_beat.seq.desc[DESC_SEQ_W-1:PURPOSE_W];
  assign incoming_slot = incoming_number[SLOT_W-1:0];
  assign incoming_keep = dma_cmd_desc_valid & ~clear & slot_fetching[incoming_slot] &
      (slot_number_q[incoming_slot] == incoming_number) & (dma_cmd_desc_beat.seq.job == job_seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= incoming_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (incoming_keep) begin
      beat_q <= dma_cmd_desc_beat;
      beat_slot_q <= incoming_slot;
      beat_parity_q <= incoming_number[SLOT_W];
    end
  end

  // Mark arrivals once the beat is in the store
  logic [SLOTS-1:0][DESC_BEATS-1:0] arrived_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
    end else if (clear) begin
      arrived_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (fetch_advance && (next_slot == SLOT_W'(slot))) begin
          arrived_q[slot] <= '0;
        end else if (beat_valid_q && (beat_slot_q == SLOT_W'(slot))) begin
          arrived_q[slot][beat_q.beat] <= 1'b1;
        end
      end
    end
  end

  assign beat_arrived = arrived_q;

  // Keep the first beat of every slot for the early weight read
  hn_desc_flags_t [SLOTS-1:0] head_flags_q;
  logic [SLOTS-1:0][AXI_ADDR_W-1:0] head_address_q;
  logic [SLOTS-1:0][31:0] head_bytes_q;
  logic [SLOTS-1:0] head_ok_q;
  logic [SLOTS-1:0] head_arrived_q;
  logic [63:0] beat_weight_address;
  logic [31:0] beat_weight_bytes;
  hn_desc_flags_t beat_flags;
  logic [AXI_ADDR_W:0] beat_weight_end;
  logic beat_weight_ok;
  logic beat_is_head;

  assign beat_weight_address = beat_q.data[DESC_OFF_WEIGHT_ADDR*8+:64];
  assign beat_weight_bytes = beat_q.data[DESC_OFF_WEIGHT_BYTES*8+:32];
  assign beat_flags = beat_q.data[DESC_OFF_FLAGS*8+:32];
  assign beat_weight_end = (AXI_ADDR_W + 1)'(beat_weight_address[AXI_ADDR_W-1:0]) +
      (AXI_ADDR_W + 1)'(beat_weight_bytes);
  assign beat_weight_ok = beat_flags.weights & beat_flags.compute & (beat_flags.magic == DESC_MAGIC) &
      (beat_weight_address[63:AXI_ADDR_W] == '0) & (beat_weight_address[3:0] == '0) &
      (beat_weight_bytes[3:0] == '0) & (beat_weight_bytes != '0) & ~beat_weight_end[AXI_ADDR_W];
  assign beat_is_head = beat_valid_q & (beat_q.beat == '0);

  always_ff @(posedge clk) begin
    if (beat_is_head) begin
      head_flags_q[beat_slot_q] <= beat_flags;
      head_address_q[beat_slot_q] <= beat_weight_address[AXI_ADDR_W-1:0];
      head_bytes_q[beat_slot_q] <= beat_weight_bytes;
      head_ok_q[beat_slot_q] <= beat_weight_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_arrived_q <= '0;
    end else if (clear) begin
      head_arrived_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (fetch_advance && (next_slot == SLOT_W'(slot))) begin
          head_arrived_q[slot] <= 1'b0;
        end else if (beat_is_head && (beat_slot_q == SLOT_W'(slot))) begin
          head_arrived_q[slot] <= 1'b1;
        end
      end
    end
  end

  assign head_arrived = head_arrived_q;
  assign head_flags = head_flags_q;
  assign head_weight_address = head_address_q;
  assign head_weight_bytes = head_bytes_q;
  assign head_weight_ok = head_ok_q;

  // Descriptor store, one row per beat, with the store transfer in its parity's reserved rows
  logic ram_read_enable;
  logic [DESC_RAM_ADDR_W-1:0] ram_read_addr;
  logic [SLOT_W-1:0] decode_read_slot;
  logic [DESC_BEAT_W-1:0] decode_read_beat;
  logic ram_write;
  logic issue_pipe_q;
  logic issue_data_q;
  logic ram_rd_valid;

  assign issue_read_grant = issue_read_valid;
  assign decode_read_grant = decode_read_valid & ~issue_read_valid;
  assign ram_read_enable = issue_read_valid | decode_read_valid;
  assign {decode_read_slot, decode_read_beat} = decode_read_addr;
  assign ram_read_addr = issue_read_valid ? desc_row(
      issue_read_addr[DESC_RAM_ADDR_W-1:DESC_BEAT_W],
      issue_read_parity,
      issue_read_addr[DESC_BEAT_W-1:0]
  ) : desc_row(
      decode_read_slot, slot_number_q[decode_read_slot][SLOT_W], decode_read_beat
  );
  assign ram_write = beat_valid_q & (beat_q.beat < DESC_BEAT_W'(STORE_ROW_FIRST));

  if (STORE_ROW_FIRST + 2 * XFER_BEATS > DESC_BEATS) begin : gen_store_rows_check
    $error("hn_cmd_fetch: the reserved rows cannot hold two store transfers");
  end

  hn_rf_1r1w #(
      .ROWS (DESC_RAM_ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (ram_write),
      .wr_addr (desc_row(beat_slot_q, beat_parity_q, beat_q.beat)),
      .wr_data (beat_q.data),
      .rd_en   (ram_read_enable),
      .rd_addr (ram_read_addr),
      .rd_valid(ram_rd_valid),
      .rd_data (ram_data)
  );

  // Tag read data with its requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pipe_q <= 1'b0;
      issue_data_q <= 1'b0;
    end else begin
      issue_pipe_q <= issue_read_valid;
      issue_data_q <= issue_pipe_q;
    end
  end

  assign ram_data_valid = ram_rd_valid;
  assign ram_data_for_issue = issue_data_q;

  logic unused_beat_seq;
  assign unused_beat_seq = ^beat_q.seq;

endmodule
