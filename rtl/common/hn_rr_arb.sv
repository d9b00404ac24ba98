// Round-robin arbiter

module hn_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  // A set bit in the mask marks a requester that is ahead of the wrap point
  logic [N-1:0] priority_mask_q;
  logic [N-1:0] priority_mask_next;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_below;
  logic [N-1:0] plain_below;
  logic masked_any;
  logic priority_update;

  // Flag every position with a set bit below it, in log2(N) levels of OR
  function automatic logic [N-1:0] any_below(logic [N-1:0] value);
    logic [N-1:0] span;
    span = value << 1;
    for (int distance = 1; distance < N; distance = distance * 2) begin
      span = span | (span << distance);
    end
    return span;
  endfunction

  // Find the requests ahead of each position in the masked and in the full vector
  assign masked_req   = req & priority_mask_q;
  assign masked_below = any_below(masked_req);
  assign plain_below  = any_below(req);
  assign masked_any   = |masked_req;

  // Grant a masked requester with no masked one below it, or an unmasked one with none ahead
  for (genvar index = 0; index < N; index++) begin : gen_grant
    assign grant[index] = req[index] & (priority_mask_q[index] ? ~masked_below[index]
        : ~(masked_any | plain_below[index]));
  end

  // Move the pointer past the granted requester
  assign priority_mask_next = masked_any ? masked_below : plain_below;
  assign priority_update = advance & (req != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (priority_update) begin
      priority_mask_q <= priority_mask_next;
    end
  end

endmodule
