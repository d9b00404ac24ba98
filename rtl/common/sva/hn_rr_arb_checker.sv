// Round-robin arbiter checker

module hn_rr_arb_checker #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check the grant shape
  a_onehot :
  assert property ($onehot0(grant))
  else $error("hn_rr_arb: grant %b not one-hot", grant);

  a_grant_requested :
  assert property ((grant & ~req) == '0)
  else $error("hn_rr_arb: grant %b outside req %b", grant, req);

  a_grant_when_req :
  assert property ((req != '0) |-> (grant != '0))
  else $error("hn_rr_arb: req %b left without grant", req);

  localparam int CountWidth = $clog2(N + 1);
  localparam logic [CountWidth-1:0] WaitLimit = CountWidth'(N);

  // Count grants to others while a request waits
  logic [N-1:0][CountWidth-1:0] wait_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!req[index] || grant[index]) begin
          wait_count_q[index] <= '0;
        end else if (advance) begin
          wait_count_q[index] <= wait_count_q[index] + 1'b1;
        end
      end
    end
  end

  // Check a held request is served within N - 1 grants to others
  for (genvar index = 0; index < N; index++) begin : gen_fair
    a_no_starve :
    assert property (wait_count_q[index] < WaitLimit)
    else $error("hn_rr_arb: requester %0d starved", index);
  end

  c_all_req :
  cover property (req == '1 && advance);

endmodule
