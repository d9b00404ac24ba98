// Layer order tests

// Compute starts as the command processor hands layers to the feeders. The netlist of the
// gate-level build has no such signal, so the list stays empty there.
longint flow_handovers[$];

`ifndef HN_GATE_SIM
always @(posedge clk) begin
  if (rst_n && (u_dut.u_cmd.feeder_handover === 1'b1)) flow_handovers.push_back(cycle);
end
`endif

// Print the cycles between consecutive compute starts since the list was cleared
function automatic void report_handover_gaps(string what);
  string text;
  text = "";
  for (int i = 1; i < flow_handovers.size(); i++) begin
    text = {text, $sformatf(" %0d", flow_handovers[i] - flow_handovers[i-1])};
  end
  $display("%s: %0d compute starts, first at %0d, gaps%s", what, flow_handovers.size(),
           (flow_handovers.size() > 0) ? flow_handovers[0] : -1, text);
endfunction

// Test: an older layer waits for an input load that memory holds back, while a younger layer of
// the same job has its input and parameters resident and passes the scoreboard at once. The
// younger layer must still reach the feeders second.
task automatic test_flow_order();
  hn_tb_directed_pkg::hn_tb_plan older;
  hn_tb_directed_pkg::hn_tb_plan younger;
  hn_tb_directed_pkg::hn_tb_buffer_counts buffer;
  longint reads[$];
  longint unsigned low;
  longint unsigned high;
  longint landed;
  int older_reads;
  int younger_reads;
  int cursor;
  int first_index;
  bit seen;
  env.knobs.set_quiet();
  env.configure(16, 16);
  buffer = hn_tb_directed_pkg::hn_tb_directed_globals::buffer;

  // High-bandwidth layer with the larger input, then a grouped layer
  cursor = 0;
  older = mode_plan(2, 0);
  older.name = "flow_order_older";
  younger = mode_plan(0, 1);
  younger.name = "flow_order_younger";
  if (!stage_plan(older, cursor) || !stage_plan(younger, cursor)) return;
  older_reads   = older.feeder_reads();
  younger_reads = younger.feeder_reads();

  // Job 0: the younger layer's input and parameters only
  $display("flow order: loading the input and parameters of %s", younger.name);
  first_index = env.ring_tail;
  submit_plan(younger, 1'b1, 1'b0, 1'b0);
  env.check(plan_broken == 0, "flow order: load-only descriptor legal by the rule model");
  finish_job(first_index, 1, 50000, "flow order load", seen);
  if (!seen) return;

  // Job 1: the older layer loads its input through a slow memory range, the younger one loads
  // nothing
  low  = older.input_address;
  high = older.input_address + older.model.in_height * older.input_pitch;
  env.knobs.clear_slow();
  env.knobs.add_slow(1'b0, low, high, 1500);
  env.knobs.clear_logs();
  env.knobs.log_enable = 1'b1;
  first_index = env.ring_tail;
  older.predict_flits(env.flits);
  submit_plan(older, 1'b1, 1'b1, 1'b1);
  env.check(plan_broken == 0, $sformatf("flow order: %s legal by the rule model", older.name));
  younger.predict_flits(env.flits);
  submit_plan(younger, 1'b0, 1'b1, 1'b1);
  env.check(plan_broken == 0, $sformatf("flow order: %s legal by the rule model", younger.name));
  $display("flow order: %s waits about 1500 cycles for its input, %s has no loads", older.name,
           younger.name);
  flow_handovers.delete();
  buffer.clear();
  buffer.record  = 1'b1;
  buffer.enabled = 1'b1;
  finish_job(first_index, 2, 100000, "flow order", seen);
  buffer.enabled = 1'b0;
  buffer.record = 1'b0;
  env.knobs.log_enable = 1'b0;
  env.knobs.clear_slow();
  if (!seen) return;

  // The first feeder read of the job comes after the older layer's input has landed, so the
  // younger layer did not start first
  hn_tb_directed_pkg::hn_tb_access_times(buffer, gb_port_feeder(MESH_DIM, 0), gb_port_feeder(
                                         MESH_DIM, 2 * MESH_DIM - 1), reads);
  landed = env.knobs.last_edge(3, low, high);
  report_handover_gaps("flow order");
  env.check(
      reads.size() == older_reads + younger_reads, $sformatf(
      "flow order: %0d feeder reads, %0d and %0d expected", reads.size(), older_reads, younger_reads
      ));
  env.check(landed >= 0 && flow_handovers.size() == 2, $sformatf(
            "flow order: input of %s landed at %0d, %0d compute starts",
            older.name,
            landed,
            flow_handovers.size()
            ));
  if (reads.size() > older_reads && landed >= 0) begin
    $display("flow order: input of %s landed at %0d, feeder reads %0d to %0d, then %0d to %0d",
             older.name, landed, reads[0], reads[older_reads-1], reads[older_reads], reads[$]);
    env.check(reads[0] > landed, $sformatf(
              "flow order: first feeder read at %0d comes after the older input landed at %0d",
              reads[0],
              landed
              ));
  end
  check_plan_output(older);
  check_plan_output(younger);
  env.check_flits("flow order");
  env.check_bus("flow order");
  env.check_idle("flow order");
  check_axil("flow order");
endtask
