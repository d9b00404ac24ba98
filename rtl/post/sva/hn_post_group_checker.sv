// Post-processing group checker

module hn_post_group_checker
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input logic                            rsp_valid,
    input logic                            rsp_error,
    input hn_gb_location_t                 rsp_location,
    input logic                            read_tag_valid,
    input logic                            read_tag_live,
    input logic                            read_tag_parity,
    input logic                            read_tag_residual,
    input logic             [MESH_DIM-1:0] param_ecc_valid,
    input logic                            ecc_valid,
    input hn_gb_ecc_fault_t                ecc_fault
);

  logic read_flagged;
  logic residual_flagged_live;

  assign read_flagged = rsp_valid && rsp_error;
  assign residual_flagged_live = read_flagged && read_tag_live && !flush && read_tag_residual;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check read data returns exactly at the buffer's read latency
  a_response_on_time :
  assert property (rsp_valid == read_tag_valid)
  else $error("hn_post_group: read data %0d, expected %0d", rsp_valid, read_tag_valid);

  // Check the group reports a flagged residual word of a live read at once, and otherwise only a
  // parameter fill's report, never two in one cycle
  a_ecc_residual :
  assert property (residual_flagged_live |-> ecc_valid && ecc_fault.location == rsp_location
      && ecc_fault.layer_parity == read_tag_parity)
  else $error("hn_post_group: flagged residual word not reported");

  a_ecc_source :
  assert property (ecc_valid |-> residual_flagged_live || (param_ecc_valid != '0))
  else $error("hn_post_group: error report without a flagged live read");

  a_ecc_one_source :
  assert property ($onehot0({residual_flagged_live, param_ecc_valid}))
  else $error("hn_post_group: two error reports in one cycle");

  a_ecc_param_live :
  assert property ((param_ecc_valid != '0) |-> read_tag_live && !flush
      && !read_tag_residual && ecc_fault.layer_parity == read_tag_parity)
  else $error("hn_post_group: parameter error report outside a live parameter read");

  c_ecc_residual :
  cover property (residual_flagged_live);

  c_ecc_flushed :
  cover property (read_flagged && (flush || !read_tag_live));

endmodule
