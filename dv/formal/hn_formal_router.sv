// Formal harness of one router of the 2x2 mesh

module hn_formal_router
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 2,
    parameter int ROW = 0,
    parameter int COL = 0,
    parameter bit PROGRESS = 1'b0,
    parameter int SINK_WAIT = 2
) (
    input logic clk,
    input hn_route_t [1:0] table_in,
    input logic [1:0] track_input_in,
    input logic track_pick,
    input logic [ROUTER_INPUTS-1:0] source_offer,
    input logic [ROUTER_INPUTS-1:0] source_last,
    input logic [ROUTER_OUTPUTS-1:0] sink_ready,
    input logic cfg_offer
);

  localparam int LocalPorts = 2;
  localparam int Outputs = ROUTER_OUT_LOCAL0 + LocalPorts;

  // Order classes of the tracked input's flits
  localparam logic [1:0] ClassBefore = 2'd0;
  localparam logic [1:0] ClassTracked = 2'd1;
  localparam logic [1:0] ClassAfter = 2'd2;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Take the symbolic tables, one per layer parity, and the tracked input in reset
  hn_route_t [1:0] table_c;
  logic [1:0] track_input_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_c <= table_in;
      track_input_c <= track_input_in;
    end
  end

  // Input that one selection names, or none
  function automatic logic [2:0] select_input(hn_route_sel_e select);
    case (select)
      ROUTE_FROM_WEST: return {1'b1, 2'(ROUTER_IN_WEST)};
      ROUTE_FROM_EAST: return {1'b1, 2'(ROUTER_IN_EAST)};
      ROUTE_FROM_NORTH: return {1'b1, 2'(ROUTER_IN_NORTH)};
      ROUTE_FROM_SOUTH: return {1'b1, 2'(ROUTER_IN_SOUTH)};
      default: return 3'b000;
    endcase
  endfunction

  // Selection of one output of a table entry
  function automatic hn_route_sel_e output_select(hn_route_t route, int out);
    case (out)
      ROUTER_OUT_NORTH: return route.north;
      ROUTER_OUT_SOUTH: return route.south;
      ROUTER_OUT_EAST: return route.east;
      ROUTER_OUT_WEST: return route.west;
      ROUTER_OUT_LOCAL0: return route.local0;
      default: return route.local1;
    endcase
  endfunction

  // Route rules of the specification at this position
  function automatic logic route_legal(hn_route_t route);
    logic legal;
    logic [ROUTER_INPUTS-1:0] has_source;
    legal = (route.reserved == '0);
    has_source = '0;
    has_source[ROUTER_IN_WEST] = 1'b1;
    has_source[ROUTER_IN_EAST] = 1'b1;
    has_source[ROUTER_IN_NORTH] = (ROW > 0);
    has_source[ROUTER_IN_SOUTH] = (ROW < MESH_DIM - 1);
    for (int out = 0; out < ROUTER_OUTPUTS; out++) begin
      logic [2:0] picked;
      legal &= (output_select(route, out) <= ROUTE_FROM_SOUTH);
      picked = select_input(output_select(route, out));
      legal &= !picked[2] || has_source[picked[1:0]];
    end
    legal &= (route.east == ROUTE_NONE) || ((route.east == ROUTE_FROM_WEST) && (COL < MESH_DIM - 1));
    legal &= (route.west == ROUTE_NONE) || ((route.west == ROUTE_FROM_EAST) && (COL > 0));
    legal &= (route.north == ROUTE_NONE) || ((route.north != ROUTE_FROM_NORTH) && (ROW > 0));
    legal &= (route.south == ROUTE_NONE) ||
        ((route.south != ROUTE_FROM_SOUTH) && (ROW < MESH_DIM - 1));
    return legal;
  endfunction

  // Inputs that a table entry uses
  function automatic logic [ROUTER_INPUTS-1:0] inputs_used(hn_route_t route);
    logic [ROUTER_INPUTS-1:0] used;
    used = '0;
    for (int out = 0; out < ROUTER_OUTPUTS; out++) begin
      logic [2:0] picked;
      picked = select_input(output_select(route, out));
      if (picked[2]) begin
        used[picked[1:0]] = 1'b1;
      end
    end
    return used;
  endfunction

  // Constrain both tables to the route rules
  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      assume (route_legal(table_c[parity]));
    end
  end

  // Configuration, one layer after the other with alternating parity, whenever the shadow is free
  logic cfg_load;
  logic cfg_parity_q;
  logic shadow_empty;

  assign cfg_load = cfg_offer & shadow_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_parity_q <= 1'b0;
    end else if (cfg_load) begin
      cfg_parity_q <= ~cfg_parity_q;
    end
  end

  // Sources: each input sends its layers in order and skips a layer the table does not use it in.
  // This stands for the two route rules that the mesh proof assumes: the link rule (a link output
  // is selected exactly when the router behind it selects the matching input, and the reverse)
  // and the feeder rule (a feeder sends in a layer exactly when its edge input is selected).
  logic [ROUTER_INPUTS-1:0] source_parity_q;
  logic [ROUTER_INPUTS-1:0] source_enabled;
  logic [ROUTER_INPUTS-1:0] source_valid;
  logic [ROUTER_INPUTS-1:0] source_ready;
  logic [ROUTER_INPUTS-1:0] source_take;
  hn_flit_t [ROUTER_INPUTS-1:0] source_flit;
  logic tracking_q;
  logic track_parity_q;
  logic [ROUTER_INPUTS-1:0][1:0] source_class;
  logic [1:0][ROUTER_INPUTS-1:0] used;

  assign used[0] = inputs_used(table_c[0]);
  assign used[1] = inputs_used(table_c[1]);

  always_comb begin
    for (int port = 0; port < ROUTER_INPUTS; port++) begin
      source_enabled[port] = used[source_parity_q[port]][port];
      source_valid[port] = source_enabled[port] & source_offer[port];
      source_take[port] = source_valid[port] & source_ready[port];
      if (port != 32'(track_input_c)) begin
        source_class[port] = ClassBefore;
      end else if (tracking_q) begin
        source_class[port] = ClassAfter;
      end else if (track_pick) begin
        source_class[port] = ClassTracked;
      end else begin
        source_class[port] = ClassBefore;
      end
      source_flit[port] = '0;
      source_flit[port].tag.layer_parity = source_parity_q[port];
      source_flit[port].tag.last = source_last[port];
      source_flit[port].data[1:0] = 2'(port);
      source_flit[port].data[3:2] = source_class[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_parity_q <= '0;
    end else begin
      for (int port = 0; port < ROUTER_INPUTS; port++) begin
        if (!source_enabled[port] || (source_take[port] && source_last[port])) begin
          source_parity_q[port] <= ~source_parity_q[port];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      track_parity_q <= 1'b0;
    end else if (source_take[track_input_c] && !tracking_q && track_pick) begin
      tracking_q <= 1'b1;
      track_parity_q <= source_parity_q[track_input_c];
    end
  end

  // Design under proof
  logic [Outputs-1:0] out_valid;
  logic [Outputs-1:0] out_ready;
  hn_flit_t [Outputs-1:0] out_flit;

  always_comb begin
    out_ready = sink_ready;
    out_ready[ROUTER_OUT_NORTH] &= (ROW > 0);
    out_ready[ROUTER_OUT_SOUTH] &= (ROW < MESH_DIM - 1);
    out_ready[ROUTER_OUT_EAST] &= (COL < MESH_DIM - 1);
    out_ready[ROUTER_OUT_WEST] &= (COL > 0);
  end

  logic [ROUTER_INPUTS-1:0] in_valid;

  always_comb begin
    in_valid = source_valid;
    in_valid[ROUTER_IN_NORTH] &= (ROW > 0);
    in_valid[ROUTER_IN_SOUTH] &= (ROW < MESH_DIM - 1);
  end

  hn_router #(
      .MESH_DIM   (MESH_DIM),
      .ROW        (ROW),
      .COL        (COL),
      .LOCAL_PORTS(LocalPorts)
  ) u_router (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .cfg_load    (cfg_load),
      .cfg_route   (table_c[cfg_parity_q]),
      .cfg_parity  (cfg_parity_q),
      .shadow_empty(shadow_empty),
      .in_valid    (in_valid),
      .in_ready    (source_ready),
      .in_flit     (source_flit),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_flit    (out_flit)
  );

  // Tracked flit at each output
  logic [Outputs-1:0] take;
  logic [Outputs-1:0] expected;
  logic [Outputs-1:0] got_q;
  logic [Outputs-1:0][2:0] flit_origin;

  always_comb begin
    for (int out = 0; out < Outputs; out++) begin
      logic [1:0][2:0] layer_origin;
      take[out] = out_valid[out] & out_ready[out];
      layer_origin[0] = select_input(output_select(table_c[0], out));
      layer_origin[1] = select_input(output_select(table_c[1], out));
      flit_origin[out] = layer_origin[out_flit[out].tag.layer_parity];
      expected[out] = (layer_origin[track_parity_q] == {1'b1, track_input_c});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_q <= '0;
    end else begin
      for (int out = 0; out < Outputs; out++) begin
        if (take[out] && (out_flit[out].data[1:0] == track_input_c)
            && (out_flit[out].data[3:2] == ClassTracked)) begin
          got_q[out] <= 1'b1;
        end
      end
    end
  end

  // Each output carries only the input its layer's table selects, the tracked flit once, and
  // no flit of the tracked input ahead of it or behind it out of order
  logic delivery_ok;

  always_comb begin
    delivery_ok = 1'b1;
    for (int out = 0; out < Outputs; out++) begin
      if (take[out]) begin
        delivery_ok &= (flit_origin[out] == {1'b1, out_flit[out].data[1:0]});
        if (out_flit[out].data[1:0] == track_input_c) begin
          case (out_flit[out].data[3:2])
            ClassTracked: begin
              delivery_ok &= tracking_q && expected[out] && !got_q[out]
                  && (out_flit[out].tag.layer_parity == track_parity_q);
            end
            ClassBefore: delivery_ok &= !got_q[out];
            default: delivery_ok &= !expected[out] || got_q[out];
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (delivery_ok);
    end
  end

  // Strengthening invariants, so that the delivery assertion is inductive
  function automatic logic [ROUTER_INPUTS-1:0] select_mask(hn_route_sel_e select);
    logic [2:0] picked;
    logic [ROUTER_INPUTS-1:0] mask;
    picked = select_input(select);
    mask   = '0;
    if (picked[2]) begin
      mask[picked[1:0]] = 1'b1;
    end
    return mask;
  endfunction

  logic [1:0][Outputs-1:0][ROUTER_INPUTS-1:0] table_mask;
  logic [ROUTER_INPUTS-1:0][1:0] stage_count;
  logic [ROUTER_INPUTS-1:0] stage_read;
  logic [ROUTER_INPUTS-1:0] stage_write;
  hn_flit_t [ROUTER_INPUTS-1:0][1:0] stage_entry;
  logic [ROUTER_INPUTS-1:0] head_pass;
  logic invariant_ok;

  for (genvar port = 0; port < ROUTER_INPUTS; port++) begin : g_stage
    assign stage_count[port] = u_router.g_input[port].u_stage.count_q;
    assign stage_read[port] = u_router.g_input[port].u_stage.rd_ptr_q;
    assign stage_write[port] = u_router.g_input[port].u_stage.wr_ptr_q;
    assign stage_entry[port][0] =
        u_router.g_input[port].u_stage.entry_data_q[u_router.g_input[port].u_stage.rd_ptr_q];
    assign stage_entry[port][1] =
        u_router.g_input[port].u_stage.entry_data_q[~u_router.g_input[port].u_stage.rd_ptr_q];
  end

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      for (int out = 0; out < Outputs; out++) begin
        table_mask[parity][out] = select_mask(output_select(table_c[parity], out));
      end
    end
    for (int port = 0; port < ROUTER_INPUTS; port++) begin
      head_pass[port] = (stage_count[port] != 2'd0) && u_router.active_valid_q &&
          !u_router.input_done_q[port] &&
          (stage_entry[port][0].tag.layer_parity == u_router.active_parity_q);
    end
  end

  always_comb begin
    logic tracked_held;
    logic tracked_head;
    invariant_ok = 1'b1;
    tracked_held = 1'b0;
    tracked_head = 1'b0;

    // Stage pointers and levels
    for (int port = 0; port < ROUTER_INPUTS; port++) begin
      invariant_ok &= (stage_count[port] <= 2'd2);
      invariant_ok &= (stage_write[port] == (stage_read[port] ^ stage_count[port][0]));
      if ((port == ROUTER_IN_NORTH && ROW == 0) || (port == ROUTER_IN_SOUTH && ROW == MESH_DIM - 1))
      begin
        invariant_ok &= (stage_count[port] == 2'd0);
      end
    end

    // Active and shadow tables follow the symbolic tables
    if (u_router.active_valid_q) begin
      invariant_ok &= (u_router.active_select_q == table_mask[u_router.active_parity_q]);
    end else begin
      invariant_ok &= (u_router.active_select_q == '0);
    end
    if (u_router.shadow_valid_q) begin
      invariant_ok &= (u_router.shadow_select_q == table_mask[u_router.shadow_parity_q]);
    end

    // An output marked sent still faces the head it took
    for (int out = 0; out < Outputs; out++) begin
      if (u_router.output_sent_q[out]) begin
        invariant_ok &= ((u_router.active_select_q[out] & head_pass) != '0);
      end
    end

    // Marks of queued flits
    for (int port = 0; port < ROUTER_INPUTS; port++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (32'(stage_count[port]) > slot) begin
          invariant_ok &= (stage_entry[port][slot].data[1:0] == 2'(port));
          invariant_ok &= (stage_entry[port][slot].data[3:2] != 2'd3);
          if ((port != 32'(track_input_c)) || !tracking_q) begin
            invariant_ok &= (stage_entry[port][slot].data[3:2] == ClassBefore);
          end
          if ((port == 32'(track_input_c)) &&
              (stage_entry[port][slot].data[3:2] == ClassTracked)) begin
            invariant_ok &= (stage_entry[port][slot].tag.layer_parity == track_parity_q);
            tracked_held = 1'b1;
            tracked_head |= (slot == 0);
          end
        end
      end
    end

    // Order of the tracked input's queue
    for (int port = 0; port < ROUTER_INPUTS; port++) begin
      if ((port == 32'(track_input_c)) && (stage_count[port] == 2'd2) &&
          (stage_entry[port][0].data[3:2] != ClassBefore)) begin
        invariant_ok &= (stage_entry[port][1].data[3:2] == ClassAfter);
      end
      if ((port == 32'(track_input_c)) && tracking_q && !tracked_held) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (32'(stage_count[port]) > slot) begin
            invariant_ok &= (stage_entry[port][slot].data[3:2] == ClassAfter);
          end
        end
      end
    end

    // Outputs that took the tracked flit
    if (!tracking_q) begin
      invariant_ok &= (got_q == '0);
    end else if (!tracked_held) begin
      invariant_ok &= (got_q == expected);
    end else if (!tracked_head) begin
      invariant_ok &= (got_q == '0);
    end else begin
      for (int out = 0; out < Outputs; out++) begin
        invariant_ok &= (got_q[out] ==
            (u_router.output_sent_q[out] && u_router.active_select_q[out][track_input_c]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (invariant_ok);
    end
  end

  // Progress: with every output ready at least once every SINK_WAIT cycles, a head that may pass
  // leaves within SINK_WAIT cycles, whatever the sources and the configuration do
  if (PROGRESS) begin : g_progress
    localparam int WaitW = $clog2(SINK_WAIT + 1);

    logic [Outputs-1:0] output_exists;
    logic [Outputs-1:0][WaitW-1:0] sink_wait_q;
    logic [ROUTER_INPUTS-1:0] head_free;
    logic [ROUTER_INPUTS-1:0][WaitW-1:0] head_wait_q;
    logic progress_ok;

    always_comb begin
      output_exists = '1;
      output_exists[ROUTER_OUT_NORTH] = (ROW > 0);
      output_exists[ROUTER_OUT_SOUTH] = (ROW < MESH_DIM - 1);
      output_exists[ROUTER_OUT_EAST] = (COL < MESH_DIM - 1);
      output_exists[ROUTER_OUT_WEST] = (COL > 0);
    end

    // Count the cycles each output has not been ready, and limit them
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sink_wait_q <= '0;
      end else begin
        for (int out = 0; out < Outputs; out++) begin
          if (out_ready[out]) begin
            sink_wait_q[out] <= '0;
          end else if (sink_wait_q[out] != WaitW'(SINK_WAIT)) begin
            sink_wait_q[out] <= sink_wait_q[out] + 1'b1;
          end
        end
      end
    end

    always_comb begin
      for (int out = 0; out < Outputs; out++) begin
        assume (!output_exists[out] || out_ready[out] ||
                (sink_wait_q[out] < WaitW'(SINK_WAIT - 1)));
      end
    end

    // Count the cycles each head has been free to pass without leaving
    always_comb begin
      for (int port = 0; port < ROUTER_INPUTS; port++) begin
        head_free[port] = head_pass[port] && ((u_router.active_select_q[0][port] ||
            u_router.active_select_q[1][port] || u_router.active_select_q[2][port] ||
            u_router.active_select_q[3][port] || u_router.active_select_q[4][port] ||
            u_router.active_select_q[5][port]));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wait_q <= '0;
      end else begin
        for (int port = 0; port < ROUTER_INPUTS; port++) begin
          if (!head_free[port] || u_router.input_pop[port]) begin
            head_wait_q[port] <= '0;
          end else if (head_wait_q[port] != WaitW'(SINK_WAIT)) begin
            head_wait_q[port] <= head_wait_q[port] + 1'b1;
          end
        end
      end
    end

    // A free head leaves by its SINK_WAIT-th cycle, and each branch that has not taken it yet
    // was not ready in any cycle of its wait
    always_comb begin
      progress_ok = 1'b1;
      for (int port = 0; port < ROUTER_INPUTS; port++) begin
        if (head_free[port]) begin
          progress_ok &= (head_wait_q[port] < WaitW'(SINK_WAIT));
          for (int out = 0; out < Outputs; out++) begin
            if (u_router.active_select_q[out][port] && !u_router.output_sent_q[out]) begin
              progress_ok &= (sink_wait_q[out] >= head_wait_q[port]);
            end
          end
        end else begin
          progress_ok &= (head_wait_q[port] == '0);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (progress_ok);
      end
    end
  end

endmodule
