// Completion and fault records

module hn_cmd_records
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests from retire and from the fault sequence
    input  logic               request_valid,
    output logic               request_ready,
    input  hn_cmd_record_req_t request,

    // Queue settings
    input logic [  AXI_ADDR_W-1:0] cq_base,
    input logic [RING_INDEX_W-1:0] cq_size,
    input logic [RING_INDEX_W-1:0] cq_head,
    input logic                    clear_record_error,
    input logic                    hold,

    // Record writes
    output logic                        write_request,
    input  logic                        write_grant,
    output hn_seq_t                     write_seq,
    output logic       [AXI_ADDR_W-1:0] write_address,
    output hn_record_t                  write_payload,
    input  logic                        write_done_valid,
    input  logic                        write_done_error,

    // Status
    output logic [RING_INDEX_W-1:0] cq_tail,
    output logic                    record_error,
    output logic                    event_completion,
    output logic                    event_fault,
    output logic                    event_record_error,
    output logic                    writing,
    output logic                    busy
);

  localparam int EntryW = $bits(hn_cmd_record_req_t) + 64;
  localparam int RecordAlign = $clog2(RECORD_BYTES);

  typedef enum logic [1:0] {
    RECORD_IDLE,
    RECORD_ISSUE,
    RECORD_WAIT
  } record_state_e;

  // Free-running timestamp; the carry into the high half is registered a cycle ahead
  logic [31:0] time_low_q;
  logic [31:0] time_high_q;
  logic time_carry_q;
  logic [63:0] timestamp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_low_q   <= '0;
      time_carry_q <= 1'b0;
    end else begin
      time_low_q   <= time_low_q + 1'b1;
      time_carry_q <= (time_low_q == 32'hFFFF_FFFE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_high_q <= '0;
    end else if (time_carry_q) begin
      time_high_q <= time_high_q + 1'b1;
    end
  end

  assign timestamp = {time_high_q, time_low_q};

  // Queue requests with their timestamps
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [EntryW-1:0] fifo_out_data;
  hn_cmd_record_req_t head;
  logic [63:0] head_time;
  logic [1:0] fifo_level;

  hn_fifo #(
      .WIDTH(EntryW),
      .DEPTH(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_valid),
      .in_ready (request_ready),
      .in_data  ({request, timestamp}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .level    (fifo_level)
  );

  assign {head, head_time} = fifo_out_data;

  // Write one record at a time, waiting while the queue is full
  record_state_e state_q;
  logic [RING_INDEX_W-1:0] tail_q;
  logic queue_full;
  logic [RING_INDEX_W-1:0] cq_mask_q;
  logic [RING_INDEX_W-1:0] cq_mask_next;
  logic cq_mask_load;

  // Keep the queue mask in a register, loaded only when the size no longer matches it. The mask
  // follows a size write a cycle late, which no record sees because the size is written only
  // while no record is waiting.
  assign cq_mask_next = cq_size - 1'b1;
  assign cq_mask_load = cq_mask_next != cq_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_mask_q <= '0;
    end else if (cq_mask_load) begin
      cq_mask_q <= cq_mask_next;
    end
  end

  assign queue_full = (tail_q - cq_head) == cq_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RECORD_IDLE;
    end else begin
      case (state_q)
        RECORD_IDLE: begin
          if (fifo_out_valid && !queue_full && !hold) begin
            state_q <= RECORD_ISSUE;
          end
        end
        RECORD_ISSUE: begin
          if (write_grant) begin
            state_q <= RECORD_WAIT;
          end
        end
        RECORD_WAIT: begin
          if (write_done_valid) begin
            state_q <= RECORD_IDLE;
          end
        end
        default: state_q <= RECORD_IDLE;
      endcase
    end
  end

  assign fifo_out_ready = (state_q == RECORD_WAIT) && write_done_valid;

  always_comb begin
    write_payload = '0;
    write_payload.kind = head.kind;
    write_payload.code = head.code;
    write_payload.job = head.job;
    write_payload.ring_index = head.ring_index;
    write_payload.detail = head.detail;
    write_payload.detail_hi = head.detail_hi;
    write_payload.timestamp = head_time;
    write_payload.descriptors = head.descriptors;
  end

  assign write_request = (state_q == RECORD_ISSUE);
  assign write_seq = '{
          job: head.seq.job,
          desc: {
            head.seq.desc[DESC_SEQ_W-1:PURPOSE_W],
            (head.kind == RECORD_FAULT) ? WRITE_FAULT : WRITE_COMPLETION
          }
      };
  assign write_address = cq_base + (AXI_ADDR_W'(tail_q & cq_mask_q) << RecordAlign);

  // Producer index and events
  logic done_ok;
  logic done_error;
  logic record_error_q;
  logic event_completion_q;
  logic event_fault_q;
  logic event_record_error_q;

  assign done_ok = (state_q == RECORD_WAIT) && write_done_valid && !write_done_error;
  assign done_error = (state_q == RECORD_WAIT) && write_done_valid && write_done_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (done_ok) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_error_q <= 1'b0;
    end else if (done_error) begin
      record_error_q <= 1'b1;
    end else if (clear_record_error) begin
      record_error_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_completion_q <= 1'b0;
      event_fault_q <= 1'b0;
      event_record_error_q <= 1'b0;
    end else begin
      event_completion_q <= done_ok && (head.kind == RECORD_COMPLETION);
      event_fault_q <= done_ok && (head.kind == RECORD_FAULT);
      event_record_error_q <= done_error;
    end
  end

  assign cq_tail = tail_q;
  assign record_error = record_error_q;
  assign event_completion = event_completion_q;
  assign event_fault = event_fault_q;
  assign event_record_error = event_record_error_q;
  assign writing = (state_q != RECORD_IDLE);
  assign busy = (state_q != RECORD_IDLE) || fifo_out_valid;

  logic unused_level;
  assign unused_level = ^fifo_level;

endmodule
