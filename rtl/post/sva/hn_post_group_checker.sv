// Post-processing group checker

module hn_post_group_checker (
    input logic clk,
    input logic rst_n,
    input logic rsp_valid,
    input logic read_tag_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check read data returns exactly at the buffer's read latency
  a_response_on_time :
  assert property (rsp_valid == read_tag_valid)
  else $error("hn_post_group: read data %0d, expected %0d", rsp_valid, read_tag_valid);

endmodule
