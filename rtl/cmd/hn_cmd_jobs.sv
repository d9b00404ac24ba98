// Doorbell and job queue

module hn_cmd_jobs
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Doorbell and error clear
    input logic                    doorbell_valid,
    input logic [RING_INDEX_W-1:0] doorbell_tail,
    input logic                    clear_overflow,
    input logic [RING_INDEX_W-1:0] ring_size,

    // Current job
    output logic                    job_valid,
    output logic [   JOB_SEQ_W-1:0] job_seq,
    output logic [RING_INDEX_W-1:0] job_end,
    output logic [RING_INDEX_W-1:0] ring_head,
    output logic                    job_fetch_done,

    // Fetch advance, job completion and fault skip
    input logic fetch_advance,
    input logic job_retire,
    input logic job_skip,

    // Status
    output logic                     overflow_error,
    output logic [STATUS_JOBS_W-1:0] jobs_queued,
    output logic [ RING_INDEX_W-1:0] ring_tail,
    output logic                     overflow_event,
    output logic                     wake
);

  localparam int Depth = JOB_QUEUE_DEPTH;
  localparam int PtrW = $clog2(Depth);
  localparam int CountW = $clog2(Depth + 1);

  logic [Depth-1:0][RING_INDEX_W-1:0] end_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;
  logic [RING_INDEX_W-1:0] tail_q;
  logic [RING_INDEX_W-1:0] head_q;
  logic [JOB_SEQ_W-1:0] seq_q;
  logic overflow_q;
  logic overflow_event_q;
  logic wake_q;

  logic [RING_INDEX_W:0] limit_q;
  logic full_q;

  logic doorbell_same;
  logic doorbell_behind;
  logic doorbell_beyond;
  logic doorbell_too_far;
  logic doorbell_refuse;
  logic doorbell_accept;
  logic job_pop;

  // Check a doorbell against the queue and the ring size. The span from the tail to the new tail,
  // modulo 2^16, exceeds the ring size exactly when the new tail, plus 2^16 if it lies below the
  // tail, exceeds the tail plus the ring size. That sum is kept in a register, so the new tail
  // meets only compares.
  assign doorbell_same = (doorbell_tail == tail_q);
  assign doorbell_behind = (doorbell_tail < tail_q);
  assign doorbell_beyond = (doorbell_tail > limit_q[RING_INDEX_W-1:0]);
  assign doorbell_too_far = doorbell_behind ? (!limit_q[RING_INDEX_W] || doorbell_beyond) :
      (!limit_q[RING_INDEX_W] && doorbell_beyond);
  assign doorbell_refuse = doorbell_valid & ~doorbell_same &
      (overflow_q | full_q | doorbell_too_far);
  assign doorbell_accept = doorbell_valid & ~doorbell_same & ~doorbell_refuse;
  assign job_pop = job_valid & (job_retire | job_skip);

  // Write the free entry on every doorbell, so that its end index waits for no check. Only an
  // accepted doorbell moves the write pointer, and only the entries it has passed are read.
  always_ff @(posedge clk) begin
    if (doorbell_valid && !full_q) begin
      end_q[write_ptr_q] <= doorbell_tail;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      tail_q <= '0;
    end else if (doorbell_accept) begin
      write_ptr_q <= write_ptr_q + 1'b1;
      tail_q <= doorbell_tail;
    end
  end

  // Track the tail plus the ring size. The ring size comes in a cycle late, which no doorbell
  // sees, because the ring registers are written only while the queue is idle and the register
  // file takes at most one write every other cycle.
  logic [RING_INDEX_W:0] limit_from_doorbell;
  logic [RING_INDEX_W:0] limit_from_tail;

  assign limit_from_doorbell = (RING_INDEX_W + 1)'(doorbell_tail) + (RING_INDEX_W + 1)'(ring_size);
  assign limit_from_tail = (RING_INDEX_W + 1)'(tail_q) + (RING_INDEX_W + 1)'(ring_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= doorbell_accept ? limit_from_doorbell : limit_from_tail;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
      seq_q <= '0;
    end else if (job_pop) begin
      read_ptr_q <= read_ptr_q + 1'b1;
      seq_q <= seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else if (doorbell_accept != job_pop) begin
      count_q <= doorbell_accept ? count_q + 1'b1 : count_q - 1'b1;
      full_q  <= doorbell_accept && (count_q == CountW'(Depth - 1));
    end
  end

  // Ring head moves with each fetch, and past the job on a fault
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (job_valid && job_skip) begin
      head_q <= end_q[read_ptr_q];
    end else if (fetch_advance) begin
      head_q <= head_q + 1'b1;
    end
  end

  // Sticky overflow error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if (doorbell_refuse) begin
      overflow_q <= 1'b1;
    end else if (clear_overflow) begin
      overflow_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_event_q <= 1'b0;
      wake_q <= 1'b0;
    end else begin
      overflow_event_q <= doorbell_refuse;
      wake_q <= doorbell_accept;
    end
  end

  assign job_valid = (count_q != '0);
  assign job_seq = seq_q;
  assign job_end = end_q[read_ptr_q];
  assign ring_head = head_q;
  assign job_fetch_done = (head_q == end_q[read_ptr_q]);
  assign overflow_error = overflow_q;
  assign jobs_queued = STATUS_JOBS_W'(count_q);
  assign ring_tail = tail_q;
  assign overflow_event = overflow_event_q;
  assign wake = wake_q;

endmodule
