// Reset ready checker

module hn_reset_ready_checker #(
    parameter int WIDTH = 1,
    parameter int OPEN_LIMIT = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] valid,
    input logic [WIDTH-1:0] ready
);

  default clocking @(posedge clk);
  endclocking

  // Check no port accepts while its logic is in reset
  a_closed_in_reset :
  assert property (!rst_n |-> ready == '0)
  else $error("hn_reset_ready: ready %b in reset", ready);

  // Check an access offered in the first cycle after a release is taken. The port may refuse it
  // for up to OPEN_LIMIT cycles, and the source may withdraw it.
  for (genvar port = 0; port < WIDTH; port++) begin : g_port
    a_first_access :
    assert property ($rose(
        rst_n
    ) && valid[port] |-> ##[0:OPEN_LIMIT] (ready[port] || !valid[port] || !rst_n))
    else $error("hn_reset_ready: port %0d refused the first access after reset", port);
  end

endmodule
