// Job queue checker

module hn_cmd_jobs_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [$clog2(JOB_QUEUE_DEPTH+1)-1:0] count_q,
    input logic                                 doorbell_accept,
    input logic                                 doorbell_refuse,
    input logic                                 job_pop,
    input logic                                 overflow_q,
    input logic                                 clear_overflow,
    input logic                                 doorbell_valid,
    input logic [             RING_INDEX_W-1:0] doorbell_tail,
    input logic [             RING_INDEX_W-1:0] tail_q,
    input logic [             RING_INDEX_W-1:0] ring_size
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Queue bounds
  a_count_bound :
  assert property (count_q <= ($clog2(JOB_QUEUE_DEPTH + 1))'(JOB_QUEUE_DEPTH))
  else $error("hn_cmd_jobs: %0d jobs queued", count_q);

  a_accept_with_room :
  assert property (doorbell_accept |-> count_q < ($clog2(JOB_QUEUE_DEPTH + 1))'(JOB_QUEUE_DEPTH))
  else $error("hn_cmd_jobs: doorbell accepted into a full queue");

  a_pop_nonempty :
  assert property (job_pop |-> count_q != '0)
  else $error("hn_cmd_jobs: job retired from an empty queue");

  // Every doorbell is refused while the overflow error is set
  a_refuse_while_sticky :
  assert property (overflow_q |-> !doorbell_accept)
  else $error("hn_cmd_jobs: doorbell accepted with the overflow error set");

  a_sticky :
  assert property (overflow_q && !clear_overflow |=> overflow_q)
  else $error("hn_cmd_jobs: overflow error dropped without a clear");

  // Refusal against the rule on the span from the tail, once the ring size has settled
  localparam int CountW = $clog2(JOB_QUEUE_DEPTH + 1);

  logic [RING_INDEX_W-1:0] span;
  logic refuse_expected;

  assign span = doorbell_tail - tail_q;
  assign refuse_expected = (span != '0) &&
      (overflow_q || (count_q == CountW'(JOB_QUEUE_DEPTH)) || (span > ring_size));

  a_refuse_rule :
  assert property (doorbell_valid && $stable(ring_size) |-> doorbell_refuse == refuse_expected)
  else $error("hn_cmd_jobs: doorbell span %0d against ring size %0d", span, ring_size);

  c_refused :
  cover property (doorbell_refuse);

  c_full :
  cover property (count_q == ($clog2(JOB_QUEUE_DEPTH + 1))'(JOB_QUEUE_DEPTH));

endmodule
