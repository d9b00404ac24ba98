// Handshake counter at a unit boundary

module hn_tb_probe
  import hn_tb_base_pkg::*;
#(
    parameter int WIDTH = 1,
    parameter string NAME = "probe"
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] valid,
    input logic [WIDTH-1:0] ready
);

  hn_tb_probe_counts counts;

  // Register with the testbench
  initial begin
    counts = new($sformatf("%m"), NAME, WIDTH);
    hn_tb_globals::probes.push_back(counts);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (valid[i] && ready[i]) begin
          counts.transfers[i]++;
          counts.last_transfer = hn_tb_globals::cycle;
        end
        if (valid[i] && !ready[i]) counts.stalls[i]++;
      end
    end
  end

endmodule

// Cluster clock enables and bank awake bits at the power manager boundary
module hn_tb_power_probe
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
#(
    parameter int CLUSTERS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [CLUSTERS-1:0] clock_on,
    input logic [GB_BANKS-1:0] bank_awake
);

  always @(posedge clk) begin
    longint now;
    now = hn_tb_edge();
    for (int i = 0; i < CLUSTERS; i++) begin
      bit on;
      on = rst_n && clock_on[i] === 1'b1;
      if (on && !hn_tb_globals::clock_on[i]) hn_tb_globals::clock_rise[i].push_back(now);
      if (!on && hn_tb_globals::clock_on[i]) hn_tb_globals::clock_fall[i].push_back(now);
      hn_tb_globals::clock_on[i] = on;
    end
    if (rst_n && |clock_on) hn_tb_globals::last_clock_on_edge = now;

    // Hold every armed unused cluster gated while the watch is open
    if (rst_n && hn_tb_globals::gate_watch) begin
      for (int i = 0; i < CLUSTERS; i++) begin
        if (!hn_tb_globals::gate_mask[i]) continue;
        if (hn_tb_globals::gate_armed[i]) begin
          assert (clock_on[i] !== 1'b1)
          else begin
            if (hn_tb_globals::gate_violations[i] == 0) begin
              hn_tb_globals::gate_first_violation[i] = now;
              $display("ASSERT: unused cluster %0d clock enable high at edge %0d", i, now);
            end
            hn_tb_globals::gate_violations[i]++;
          end
        end else if (now > hn_tb_globals::gate_watch_start + 2 && clock_on[i] !== 1'b1) begin
          hn_tb_globals::gate_armed[i] = 1'b1;
          hn_tb_globals::gate_arm_edge[i] = now;
        end
      end
    end
    hn_tb_globals::bank_awake = rst_n ? bank_awake : '0;
    if (rst_n && |bank_awake) hn_tb_globals::last_bank_awake_edge = now;
  end

endmodule

// Accepted requests at the buffer requester ports, one bank access each
module hn_tb_gbuf_probe
  import hn_tb_base_pkg::*;
#(
    parameter int PORTS = 22
) (
    input logic clk,
    input logic rst_n,
    input logic [PORTS-1:0] valid,
    input logic [PORTS-1:0] ready
);

  always @(posedge clk) begin
    if (rst_n) hn_tb_globals::gb_accesses += longint'($countones(valid & ready));
  end

endmodule

// Cycles of a layer phase without an active lane, with the lanes taken from the PE monitors
module hn_tb_stall_probe
  import hn_tb_base_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic layer_active,
    input logic flush
);

  bit active_at_edge;
  bit flush_at_edge;
  bit draining;
  longint edge_at_sample;

  // Sample the phase with the PE monitors, and compare once they have all run
  always @(posedge clk) begin
    active_at_edge = rst_n && layer_active === 1'b1;
    flush_at_edge  = rst_n && flush === 1'b1;
    edge_at_sample = hn_tb_edge();
  end

  // Count no stall in a cycle with the flush high or in any later cycle while the layer stays
  // active, because the counter treats these as the drain of the aborted layers
  always @(negedge clk) begin
    bit lanes;
    bit drain;
    lanes = hn_tb_globals::lane_edge == edge_at_sample;
    drain = flush_at_edge || (draining && active_at_edge);
    draining = drain;
    if (active_at_edge) hn_tb_globals::layer_active_cycles++;
    if (active_at_edge && !lanes && !drain) hn_tb_globals::stall_cycles++;
    if (active_at_edge && !lanes && drain) hn_tb_globals::drain_cycles++;
    if (!active_at_edge && lanes) hn_tb_globals::lanes_outside_layer++;
  end

endmodule

// Edge of one step of a timed wake
module hn_tb_step_probe
  import hn_tb_base_pkg::*;
#(
    parameter string NAME = "step",
    parameter bit LATEST = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic seen
);

  always @(posedge clk) begin
    if (rst_n && seen === 1'b1) hn_tb_globals::note_step(NAME, hn_tb_edge(), LATEST);
  end

endmodule
