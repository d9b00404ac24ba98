// Mesh unit test

module tb_hn_mesh_unit
  import hn_pkg::*;
#(
    parameter string NAME = "mesh4",
    parameter int MESH_DIM = 4,
    parameter int LOCAL_PORTS = 2,
    parameter int LAYERS = 10
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int Nodes = MESH_DIM * MESH_DIM;
  localparam int Sources = (LOCAL_PORTS == 1) ? 1 : 2 * MESH_DIM;
  localparam int Outputs = ROUTER_OUT_LOCAL0 + LOCAL_PORTS;
  localparam int StallLimit = 5000;

  // Input sides, numbered as the route selections
  localparam int FromWest = 1;
  localparam int FromEast = 2;
  localparam int FromNorth = 3;
  localparam int FromSouth = 4;

  // Start the reset high, so that asserting it at time zero is a falling edge that clears

  // every flop at once

  logic rst_n = 1'b1;
  logic flush;
  logic cfg_valid;
  logic cfg_ready;
  hn_mesh_cfg_t cfg;
  logic [MESH_DIM-1:0] west_valid;
  logic [MESH_DIM-1:0] west_ready;
  hn_flit_t [MESH_DIM-1:0] west_flit;
  logic [MESH_DIM-1:0] east_valid;
  logic [MESH_DIM-1:0] east_ready;
  hn_flit_t [MESH_DIM-1:0] east_flit;
  logic [Nodes-1:0][LOCAL_PORTS-1:0] local_valid;
  logic [Nodes-1:0][LOCAL_PORTS-1:0] local_ready;
  hn_flit_t [Nodes-1:0][LOCAL_PORTS-1:0] local_flit;

  hn_mesh #(
      .MESH_DIM   (MESH_DIM),
      .LOCAL_PORTS(LOCAL_PORTS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_valid  (cfg_valid),
      .cfg_ready  (cfg_ready),
      .cfg        (cfg),
      .west_valid (west_valid),
      .west_ready (west_ready),
      .west_flit  (west_flit),
      .east_valid (east_valid),
      .east_ready (east_ready),
      .east_flit  (east_flit),
      .local_valid(local_valid),
      .local_ready(local_ready),
      .local_flit (local_flit),
      .flush      (flush)
  );

  // Scoreboard state
  int table_sel[Nodes][Outputs];
  int saved_sel[Nodes][Outputs];
  bit reach_hit[Nodes][LOCAL_PORTS];
  hn_mesh_cfg_t cfg_queue[$];
  hn_flit_t source_queue[Sources][$];
  hn_flit_t expect_queue[Nodes][LOCAL_PORTS][$];
  logic [Sources-1:0] source_valid;
  hn_flit_t source_flit[Sources];
  int ready_percent[Nodes][LOCAL_PORTS];
  int source_percent;
  longint cycle;
  longint last_progress;
  int errors;
  int delivered;
  int multicast_flits;
  int layer_count;
  int epoch;

  // Edge entry of each source
  function automatic void source_entry(input int source, output int row, output int col,
                                       output int side);
    if (source < MESH_DIM) begin
      row  = source;
      col  = 0;
      side = FromWest;
    end else begin
      row  = source - MESH_DIM;
      col  = MESH_DIM - 1;
      side = FromEast;
    end
  endfunction

  // Neighbour reached through a network output
  function automatic void neighbour(input int row, input int col, input int out,
                                    output int next_row, output int next_col, output int next_side);
    next_row  = row;
    next_col  = col;
    next_side = 0;
    case (out)
      ROUTER_OUT_NORTH: begin
        next_row  = row - 1;
        next_side = FromSouth;
      end
      ROUTER_OUT_SOUTH: begin
        next_row  = row + 1;
        next_side = FromNorth;
      end
      ROUTER_OUT_EAST: begin
        next_col  = col + 1;
        next_side = FromWest;
      end
      default: begin
        next_col  = col - 1;
        next_side = FromEast;
      end
    endcase
  endfunction

  // Grow a random legal tree from one source into the free outputs
  function automatic bit grow_tree(int source);
    int stack_row [$];
    int stack_col [$];
    int stack_side[$];
    int row;
    int col;
    int side;
    source_entry(source, row, col, side);
    stack_row.push_back(row);
    stack_col.push_back(col);
    stack_side.push_back(side);
    while (stack_row.size() > 0) begin
      int node;
      int candidates[$];
      int chosen[$];
      row  = stack_row.pop_back();
      col  = stack_col.pop_back();
      side = stack_side.pop_back();
      node = row * MESH_DIM + col;
      if (side == FromWest && col < MESH_DIM - 1) candidates.push_back(ROUTER_OUT_EAST);
      if (side == FromEast && col > 0) candidates.push_back(ROUTER_OUT_WEST);
      if ((side == FromWest || side == FromEast || side == FromSouth) && row > 0) begin
        candidates.push_back(ROUTER_OUT_NORTH);
      end
      if ((side == FromWest || side == FromEast || side == FromNorth) && row < MESH_DIM - 1) begin
        candidates.push_back(ROUTER_OUT_SOUTH);
      end
      for (int port = 0; port < LOCAL_PORTS; port++) begin
        candidates.push_back(ROUTER_OUT_LOCAL0 + port);
      end
      for (int index = candidates.size() - 1; index >= 0; index--) begin
        if (table_sel[node][candidates[index]] != 0) candidates.delete(index);
      end
      if (candidates.size() == 0) return 1'b0;
      foreach (candidates[index]) begin
        int percent;
        percent = (candidates[index] >= ROUTER_OUT_LOCAL0) ? 45 : 35;
        if ($urandom_range(99) < percent) chosen.push_back(candidates[index]);
      end
      if (chosen.size() == 0) chosen.push_back(candidates[$urandom_range(candidates.size()-1)]);
      foreach (chosen[index]) begin
        table_sel[node][chosen[index]] = side;
        if (chosen[index] < ROUTER_OUT_LOCAL0) begin
          int next_row;
          int next_col;
          int next_side;
          neighbour(row, col, chosen[index], next_row, next_col, next_side);
          stack_row.push_back(next_row);
          stack_col.push_back(next_col);
          stack_side.push_back(next_side);
        end
      end
    end
    return 1'b1;
  endfunction

  // Selection of one output in a packed table, read back from the configuration
  function automatic int table_select(hn_mesh_cfg_t mesh_cfg, int node, int out);
    hn_route_t route;
    route = hn_route_t'(mesh_cfg.routes[(node/MESH_DIM)*MAX_MESH_DIM+(node%MESH_DIM)]);
    case (out)
      ROUTER_OUT_NORTH: return int'(route.north);
      ROUTER_OUT_SOUTH: return int'(route.south);
      ROUTER_OUT_EAST: return int'(route.east);
      ROUTER_OUT_WEST: return int'(route.west);
      ROUTER_OUT_LOCAL0: return int'(route.local0);
      default: return int'(route.local1);
    endcase
  endfunction

  // Walk the configured table from a source and mark every local port it reaches
  function automatic void walk_reach(hn_mesh_cfg_t mesh_cfg, int source);
    int stack_row [$];
    int stack_col [$];
    int stack_side[$];
    int row;
    int col;
    int side;
    foreach (reach_hit[node, port]) reach_hit[node][port] = 1'b0;
    source_entry(source, row, col, side);
    stack_row.push_back(row);
    stack_col.push_back(col);
    stack_side.push_back(side);
    while (stack_row.size() > 0) begin
      int node;
      row  = stack_row.pop_back();
      col  = stack_col.pop_back();
      side = stack_side.pop_back();
      node = row * MESH_DIM + col;
      for (int out = 0; out < Outputs; out++) begin
        if (table_select(mesh_cfg, node, out) == side) begin
          if (out >= ROUTER_OUT_LOCAL0) begin
            if (reach_hit[node][out-ROUTER_OUT_LOCAL0])
              $fatal(1, "%s: local port reached twice", NAME);
            reach_hit[node][out-ROUTER_OUT_LOCAL0] = 1'b1;
          end else begin
            int next_row;
            int next_col;
            int next_side;
            neighbour(row, col, out, next_row, next_col, next_side);
            stack_row.push_back(next_row);
            stack_col.push_back(next_col);
            stack_side.push_back(next_side);
          end
        end
      end
    end
  endfunction

  // Build one layer: table, flits per source, expected flits per local port
  task automatic build_layer();
    bit enabled[Sources];
    hn_mesh_cfg_t mesh_cfg;
    hn_route_t route;
    int parity;
    parity = layer_count % 2;
    foreach (table_sel[node, out]) table_sel[node][out] = 0;
    for (int source = 0; source < Sources; source++) begin
      enabled[source] = ($urandom_range(99) < 80);
      if (enabled[source]) begin
        saved_sel = table_sel;
        if (!grow_tree(source)) begin
          table_sel = saved_sel;
          enabled[source] = 1'b0;
        end
      end
    end
    mesh_cfg = '0;
    mesh_cfg.layer_parity = parity[0];
    for (int node = 0; node < Nodes; node++) begin
      route = '0;
      route.north = hn_route_sel_e'(table_sel[node][ROUTER_OUT_NORTH]);
      route.south = hn_route_sel_e'(table_sel[node][ROUTER_OUT_SOUTH]);
      route.east = hn_route_sel_e'(table_sel[node][ROUTER_OUT_EAST]);
      route.west = hn_route_sel_e'(table_sel[node][ROUTER_OUT_WEST]);
      route.local0 = hn_route_sel_e'(table_sel[node][ROUTER_OUT_LOCAL0]);
      if (LOCAL_PORTS > 1) route.local1 = hn_route_sel_e'(table_sel[node][Outputs-1]);
      mesh_cfg.routes[(node/MESH_DIM)*MAX_MESH_DIM+(node%MESH_DIM)] = route;
    end
    cfg_queue.push_back(mesh_cfg);
    for (int source = 0; source < Sources; source++) begin
      if (enabled[source]) begin
        int flits;
        int targets;
        flits = $urandom_range(24, 1);
        walk_reach(mesh_cfg, source);
        targets = 0;
        foreach (reach_hit[node, port]) targets += int'(reach_hit[node][port]);
        if (targets == 0) $fatal(1, "%s: enabled source %0d reaches no port", NAME, source);
        for (int index = 0; index < flits; index++) begin
          hn_flit_t flit;
          flit.tag.layer_parity = parity[0];
          flit.tag.pass_parity = 1'($urandom_range(1));
          flit.tag.last = (index == flits - 1);
          flit.tag.row_all = 1'($urandom_range(1));
          flit.tag.col_all = 1'($urandom_range(1));
          flit.tag.row = 8'($urandom);
          flit.tag.col = 8'($urandom);
          flit.data = {8'(epoch), 8'(layer_count), 8'(source), 8'(index), 32'($urandom)};
          source_queue[source].push_back(flit);
          foreach (reach_hit[node, port]) begin
            if (reach_hit[node][port]) expect_queue[node][port].push_back(flit);
          end
          if (targets > 1) multicast_flits++;
        end
      end
    end
    layer_count++;
  endtask

  // Randomise backpressure for a phase
  task automatic pick_rates();
    foreach (ready_percent[node, port]) begin
      case ($urandom_range(
          3
      ))
        0: ready_percent[node][port] = 100;
        1: ready_percent[node][port] = 80;
        2: ready_percent[node][port] = 50;
        default: ready_percent[node][port] = 15;
      endcase
    end
    source_percent = $urandom_range(100, 60);
  endtask

  function automatic bit all_drained();
    foreach (source_queue[source]) if (source_queue[source].size() != 0) return 1'b0;
    foreach (expect_queue[node, port]) if (expect_queue[node][port].size() != 0) return 1'b0;
    return (cfg_queue.size() == 0) && !cfg_valid;
  endfunction

  function automatic void clear_queues();
    foreach (source_queue[source]) source_queue[source].delete();
    foreach (expect_queue[node, port]) expect_queue[node][port].delete();
    cfg_queue.delete();
  endfunction

  // Configuration driver
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cfg_valid <= 1'b0;
    end else begin
      logic taken;
      taken = cfg_valid && cfg_ready;
      if (taken) last_progress = cycle;
      if (!cfg_valid || taken) begin
        if (cfg_queue.size() > 0) begin
          cfg <= cfg_queue.pop_front();
          cfg_valid <= 1'b1;
        end else begin
          cfg_valid <= 1'b0;
        end
      end
    end
  end

  // Edge source drivers
  always_comb begin
    west_valid = '0;
    east_valid = '0;
    west_flit  = '0;
    east_flit  = '0;
    for (int source = 0; source < Sources; source++) begin
      if (source < MESH_DIM) begin
        west_valid[source] = source_valid[source];
        west_flit[source]  = source_flit[source];
      end else begin
        east_valid[source-MESH_DIM] = source_valid[source];
        east_flit[source-MESH_DIM]  = source_flit[source];
      end
    end
  end

  always @(posedge clk) begin
    for (int source = 0; source < Sources; source++) begin
      logic ready;
      ready = (source < MESH_DIM) ? west_ready[source] : east_ready[source-MESH_DIM];
      if (!rst_n || flush) begin
        source_valid[source] <= 1'b0;
      end else begin
        logic taken;
        taken = source_valid[source] && ready;
        if (taken) begin
          void'(source_queue[source].pop_front());
          last_progress = cycle;
        end
        if (!source_valid[source] || taken) begin
          if (source_queue[source].size() > 0 && $urandom_range(99) < source_percent) begin
            source_valid[source] <= 1'b1;
            source_flit[source]  <= source_queue[source][0];
          end else begin
            source_valid[source] <= 1'b0;
          end
        end
      end
    end
  end

  // Local port sinks and the scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int node = 0; node < Nodes; node++) begin
      for (int port = 0; port < LOCAL_PORTS; port++) begin
        if (rst_n && !flush && local_valid[node][port] && local_ready[node][port]) begin
          last_progress = cycle;
          if (expect_queue[node][port].size() == 0) begin
            $display("%s: ERROR unexpected flit %h at router %0d port %0d", NAME,
                     local_flit[node][port], node, port);
            errors++;
          end else if (local_flit[node][port] !== expect_queue[node][port][0]) begin
            $display("%s: ERROR router %0d port %0d got %h expected %h", NAME, node, port,
                     local_flit[node][port], expect_queue[node][port][0]);
            errors++;
            void'(expect_queue[node][port].pop_front());
          end else begin
            void'(expect_queue[node][port].pop_front());
            delivered++;
          end
        end
        local_ready[node][port] <= ($urandom_range(99) < ready_percent[node][port]);
      end
    end
  end

  // Wait until every flit is delivered, or report a hang
  task automatic run_to_drain(string phase);
    while (!all_drained() && (cycle - last_progress) < longint'(StallLimit)) @(negedge clk);
    repeat (50) @(negedge clk);
    if (!all_drained()) begin
      $display("%s: ERROR %s hung with flits outstanding", NAME, phase);
      foreach (expect_queue[node, port]) begin
        if (expect_queue[node][port].size() != 0) begin
          $display("%s:   router %0d port %0d waits for %0d flits", NAME, node, port,
                   expect_queue[node][port].size());
        end
      end
      errors++;
    end
  endtask

  task automatic finish_phase(string phase, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("%s: %s passed (%0d flits delivered, %0d multicast)", NAME, phase, delivered,
               multicast_flits);
    end else begin
      failed++;
      $display("%s: %s FAILED (%0d errors)", NAME, phase, errors - errors_before);
    end
  endtask

  initial begin
    int errors_before;
    done = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    delivered = 0;
    multicast_flits = 0;
    layer_count = 0;
    epoch = 0;
    cycle = 0;
    last_progress = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    cfg = '0;
    foreach (source_flit[source]) source_flit[source] = '0;
    foreach (ready_percent[node, port]) ready_percent[node][port] = 100;
    source_percent = 100;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Back-to-back layers under full rate
    errors_before = errors;
    $display("%s: back-to-back layers at full rate", NAME);
    for (int layer = 0; layer < LAYERS; layer++) build_layer();
    run_to_drain("full rate");
    finish_phase("full rate", errors_before);

    // Back-to-back layers under random backpressure, rates changed per batch
    errors_before = errors;
    $display("%s: back-to-back layers with backpressure", NAME);
    for (int batch = 0; batch < 4; batch++) begin
      pick_rates();
      for (int layer = 0; layer < LAYERS; layer++) build_layer();
      run_to_drain("backpressure");
    end
    finish_phase("backpressure", errors_before);

    // Flush under traffic, then fresh layers from empty tables
    errors_before = errors;
    $display("%s: flush under traffic", NAME);
    for (int round = 0; round < 3; round++) begin
      pick_rates();
      for (int layer = 0; layer < 4; layer++) build_layer();
      repeat ($urandom_range(120, 10)) @(negedge clk);
      flush = 1'b1;
      clear_queues();
      repeat ($urandom_range(3, 1)) @(negedge clk);
      clear_queues();
      flush = 1'b0;
      epoch++;
      layer_count   = 0;
      last_progress = cycle;
      for (int layer = 0; layer < 4; layer++) build_layer();
      run_to_drain("flush");
    end
    finish_phase("flush", errors_before);

    // Reset under traffic, then fresh layers, with the configuration port and the edges closed in
    // reset
    errors_before = errors;
    $display("%s: reset under traffic", NAME);
    pick_rates();
    for (int layer = 0; layer < 4; layer++) build_layer();
    repeat ($urandom_range(120, 10)) @(negedge clk);
    rst_n = 1'b0;
    clear_queues();
    repeat (3) begin
      @(negedge clk);
      if (cfg_ready) begin
        $display("%s: ERROR configuration ready in reset", NAME);
        errors++;
      end
      if (west_ready != '0 || east_ready != '0) begin
        $display("%s: ERROR edge inputs ready in reset (west %b, east %b)", NAME, west_ready,
                 east_ready);
        errors++;
      end
    end
    rst_n = 1'b1;
    epoch++;
    layer_count   = 0;
    last_progress = cycle;
    for (int layer = 0; layer < 4; layer++) build_layer();
    run_to_drain("reset");
    finish_phase("reset", errors_before);

    done = 1'b1;
  end

endmodule
