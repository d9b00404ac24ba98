// Post-processing lane pair checker

module hn_post_pair_checker
  import hn_pkg::*;
  import hn_post_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    head_valid,
    input logic                    marker_only,
    input logic                    params_hit,
    input logic                    admit,
    input logic                    residual_rsp_valid,
    input logic                    residual_ready_unused,
    input logic [LANE_LATENCY-1:0] meta_valid_q,
    input logic [             1:0] meta_last_lanes,
    input logic                    result_ready_unused,
    input logic [             1:0] lane_out_valid_unused,
    input logic                    pool_valid_q,
    input logic                    gather_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check reserved space is really free
  a_residual_room :
  assert property (residual_rsp_valid |-> residual_ready_unused)
  else $error("hn_post_pair: residual word arrived with its queue full");

  a_result_room :
  assert property (meta_valid_q[LANE_LATENCY-1] && !flush |-> result_ready_unused)
  else $error("hn_post_pair: lane result arrived with its queue full");

  // Check both lanes stay in step with the bookkeeping
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    a_lane_step :
    assert property (!flush && !$past(
        flush
    ) |-> lane_out_valid_unused[lane] == (meta_valid_q[LANE_LATENCY-1] && meta_last_lanes[lane]))
    else $error("hn_post_pair: lane %0d out of step", lane);
  end

  // Check a pair is admitted only with its parameters
  a_admit_params :
  assert property (admit |-> marker_only || params_hit)
  else $error("hn_post_pair: admitted without parameters");

  c_param_stall :
  cover property (head_valid && !marker_only && !params_hit);

  c_gather_stall :
  cover property (pool_valid_q && !gather_ready);

endmodule
