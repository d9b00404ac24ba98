// Semaphore wait polling

module hn_cmd_sem
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Oldest slot waiting on a semaphore
    input logic                     candidate_valid,
    input logic    [    SLOT_W-1:0] candidate_slot,
    input logic                     candidate_blocked,
    input logic    [AXI_ADDR_W-1:0] candidate_address,
    input logic    [          31:0] candidate_value,
    input hn_seq_t                  candidate_seq,

    // Read requests and responses
    output logic                     read_request,
    input  logic                     read_grant,
    output hn_seq_t                  read_seq,
    output logic    [AXI_ADDR_W-1:0] read_address,
    input  logic                     read_done,
    input  logic                     dma_cmd_sem_valid,
    input  logic    [          31:0] dma_cmd_sem_value,

    // Result
    output logic              passed,
    output logic [SLOT_W-1:0] slot,
    output logic              busy
);

  localparam int TimerW = $clog2(SEM_POLL_INTERVAL + 1);

  typedef enum logic [1:0] {
    SEM_IDLE,
    SEM_REQUEST,
    SEM_RESPONSE,
    SEM_PAUSE
  } sem_state_e;

  sem_state_e state_q;
  logic [SLOT_W-1:0] slot_q;
  logic [AXI_ADDR_W-1:0] address_q;
  logic [31:0] expected_q;
  hn_seq_t seq_q;
  logic [TimerW-1:0] timer_q;
  logic got_value_q;
  logic got_done_q;
  logic [31:0] value_q;
  logic response_complete;
  logic value_now;
  logic [31:0] value_seen;

  assign value_now = got_value_q || dma_cmd_sem_valid;
  assign value_seen = got_value_q ? value_q : dma_cmd_sem_value;
  assign response_complete = (state_q == SEM_RESPONSE) && value_now && (got_done_q || read_done);

  // Poll until the value matches, one read per interval
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEM_IDLE;
      got_value_q <= 1'b0;
      got_done_q <= 1'b0;
      timer_q <= '0;
    end else if (clear || ((state_q != SEM_IDLE) && candidate_blocked &&
                           (candidate_slot == slot_q))) begin
      state_q <= SEM_IDLE;
      got_value_q <= 1'b0;
      got_done_q <= 1'b0;
      timer_q <= '0;
    end else begin
      if ((state_q != SEM_IDLE) && (timer_q != TimerW'(SEM_POLL_INTERVAL))) begin
        timer_q <= timer_q + 1'b1;
      end
      case (state_q)
        SEM_IDLE: begin
          if (candidate_valid && !candidate_blocked) begin
            state_q <= SEM_REQUEST;
          end
        end
        SEM_REQUEST: begin
          if (read_grant) begin
            state_q <= SEM_RESPONSE;
            timer_q <= '0;
            got_value_q <= 1'b0;
            got_done_q <= 1'b0;
          end
        end
        SEM_RESPONSE: begin
          if (dma_cmd_sem_valid) begin
            got_value_q <= 1'b1;
          end
          if (read_done) begin
            got_done_q <= 1'b1;
          end
          if (response_complete) begin
            state_q <= (value_seen == expected_q) ? SEM_IDLE : SEM_PAUSE;
          end
        end
        SEM_PAUSE: begin
          if (timer_q == TimerW'(SEM_POLL_INTERVAL)) begin
            state_q <= SEM_REQUEST;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == SEM_IDLE) && candidate_valid) begin
      slot_q <= candidate_slot;
      address_q <= candidate_address;
      expected_q <= candidate_value;
      seq_q <= candidate_seq;
    end
    if ((state_q == SEM_RESPONSE) && dma_cmd_sem_valid) begin
      value_q <= dma_cmd_sem_value;
    end
  end

  assign read_request = (state_q == SEM_REQUEST) && !clear;
  assign read_seq = seq_q;
  assign read_address = address_q;
  assign passed = response_complete && (value_seen == expected_q);
  assign slot = slot_q;
  assign busy = (state_q != SEM_IDLE);

endmodule
