// SRAM wrapper checker

module hn_sram_sp_checker #(
    parameter int ROWS  = 2048,
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic write,
    input logic rdata_valid,
    input logic sleep_req,
    input logic sleep_ack,
    input logic awake
);

  // Cycles that a request may wait for its acknowledgement
  localparam int HandshakeBound = 16;
  localparam int CountWidth = 5;
  localparam logic [CountWidth-1:0] WaitLimit = CountWidth'(HandshakeBound);

  logic read_accepted;
  logic [CountWidth-1:0] sleep_wait_q;
  logic [CountWidth-1:0] wake_wait_q;

  assign read_accepted = req && !write && awake;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check no access reaches a sleeping macro
  a_access_awake :
  assert property (req |-> awake)
  else $error("hn_sram_sp: access while not awake (rows %0d, width %0d)", ROWS, WIDTH);

  a_known_controls :
  assert property (!$isunknown({req, sleep_req}))
  else $error("hn_sram_sp: unknown request or sleep request");

  a_known_write :
  assert property (req |-> !$isunknown(write))
  else $error("hn_sram_sp: unknown write flag");

  // Check the read latency is exactly two cycles
  a_read_latency :
  assert property (read_accepted |-> ##2 rdata_valid)
  else $error("hn_sram_sp: read data late");

  a_read_source :
  assert property (##2 rdata_valid |-> $past(read_accepted, 2))
  else $error("hn_sram_sp: read data without a read");

  // Check the handshake outputs
  a_ack_not_awake :
  assert property (!(sleep_ack && awake))
  else $error("hn_sram_sp: acknowledged sleep while awake");

  a_awake_drops :
  assert property (awake && sleep_req |=> !awake)
  else $error("hn_sram_sp: still awake after the sleep request");

  // A started entry completes even if the request drops, so look back to its start
  a_ack_needs_req :
  assert property ($rose(sleep_ack) |-> $past(sleep_req, 3))
  else $error("hn_sram_sp: sleep acknowledged without a request");

  // Count cycles that each request waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sleep_wait_q <= '0;
      wake_wait_q  <= '0;
    end else begin
      sleep_wait_q <= (sleep_req && !sleep_ack) ? sleep_wait_q + 1'b1 : '0;
      wake_wait_q  <= (!sleep_req && !awake) ? wake_wait_q + 1'b1 : '0;
    end
  end

  a_sleep_progress :
  assert property (sleep_wait_q < WaitLimit)
  else $error("hn_sram_sp: sleep not acknowledged within %0d cycles", HandshakeBound);

  a_wake_progress :
  assert property (wake_wait_q < WaitLimit)
  else $error("hn_sram_sp: not awake within %0d cycles of the wake request", HandshakeBound);

  c_sleep :
  cover property (sleep_ack);

  c_wake :
  cover property ($rose(awake));

  c_read_before_sleep :
  cover property (read_accepted && sleep_req);

endmodule
