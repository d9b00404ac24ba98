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
    input logic                                 clear_overflow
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

  c_refused :
  cover property (doorbell_refuse);

  c_full :
  cover property (count_q == ($clog2(JOB_QUEUE_DEPTH + 1))'(JOB_QUEUE_DEPTH));

endmodule
