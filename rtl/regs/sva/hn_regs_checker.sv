// AXI4-Lite register port checker

module hn_regs_checker
  import hn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp
);

  default clocking @(posedge clk);
  endclocking

  // No ready while the block is in reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("hn_regs: ready during reset");

  // Responses hold until taken
  a_b_hold :
  assert property (disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
                   s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("hn_regs: write response changed before it was taken");

  a_r_hold :
  assert property (disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("hn_regs: read response changed before it was taken");

  // One transaction at a time
  a_one_at_a_time :
  assert property (disable iff (!rst_n) (s_axil_bvalid || s_axil_rvalid) |->
                   !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("hn_regs: new transfer taken while a response is pending");

  a_not_both :
  assert property (disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid))
  else $error("hn_regs: write and read responses together");

  // Address and data of a write are taken together, and only while offered
  a_write_together :
  assert property (disable iff (!rst_n) s_axil_awready == s_axil_wready)
  else $error("hn_regs: write address and data taken apart");

  a_write_offered :
  assert property (disable iff (!rst_n) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else $error("hn_regs: write taken without address and data");

  // A write arriving with a read goes first. The block decides from the requests of the cycle
  // before, so a write offered in the cycle of a read handshake waits.
  a_write_first :
  assert property (disable iff (!rst_n) s_axil_arready |-> !$past(s_axil_awvalid && s_axil_wvalid))
  else $error("hn_regs: read taken ahead of a write");

  // A ready rises no earlier than the cycle after its valid
  a_write_ready_late :
  assert property (disable iff (!rst_n) s_axil_awready |-> $past(s_axil_awvalid && s_axil_wvalid))
  else $error("hn_regs: write taken in the cycle its valids rose");

  a_read_ready_late :
  assert property (disable iff (!rst_n) s_axil_arready |-> $past(s_axil_arvalid))
  else $error("hn_regs: read taken in the cycle its valid rose");

  // The manager holds a request until it is taken, which the sampled requests rely on
  a_aw_held :
  assert property (disable iff (!rst_n) s_axil_awvalid && !s_axil_awready |=>
                   s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("hn_regs: write address withdrawn or changed before it was taken");

  a_w_held :
  assert property (disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=>
                   s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("hn_regs: write data withdrawn or changed before it was taken");

  a_ar_held :
  assert property (disable iff (!rst_n) s_axil_arvalid && !s_axil_arready |=>
                   s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("hn_regs: read address withdrawn or changed before it was taken");

  a_response_follows :
  assert property (disable iff (!rst_n) s_axil_awready |=> s_axil_bvalid)
  else $error("hn_regs: no write response after a write");

  c_write_read_together :
  cover property (disable iff (!rst_n) s_axil_awvalid && s_axil_wvalid && s_axil_arvalid);

  // A new request in the cycle after a handshake, with the response taken at once
  c_write_after_write :
  cover property (disable iff (!rst_n) s_axil_awready ##1 s_axil_awvalid && s_axil_wvalid &&
                  s_axil_bready);

  c_read_after_write :
  cover property (disable iff (!rst_n) s_axil_awready ##1 s_axil_arvalid && s_axil_bready);

endmodule
