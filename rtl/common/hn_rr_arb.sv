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
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic priority_update;

  // Pick the lowest requester at or above the pointer, else the lowest overall
  assign masked_req = req & priority_mask_q;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req & (~req + 1'b1);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // Move the pointer past the granted requester
  assign priority_mask_next[0] = 1'b0;

  for (genvar index = 1; index < N; index++) begin : gen_mask_next
    assign priority_mask_next[index] = |grant[index-1:0];
  end

  assign priority_update = advance & (req != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (priority_update) begin
      priority_mask_q <= priority_mask_next;
    end
  end

endmodule
