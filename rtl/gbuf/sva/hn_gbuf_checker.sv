// Global buffer checker

module hn_gbuf_checker
  import hn_pkg::*;
#(
    parameter int PORTS = 22
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic       [   PORTS-1:0]            port_req_valid,
    input logic       [   PORTS-1:0]            port_req_ready,
    input hn_gb_req_t [   PORTS-1:0]            port_req,
    input logic       [   PORTS-1:0]            port_rsp_valid,
    input logic       [GB_BANKS-1:0]            power_gbuf_sleep_req,
    input logic       [GB_BANKS-1:0]            gbuf_power_awake,
    input logic       [GB_BANKS-1:0][PORTS-1:0] bank_port_grant,
    input logic       [GB_BANKS-1:0]            bank_req_valid_q1,
    input logic       [GB_BANKS-1:0]            bank_sleep_ack,
    input logic       [ GB_BANK_W:0]            gbuf_regs_access_count
);

  logic [PORTS-1:0] port_read_accept;

  // Mark accepted reads
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_read_accept[port] = port_req_valid[port] && port_req_ready[port] && !port_req[port].write;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank
    // Check one access per bank, only to an awake bank that is not entering sleep
    a_one_grant :
    assert property ($onehot0(bank_port_grant[bank]))
    else $error("hn_gbuf: bank %0d granted %b", bank, bank_port_grant[bank]);

    a_grant_awake :
    assert property ((bank_port_grant[bank] != '0) |-> (gbuf_power_awake[bank] && !power_gbuf_sleep_req[bank]))
    else $error("hn_gbuf: bank %0d granted while not awake", bank);

    a_access_awake :
    assert property (bank_req_valid_q1[bank] |-> gbuf_power_awake[bank])
    else $error("hn_gbuf: bank %0d accessed while not awake", bank);

    a_ack_exclusive :
    assert property (!(bank_sleep_ack[bank] && gbuf_power_awake[bank]))
    else $error("hn_gbuf: bank %0d awake and asleep", bank);
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    // Check grants go only to requesters and each port to at most one bank
    logic [GB_BANKS-1:0] port_banks;

    for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_gather
      assign port_banks[bank] = bank_port_grant[bank][port];
    end

    a_one_bank :
    assert property ($onehot0(port_banks))
    else $error("hn_gbuf: port %0d granted by banks %b", port, port_banks);

    a_ready_requested :
    assert property (port_req_ready[port] |-> port_req_valid[port])
    else $error("hn_gbuf: port %0d ready without a request", port);

    // Check read response timing
    a_read_latency :
    assert property (port_read_accept[port] |-> ##(GB_READ_LATENCY) port_rsp_valid[port])
    else
      $error("hn_gbuf: port %0d read response not %0d cycles after accept", port, GB_READ_LATENCY);

    a_response_source :
    assert property (##(GB_READ_LATENCY) port_rsp_valid[port] |-> $past(
        port_read_accept[port], GB_READ_LATENCY
    ))
    else $error("hn_gbuf: port %0d response without a read", port);

    a_known_request :
    assert property (!$isunknown(port_req_valid[port]))
    else $error("hn_gbuf: port %0d valid unknown", port);
  end

  // Check nothing is accepted during reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> port_req_ready == '0)
  else $error("hn_gbuf: request accepted during reset");

  // Check the access count matches the ports accepted a cycle earlier
  a_count :
  assert property (##1 gbuf_regs_access_count == ($bits(
      gbuf_regs_access_count
  ))'($countones(
      $past(port_req_valid & port_req_ready)
  )))
  else $error("hn_gbuf: access count %0d wrong", gbuf_regs_access_count);

endmodule
