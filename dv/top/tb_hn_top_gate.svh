// Gate-level layer test

// Count the cycles of the gate test, from the end of its first reset, in which a control output
// of the block is unknown
int gate_unknown_cycles;
bit gate_done;

function automatic bit gate_controls_known();
  return !$isunknown(
      {
        axil.awready,
        axil.wready,
        axil.bvalid,
        axil.arready,
        axil.rvalid,
        axil.irq,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready
      }
  );
endfunction

always @(posedge clk) begin
  if (test_name == "gate" && !gate_done && rst_n && !gate_controls_known()) begin
    if (gate_unknown_cycles < 4) $display("gate: unknown control output at cycle %0d", cycle);
    gate_unknown_cycles++;
  end
end

// Test: one job of a 3x3 convolution and a depthwise layer, short enough for the netlist
task automatic test_gate();
  hn_tb_directed_pkg::hn_tb_plan plans[$];
  hn_tb_directed_pkg::hn_tb_plan depthwise;
  hn_tb_directed_pkg::hn_tb_plan conv;
  int cursor;
  int first_index;
  bit seen;
  longint start_cycle;
  env.knobs.set_quiet();
  env.configure(8, 16);
  cursor = 0;

  // Check the control outputs after reset and the identity reads
  env.check(gate_controls_known(), "gate: every control output known after reset");

  // Depthwise 3x3 at stride 1, padded by the DMA
  depthwise = depthwise_plan("gate_dw", 8, 8, 8, 1, 1);
  depthwise.fill(env.rng, 1'b0, 6, 12);
  depthwise.model.run();
  depthwise.build_depthwise(env.rng, 1, 1, 1'b0);

  // 3x3 convolution of three input channels on PE rows of filter rows
  conv = conv_plan("gate_conv", 4 * MESH_DIM, 4 * MESH_DIM, 3, 16, 1, 1);
  conv.fill(env.rng, 1'b0, 10, 16);
  conv.model.run();
  conv.build_conv_rows(env.rng, MESH_DIM, 2);
  if (!stage_plan(depthwise, cursor) || !stage_plan(conv, cursor)) return;
  plans.push_back(depthwise);
  plans.push_back(conv);

  // Run both layers as one job. The netlist has no PE monitors, so the flit scoreboard runs in
  // RTL only.
  start_cycle = cycle;
  first_index = env.ring_tail;
  foreach (plans[i]) begin
`ifndef HN_GATE_SIM
    plans[i].predict_flits(env.flits);
`endif
    submit_plan(plans[i], 1'b1, 1'b1, 1'b1);
    env.check(plan_broken == 0, $sformatf("%s: legal by the rule model", plans[i].name));
  end
  finish_job(first_index, plans.size(), 60000, "gate", seen);
  $display("gate: job of %0d layers took %0d cycles", plans.size(), cycle - start_cycle);
  if (seen) begin
    foreach (plans[i]) check_plan_output(plans[i]);
`ifndef HN_GATE_SIM
    env.check_flits("gate");
`endif
    env.check_bus("gate");
    env.check_idle("gate");
  end
  gate_done = 1'b1;
  env.check(gate_unknown_cycles == 0, $sformatf(
            "gate: %0d cycles with an unknown control output", gate_unknown_cycles));
  check_axil("gate");
endtask
