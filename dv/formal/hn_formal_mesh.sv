// Formal harness of the 2x2 mesh

module hn_formal_mesh
  import hn_pkg::*;
#(
    parameter bit PROGRESS = 1'b0,
    parameter bit CHECK_BOUND = 1'b1,
    parameter int SINK_WAIT = 2,
    parameter int LAYER_FLITS = 2,
    parameter int SWITCH_BOUND = 11,
    parameter int PATH_BOUND = 8,
    parameter int BOUND = 2 * SWITCH_BOUND + PATH_BOUND
) (
    input logic clk,
    input hn_route_t [1:0][2*2-1:0] table_in,
    input logic [1:0] track_source_in,
    input logic track_pick,
    input logic [2*2-1:0] source_offer,
    input logic [2*2-1:0] source_last,
    input logic [2*2-1:0][1:0] sink_ready,
    input logic cfg_offer
);

  localparam int MeshDim = 2;
  localparam int Routers = MeshDim * MeshDim;
  localparam int LocalPorts = 2;
  localparam int Sources = 2 * MeshDim;
  localparam int Ports = Routers * LocalPorts;

  // Order classes of the tracked source's flits
  localparam logic [1:0] ClassBefore = 2'd0;
  localparam logic [1:0] ClassTracked = 2'd1;
  localparam logic [1:0] ClassAfter = 2'd2;

  typedef struct packed {
    logic valid;
    logic [1:0] source;
  } hn_origin_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Take the symbolic route tables, one per layer parity, and the tracked source in reset
  hn_route_t [1:0][Routers-1:0] table_c;
  logic [1:0] track_source_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_c <= table_in;
      track_source_c <= track_source_in;
    end
  end

  // Input selected by one output of a table entry, as a one-hot mask
  function automatic logic [ROUTER_INPUTS-1:0] input_mask(hn_route_sel_e select);
    logic [ROUTER_INPUTS-1:0] mask;
    mask = '0;
    case (select)
      ROUTE_FROM_WEST: mask[ROUTER_IN_WEST] = 1'b1;
      ROUTE_FROM_EAST: mask[ROUTER_IN_EAST] = 1'b1;
      ROUTE_FROM_NORTH: mask[ROUTER_IN_NORTH] = 1'b1;
      ROUTE_FROM_SOUTH: mask[ROUTER_IN_SOUTH] = 1'b1;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  // Inputs that any output of a table entry selects
  function automatic logic [ROUTER_INPUTS-1:0] inputs_used(hn_route_t route);
    return input_mask(route.north) | input_mask(route.south) | input_mask(route.east) |
        input_mask(route.west) | input_mask(route.local0) | input_mask(route.local1);
  endfunction

  // Route rules of the specification at one router of the activation network
  function automatic logic route_legal(hn_route_t route, int row, int col);
    logic legal;
    logic [ROUTER_INPUTS-1:0] has_source;
    legal = (route.reserved == '0);
    has_source = '0;
    has_source[ROUTER_IN_WEST] = 1'b1;
    has_source[ROUTER_IN_EAST] = 1'b1;
    has_source[ROUTER_IN_NORTH] = (row > 0);
    has_source[ROUTER_IN_SOUTH] = (row < MeshDim - 1);
    for (int out = 0; out < ROUTER_OUTPUTS; out++) begin
      hn_route_sel_e select;
      case (out)
        ROUTER_OUT_NORTH: select = route.north;
        ROUTER_OUT_SOUTH: select = route.south;
        ROUTER_OUT_EAST: select = route.east;
        ROUTER_OUT_WEST: select = route.west;
        ROUTER_OUT_LOCAL0: select = route.local0;
        default: select = route.local1;
      endcase
      legal &= (select <= ROUTE_FROM_SOUTH);
      legal &= ((input_mask(select) & ~has_source) == '0);
    end
    legal &= (route.east == ROUTE_NONE) || ((route.east == ROUTE_FROM_WEST) && (col < MeshDim - 1));
    legal &= (route.west == ROUTE_NONE) || ((route.west == ROUTE_FROM_EAST) && (col > 0));
    legal &= (route.north == ROUTE_NONE) || ((route.north != ROUTE_FROM_NORTH) && (row > 0));
    legal &= (route.south == ROUTE_NONE) || ((route.south != ROUTE_FROM_SOUTH) && (row < MeshDim - 1));
    return legal;
  endfunction

  // Link rule: every used output feeds a used input, and back
  function automatic logic links_joined(hn_route_t [Routers-1:0] routes);
    logic joined;
    joined = 1'b1;
    for (int row = 0; row < MeshDim; row++) begin
      joined &= ((routes[row*MeshDim].east != ROUTE_NONE) == inputs_used(
          routes[row*MeshDim+1]
      ) [ROUTER_IN_WEST]);
      joined &= ((routes[row*MeshDim+1].west != ROUTE_NONE) == inputs_used(
          routes[row*MeshDim]
      ) [ROUTER_IN_EAST]);
    end
    for (int col = 0; col < MeshDim; col++) begin
      joined &= ((routes[col].south != ROUTE_NONE) == inputs_used(
          routes[MeshDim+col]
      ) [ROUTER_IN_NORTH]);
      joined &= ((routes[MeshDim+col].north != ROUTE_NONE) == inputs_used(
          routes[col]
      ) [ROUTER_IN_SOUTH]);
    end
    return joined;
  endfunction

  // Source behind a west or east input, one hop at most in a 2x2 mesh
  function automatic hn_origin_t from_side(hn_route_t [Routers-1:0] routes, int row, int col,
                                           logic east);
    hn_origin_t found;
    if (!east) begin
      found.source = 2'(row);
      found.valid  = (col == 0) || (routes[row*MeshDim].east == ROUTE_FROM_WEST);
    end else begin
      found.source = 2'(MeshDim + row);
      found.valid  = (col == MeshDim - 1) || (routes[row*MeshDim+1].west == ROUTE_FROM_EAST);
    end
    return found;
  endfunction

  // Source behind a north output of row 1 or a south output of row 0, which turn a side input
  function automatic hn_origin_t from_turn(hn_route_t [Routers-1:0] routes, int row, int col,
                                           hn_route_sel_e select);
    hn_origin_t found;
    found = '0;
    if (select == ROUTE_FROM_WEST) begin
      found = from_side(routes, row, col, 1'b0);
    end else if (select == ROUTE_FROM_EAST) begin
      found = from_side(routes, row, col, 1'b1);
    end
    return found;
  endfunction

  // Source that feeds one selection of router (row, col)
  function automatic hn_origin_t origin(hn_route_t [Routers-1:0] routes, int row, int col,
                                        hn_route_sel_e select);
    hn_origin_t found;
    found = '0;
    case (select)
      ROUTE_FROM_WEST: found = from_side(routes, row, col, 1'b0);
      ROUTE_FROM_EAST: found = from_side(routes, row, col, 1'b1);
      ROUTE_FROM_NORTH: begin
        if (row == 1) begin
          found = from_turn(routes, 0, col, routes[col].south);
        end
      end
      ROUTE_FROM_SOUTH: begin
        if (row == 0) begin
          found = from_turn(routes, 1, col, routes[MeshDim+col].north);
        end
      end
      default: found = '0;
    endcase
    return found;
  endfunction

  // Source that feeds a local port
  function automatic hn_origin_t port_origin(hn_route_t [Routers-1:0] routes, int node, int port);
    hn_route_sel_e select;
    select = (port == 0) ? routes[node].local0 : routes[node].local1;
    return origin(routes, node / MeshDim, node % MeshDim, select);
  endfunction

  // Edge input that a source drives
  function automatic logic source_used(hn_route_t [Routers-1:0] routes, int source);
    if (source < MeshDim) begin
      return inputs_used(routes[source*MeshDim]) [ROUTER_IN_WEST];
    end
    return inputs_used(routes[(source-MeshDim)*MeshDim+MeshDim-1]) [ROUTER_IN_EAST];
  endfunction

  // Constrain both tables to legal, joined trees
  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      for (int node = 0; node < Routers; node++) begin
        assume (route_legal(table_c[parity][node], node / MeshDim, node % MeshDim));
      end
      assume (links_joined(table_c[parity]));
    end
  end

  // Layer counters, modulo 8: the next configuration that the mesh loads and each source's layer
  localparam int LayerWidth = 3;

  typedef logic [LayerWidth-1:0] layer_t;

  layer_t cfg_layer_q;
  layer_t [Sources-1:0] source_layer_q;
  logic [Sources-1:0][LayerWidth-1:0] source_lead;
  logic [Sources-1:0] source_started;
  logic [Sources-1:0] source_forced;
  logic cfg_needed;

  // Lead of each source's layer over the next configuration, and the publish rule: a feeder starts
  // layer n only after its commit, which waits until the mesh has taken layer n-1. A source that
  // waits at lead 1 has started the layer at lead 0, so sources behind it must offer. No source
  // starts before the mesh opens after reset, because the feeders' own configuration port opens in
  // the same cycle.
  always_comb begin
    cfg_needed = 1'b0;
    for (int source = 0; source < Sources; source++) begin
      source_lead[source] = source_layer_q[source] - cfg_layer_q;
      source_started[source] = ($signed(source_lead[source]) <= 0) && u_mesh.active_q;
      cfg_needed |= ($signed(source_lead[source]) >= 0);
    end
    for (int source = 0; source < Sources; source++) begin
      source_forced[source] = 1'b0;
      for (int other = 0; other < Sources; other++) begin
        source_forced[source] |= source_started[other] ?
            ($signed(source_lead[other]) > $signed(source_lead[source])) :
            ($signed(source_lead[source]) < 0);
      end
    end
  end

  // Mesh configuration, one layer after the other with alternating parity; a committed layer is
  // offered until the mesh takes it, and a source that has started or finished the next layer
  // shows that it was committed
  hn_mesh_cfg_t cfg;
  logic cfg_valid;
  logic cfg_ready;
  logic cfg_parity;

  assign cfg_valid  = cfg_offer | cfg_needed;
  assign cfg_parity = cfg_layer_q[0];

  always_comb begin
    cfg = '0;
    cfg.layer_parity = cfg_parity;
    for (int row = 0; row < MeshDim; row++) begin
      for (int col = 0; col < MeshDim; col++) begin
        cfg.routes[row*MAX_MESH_DIM+col] = table_c[cfg_parity][row*MeshDim+col];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_layer_q <= '0;
    end else if (cfg_valid && cfg_ready) begin
      cfg_layer_q <= cfg_layer_q + 1'b1;
    end
  end

  // Sources: each sends its layers in order and skips a layer its edge input does not carry, which
  // is the feeder rule. A source may pause only while no source has started a later layer, because
  // the feeders start a layer together once every feeder has queued the last flit of the one
  // before, and a queued flit is offered in every cycle.
  logic [Sources-1:0] source_parity;
  logic [Sources-1:0] source_enabled;
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_ready;
  logic [Sources-1:0] source_take;
  logic [Sources-1:0] source_end;
  hn_flit_t [Sources-1:0] source_flit;
  logic [Sources-1:0][$clog2(LAYER_FLITS+1)-1:0] source_count_q;
  logic tracking_q;
  logic track_parity_q;
  layer_t track_layer_q;
  logic track_index_q;
  logic track_last_q;
  logic [Sources-1:0][1:0] source_class;
  logic [Sources-1:0] source_marked;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      source_parity[source] = source_layer_q[source][0];
      source_enabled[source] = source_used(table_c[source_parity[source]], source);
      source_valid[source] = source_started[source] & source_enabled[source]
          & (source_offer[source] | source_forced[source]);
      source_end[source] = PROGRESS ?
          (source_last[source] || (source_count_q[source] == ($clog2(LAYER_FLITS + 1))
                                   '(LAYER_FLITS - 1))) : source_last[source];
      source_take[source] = source_valid[source] & source_ready[source];
      source_marked[source] = (source == 32'(track_source_c)) && !tracking_q && track_pick;
      if (source != 32'(track_source_c)) begin
        source_class[source] = ClassBefore;
      end else if (tracking_q) begin
        source_class[source] = ClassAfter;
      end else if (track_pick) begin
        source_class[source] = ClassTracked;
      end else begin
        source_class[source] = ClassBefore;
      end
      source_flit[source] = '0;
      source_flit[source].tag.layer_parity = source_parity[source];
      source_flit[source].tag.last = source_end[source];
      if (PROGRESS) begin
        source_flit[source].data[0]   = source_marked[source];
        source_flit[source].data[2:1] = source_layer_q[source][1:0];
        source_flit[source].data[3]   = source_count_q[source][0];
      end else begin
        source_flit[source].data[1:0] = 2'(source);
        source_flit[source].data[3:2] = source_class[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_layer_q <= '0;
      source_count_q <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (source_started[source] &&
            (!source_enabled[source] || (source_take[source] && source_end[source]))) begin
          source_layer_q[source] <= source_layer_q[source] + 1'b1;
          source_count_q[source] <= '0;
        end else if (source_take[source]) begin
          source_count_q[source] <= source_count_q[source] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      track_parity_q <= 1'b0;
      track_layer_q <= '0;
      track_index_q <= 1'b0;
      track_last_q <= 1'b0;
    end else if (source_take[track_source_c] && !tracking_q && track_pick) begin
      tracking_q <= 1'b1;
      track_parity_q <= source_parity[track_source_c];
      track_layer_q <= source_layer_q[track_source_c];
      track_index_q <= source_count_q[track_source_c][0];
      track_last_q <= source_end[track_source_c];
    end
  end

  // Sinks
  logic [Routers-1:0][LocalPorts-1:0] local_valid;
  logic [Routers-1:0][LocalPorts-1:0] local_ready;
  hn_flit_t [Routers-1:0][LocalPorts-1:0] local_flit;
  logic [Routers-1:0][LocalPorts-1:0][$clog2(SINK_WAIT+1)-1:0] sink_wait_q;

  assign local_ready = sink_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_wait_q <= '0;
    end else begin
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < LocalPorts; port++) begin
          sink_wait_q[node][port] <= sink_ready[node][port] ? '0 : sink_wait_q[node][port] + 1'b1;
        end
      end
    end
  end

  // Design under proof
  logic [MeshDim-1:0] west_ready;
  logic [MeshDim-1:0] east_ready;

  hn_mesh #(
      .MESH_DIM   (MeshDim),
      .LOCAL_PORTS(LocalPorts)
  ) u_mesh (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_valid  (cfg_valid),
      .cfg_ready  (cfg_ready),
      .cfg        (cfg),
      .west_valid (source_valid[MeshDim-1:0]),
      .west_ready (west_ready),
      .west_flit  (source_flit[MeshDim-1:0]),
      .east_valid (source_valid[Sources-1:MeshDim]),
      .east_ready (east_ready),
      .east_flit  (source_flit[Sources-1:MeshDim]),
      .local_valid(local_valid),
      .local_ready(local_ready),
      .local_flit (local_flit),
      .flush      (1'b0)
  );

  assign source_ready = {east_ready, west_ready};

  // Tracked flit at each local port
  logic [Routers-1:0][LocalPorts-1:0] take;
  logic [Routers-1:0][LocalPorts-1:0] expected;
  logic [Routers-1:0][LocalPorts-1:0] got_q;
  hn_origin_t [Routers-1:0][LocalPorts-1:0] flit_origin;

  always_comb begin
    for (int node = 0; node < Routers; node++) begin
      for (int port = 0; port < LocalPorts; port++) begin
        hn_origin_t [1:0] layer_origin;
        hn_origin_t tracked_origin;
        take[node][port] = local_valid[node][port] & local_ready[node][port];
        layer_origin[0] = port_origin(table_c[0], node, port);
        layer_origin[1] = port_origin(table_c[1], node, port);
        flit_origin[node][port] = layer_origin[local_flit[node][port].tag.layer_parity];
        tracked_origin = layer_origin[track_parity_q];
        expected[node][port] = tracked_origin.valid && (tracked_origin.source == track_source_c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_q <= '0;
    end else begin
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < LocalPorts; port++) begin
          if (take[node][port] && (PROGRESS ? local_flit[node][port].data[0] :
              ((local_flit[node][port].data[1:0] == track_source_c)
               && (local_flit[node][port].data[3:2] == ClassTracked)))) begin
            got_q[node][port] <= 1'b1;
          end
        end
      end
    end
  end

  // Delivery: each flit reaches only the ports its layer's table gives its source, the tracked
  // flit reaches each port once, and no flit of its source overtakes it or follows it there
  logic delivery_ok;

  always_comb begin
    delivery_ok = 1'b1;
    for (int node = 0; node < Routers; node++) begin
      for (int port = 0; port < LocalPorts; port++) begin
        if (take[node][port]) begin
          delivery_ok &= flit_origin[node][port].valid
              && (flit_origin[node][port].source == local_flit[node][port].data[1:0]);
          if (local_flit[node][port].data[1:0] == track_source_c) begin
            case (local_flit[node][port].data[3:2])
              ClassTracked: begin
                delivery_ok &= tracking_q && expected[node][port] && !got_q[node][port]
                    && (local_flit[node][port].tag.layer_parity == track_parity_q);
              end
              ClassBefore: delivery_ok &= !got_q[node][port];
              default: delivery_ok &= !expected[node][port] || got_q[node][port];
            endcase
          end
        end
      end
    end
  end

  if (!PROGRESS) begin : g_delivery
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (delivery_ok);
      end
    end
  end

  // Progress: sinks ready at least once every SINK_WAIT cycles, and sources and configuration as
  // the specification orders them; the tracked flit then reaches every port of its set within
  // BOUND cycles of entering the mesh
  localparam int Outputs = ROUTER_OUT_LOCAL0 + LocalPorts;
  localparam int AgeWidth = $clog2(BOUND + 1);
  localparam int TimerWidth = 5;

  logic [AgeWidth-1:0] age_q;
  logic done;

  assign done = ((expected & ~got_q) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (tracking_q && !done && (age_q != AgeWidth'(BOUND))) begin
      age_q <= age_q + 1'b1;
    end
  end

  if (PROGRESS) begin : g_progress
    // Router state
    logic [Routers-1:0] active_valid;
    logic [Routers-1:0] active_parity;
    logic [Routers-1:0] shadow_valid;
    logic [Routers-1:0] shadow_parity;
    logic [Routers-1:0][Outputs-1:0][ROUTER_INPUTS-1:0] active_select;
    logic [Routers-1:0][Outputs-1:0][ROUTER_INPUTS-1:0] shadow_select;
    logic [Routers-1:0][ROUTER_INPUTS-1:0] input_done;
    logic [Routers-1:0][Outputs-1:0] output_sent;
    logic [Routers-1:0][Outputs-1:0] output_taken;
    hn_flit_t [Routers-1:0][Outputs-1:0] output_flit;
    logic [Routers-1:0][ROUTER_INPUTS-1:0][1:0] stage_count;
    logic [Routers-1:0][ROUTER_INPUTS-1:0] stage_read;
    logic [Routers-1:0][ROUTER_INPUTS-1:0] stage_write;
    hn_flit_t [Routers-1:0][ROUTER_INPUTS-1:0][1:0] stage_entry;

    for (genvar node = 0; node < Routers; node++) begin : g_probe
      localparam int Row = node / MeshDim;
      localparam int Col = node % MeshDim;

      assign active_valid[node] = u_mesh.g_row[Row].g_col[Col].u_router.active_valid_q;
      assign active_parity[node] = u_mesh.g_row[Row].g_col[Col].u_router.active_parity_q;
      assign shadow_valid[node] = u_mesh.g_row[Row].g_col[Col].u_router.shadow_valid_q;
      assign shadow_parity[node] = u_mesh.g_row[Row].g_col[Col].u_router.shadow_parity_q;
      assign active_select[node] = u_mesh.g_row[Row].g_col[Col].u_router.active_select_q;
      assign shadow_select[node] = u_mesh.g_row[Row].g_col[Col].u_router.shadow_select_q;
      assign input_done[node] = u_mesh.g_row[Row].g_col[Col].u_router.input_done_q;
      assign output_sent[node] = u_mesh.g_row[Row].g_col[Col].u_router.output_sent_q;
      assign output_taken[node] = u_mesh.g_row[Row].g_col[Col].u_router.output_taken;
      assign output_flit[node] = u_mesh.g_row[Row].g_col[Col].u_router.out_flit;

      for (genvar port = 0; port < ROUTER_INPUTS; port++) begin : g_port
        assign stage_count[node][port] =
            u_mesh.g_row[Row].g_col[Col].u_router.g_input[port].u_stage.count_q;
        assign stage_read[node][port] =
            u_mesh.g_row[Row].g_col[Col].u_router.g_input[port].u_stage.rd_ptr_q;
        assign stage_write[node][port] =
            u_mesh.g_row[Row].g_col[Col].u_router.g_input[port].u_stage.wr_ptr_q;
        assign stage_entry[node][port][0] =
            u_mesh.g_row[Row].g_col[Col].u_router.g_input[port].u_stage.entry_data_q[
            u_mesh.g_row[Row].g_col[Col].u_router.g_input[port].u_stage.rd_ptr_q];
        assign stage_entry[node][port][1] =
            u_mesh.g_row[Row].g_col[Col].u_router.g_input[port].u_stage.entry_data_q[
            ~u_mesh.g_row[Row].g_col[Col].u_router.g_input[port].u_stage.rd_ptr_q];
      end
    end

    // Selection of one output of a route entry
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

    // Upstream of each router input: a source at the edge or a neighbour's output
    function automatic int upstream_node(int node, int port);
      case (port)
        ROUTER_IN_WEST: return node - 1;
        ROUTER_IN_EAST: return node + 1;
        ROUTER_IN_NORTH: return node - MeshDim;
        default: return node + MeshDim;
      endcase
    endfunction

    function automatic int upstream_output(int port);
      case (port)
        ROUTER_IN_WEST: return ROUTER_OUT_EAST;
        ROUTER_IN_EAST: return ROUTER_OUT_WEST;
        ROUTER_IN_NORTH: return ROUTER_OUT_SOUTH;
        default: return ROUTER_OUT_NORTH;
      endcase
    endfunction

    function automatic int input_kind(int node, int port);
      int row;
      int col;
      row = node / MeshDim;
      col = node % MeshDim;
      case (port)
        ROUTER_IN_WEST: return (col == 0) ? 1 : 2;
        ROUTER_IN_EAST: return (col == MeshDim - 1) ? 1 : 2;
        ROUTER_IN_NORTH: return (row == 0) ? 0 : 2;
        default: return (row == MeshDim - 1) ? 0 : 2;
      endcase
    endfunction

    function automatic int edge_source(int node, int port);
      return (port == ROUTER_IN_WEST) ? (node / MeshDim) : (MeshDim + node / MeshDim);
    endfunction

    // Layers: the next configuration, each router's active layer and the lowest of them
    logic [1:0] loads_q;
    layer_t [Routers-1:0] router_layer;
    layer_t mesh_layer;
    layer_t mesh_layer_q;
    logic [1:0][Routers-1:0][Outputs-1:0][ROUTER_INPUTS-1:0] table_mask;
    logic [1:0][Routers-1:0][ROUTER_INPUTS-1:0] table_used;
    logic [Routers-1:0][ROUTER_INPUTS-1:0] head_pass;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loads_q <= '0;
      end else if (cfg_valid && cfg_ready && (loads_q != 2'd2)) begin
        loads_q <= loads_q + 1'b1;
      end
    end

    always_comb begin
      for (int parity = 0; parity < 2; parity++) begin
        for (int node = 0; node < Routers; node++) begin
          table_used[parity][node] = '0;
          for (int out = 0; out < Outputs; out++) begin
            table_mask[parity][node][out] = input_mask(output_select(table_c[parity][node], out));
            table_used[parity][node] |= table_mask[parity][node][out];
          end
        end
      end
      mesh_layer = (shadow_valid != '0) ? cfg_layer_q - 3'd2 : cfg_layer_q - 3'd1;
      for (int node = 0; node < Routers; node++) begin
        router_layer[node] = shadow_valid[node] ? cfg_layer_q - 3'd2 : cfg_layer_q - 3'd1;
        for (int port = 0; port < ROUTER_INPUTS; port++) begin
          head_pass[node][port] = (stage_count[node][port] != 2'd0) && active_valid[node] &&
              !input_done[node][port] &&
              (stage_entry[node][port][0].tag.layer_parity == active_parity[node]);
        end
      end
    end

    // Outputs of the tracked flit's tree that have taken it
    logic [Routers-1:0][Outputs-1:0] sent_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q <= '0;
      end else begin
        for (int node = 0; node < Routers; node++) begin
          for (int out = 0; out < Outputs; out++) begin
            if (output_taken[node][out] && output_flit[node][out].data[0]) begin
              sent_q[node][out] <= 1'b1;
            end
          end
        end
      end
    end

    // Flits each input passed and each output took in the router's active layer
    logic [Routers-1:0] table_switch;
    logic [Routers-1:0][ROUTER_INPUTS-1:0] input_pop;
    logic [Routers-1:0][ROUTER_INPUTS-1:0][1:0] pass_count_q;
    logic [Routers-1:0][Outputs-1:0][1:0] take_count_q;

    for (genvar node = 0; node < Routers; node++) begin : g_count
      assign table_switch[node] =
          u_mesh.g_row[node/MeshDim].g_col[node%MeshDim].u_router.table_switch;
      assign input_pop[node] = u_mesh.g_row[node/MeshDim].g_col[node%MeshDim].u_router.input_pop;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_count_q <= '0;
        take_count_q <= '0;
      end else begin
        for (int node = 0; node < Routers; node++) begin
          for (int port = 0; port < ROUTER_INPUTS; port++) begin
            if (table_switch[node]) begin
              pass_count_q[node][port] <= '0;
            end else if (input_pop[node][port] && (pass_count_q[node][port] != 2'd3)) begin
              pass_count_q[node][port] <= pass_count_q[node][port] + 1'b1;
            end
          end
          for (int out = 0; out < Outputs; out++) begin
            if (table_switch[node]) begin
              take_count_q[node][out] <= '0;
            end else if (output_taken[node][out] && (take_count_q[node][out] != 2'd3)) begin
              take_count_q[node][out] <= take_count_q[node][out] + 1'b1;
            end
          end
        end
      end
    end

    // Phase timer: cycles since the tracked flit entered or the lowest router layer last moved
    layer_t lag;
    logic [TimerWidth-1:0] timer;
    logic [TimerWidth-1:0] timer_q;

    assign lag   = track_layer_q - mesh_layer;
    assign timer = (mesh_layer != mesh_layer_q) ? '0 : timer_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mesh_layer_q <= '0;
        timer_q <= '0;
      end else begin
        mesh_layer_q <= mesh_layer;
        if (!tracking_q) begin
          timer_q <= '0;
        end else if (timer != '1) begin
          timer_q <= timer + 1'b1;
        end
      end
    end

    // Sink assumption
    always_comb begin
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < LocalPorts; port++) begin
          assume (sink_ready[node][port] ||
                  (sink_wait_q[node][port] < ($clog2(SINK_WAIT + 1))'(SINK_WAIT - 1)));
        end
      end
    end

    // Strengthening invariants
    logic invariant_ok;

    always_comb begin
      invariant_ok = 1'b1;

      // Harness counters
      for (int source = 0; source < Sources; source++) begin
        invariant_ok &= ($signed(source_lead[source]) >= -2) && ($signed(source_lead[source]) <= 1);
        invariant_ok &= (source_count_q[source] <= 1);
      end
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < LocalPorts; port++) begin
          invariant_ok &= (sink_wait_q[node][port] < ($clog2(SINK_WAIT + 1))'(SINK_WAIT));
        end
      end
      invariant_ok &= (loads_q <= 2'd2);
      invariant_ok &= track_parity_q == track_layer_q[0];

      // The configuration port opens in the cycle after reset, before any load
      invariant_ok &= (loads_q == 2'd0) || u_mesh.active_q;
      if (loads_q == 2'd0) begin
        invariant_ok &= (cfg_layer_q == '0) && (shadow_valid == '0) && (stage_count == '0);
        invariant_ok &= (source_layer_q == '0) && (source_count_q == '0) && !tracking_q;
      end
      if (loads_q == 2'd1) begin
        invariant_ok &= (cfg_layer_q == 3'd1);
        for (int source = 0; source < Sources; source++) begin
          invariant_ok &= source_layer_q[source] <= 3'd2;
        end
      end

      for (int node = 0; node < Routers; node++) begin
        // Tables follow the layer order
        invariant_ok &= (active_valid[node] ==
                         ((loads_q == 2'd2) || ((loads_q == 2'd1) && !shadow_valid[node])));
        if (active_valid[node]) begin
          invariant_ok &= (active_parity[node] == router_layer[node][0]);
          invariant_ok &= (active_select[node] == table_mask[router_layer[node][0]][node]);
        end else begin
          invariant_ok &= (active_select[node] == '0) && (input_done[node] == '0);
        end
        if (shadow_valid[node]) begin
          invariant_ok &= (shadow_parity[node] == ~router_layer[node][0]);
          invariant_ok &= (shadow_select[node] == table_mask[~router_layer[node][0]][node]);
        end

        // A sent mark faces the head it took
        for (int out = 0; out < Outputs; out++) begin
          if (output_sent[node][out]) begin
            invariant_ok &= ((active_select[node][out] & head_pass[node]) != '0);
          end
        end

        // Each output of an input took the flits the input passed, and its current head if marked
        for (int out = 0; out < Outputs; out++) begin
          logic [1:0] passed;
          passed = '0;
          for (int port = 0; port < ROUTER_INPUTS; port++) begin
            if (active_select[node][out][port]) begin
              passed = pass_count_q[node][port];
            end
          end
          invariant_ok &= (3'(take_count_q[node][out]) == (3'(passed) + 3'(output_sent[node][out])));
        end
        for (int port = 0; port < ROUTER_INPUTS; port++) begin
          invariant_ok &= pass_count_q[node][port] <= 2'd2;
          if (!active_valid[node] || !table_used[router_layer[node][0]][node][port]) begin
            invariant_ok &= pass_count_q[node][port] == '0;
          end
          if (input_done[node][port]) begin
            invariant_ok &= pass_count_q[node][port] != '0;
          end
          if (pass_count_q[node][port] == 2'd2) begin
            invariant_ok &= input_done[node][port];
          end
          // Queued flits of the active layer continue the count
          for (int slot = 0; slot < 2; slot++) begin
            if ((32'(stage_count[node][port]) > slot) &&
                (stage_entry[node][port][slot].data[2:1] == router_layer[node][1:0])) begin
              invariant_ok &= (3'(stage_entry[node][port][slot].data[3]) ==
                         (3'(pass_count_q[node][port]) + 3'(slot)));
            end
          end
        end

        for (int port = 0; port < ROUTER_INPUTS; port++) begin
          logic [1:0] count;
          logic [1:0][1:0] distance;
          count = stage_count[node][port];

          // Input stages
          invariant_ok &= (count <= 2'd2);
          invariant_ok &= (stage_write[node][port] == (stage_read[node][port] ^ count[0]));
          if (input_kind(node, port) == 0) begin
            invariant_ok &= (count == 2'd0);
          end
          if (input_done[node][port]) begin
            invariant_ok &= table_used[router_layer[node][0]][node][port];
          end

          // Queued flits: their layer, order, index and mark
          for (int slot = 0; slot < 2; slot++) begin
            hn_flit_t entry;
            entry = stage_entry[node][port][slot];
            distance[slot] = entry.data[2:1] - router_layer[node][1:0];
            if (32'(count) > slot) begin
              invariant_ok &= (entry.tag.layer_parity == entry.data[1]);
              invariant_ok &= (distance[slot] != 2'd3);
              invariant_ok &= table_used[entry.data[1]][node][port];
              invariant_ok &= !entry.data[3] || entry.tag.last;
              invariant_ok &= (loads_q == 2'd2) || !entry.data[2];
              if (distance[slot] == 2'd0) begin
                invariant_ok &= !input_done[node][port];
              end
              if (entry.data[0]) begin
                invariant_ok &= tracking_q && (entry.data[2:1] == track_layer_q[1:0]) &&
                          (entry.data[3] == track_index_q) && (entry.tag.last == track_last_q);
              end
              if (input_kind(node, port) == 2) begin
                invariant_ok &= (distance[slot] != 2'd2);
              end
            end
          end
          // A later layer's flits are all still queued, from its first
          if ((count != 2'd0) && (distance[0] != 2'd0)) begin
            invariant_ok &= !stage_entry[node][port][0].data[3];
          end
          if ((count == 2'd2) && (distance[1] != 2'd0) && (distance[1] != distance[0])) begin
            invariant_ok &= !stage_entry[node][port][1].data[3];
          end
          if (count == 2'd2) begin
            invariant_ok &= (distance[0] <= distance[1]);
            invariant_ok &= !(stage_entry[node][port][0].data[0] &&
                              stage_entry[node][port][1].data[0]);
            if (distance[0] == distance[1]) begin
              invariant_ok &= !stage_entry[node][port][0].data[3] &&
                  !stage_entry[node][port][0].tag.last && stage_entry[node][port][1].data[3];
            end else begin
              invariant_ok &= stage_entry[node][port][0].tag.last;
            end
          end
        end
      end
    end

    // Streams across links and edges: what an input has received matches what its upstream sent
    logic link_ok;
    logic [Routers-1:0][ROUTER_INPUTS-1:0][3:0] queued_last;
    logic [Routers-1:0][ROUTER_INPUTS-1:0][3:0][1:0] queued_count;

    always_comb begin
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < ROUTER_INPUTS; port++) begin
          queued_last[node][port]  = '0;
          queued_count[node][port] = '0;
          for (int slot = 0; slot < 2; slot++) begin
            if (32'(stage_count[node][port]) > slot) begin
              queued_count[node][port][stage_entry[node][port][slot].data[2:1]] += 2'd1;
              if (stage_entry[node][port][slot].tag.last) begin
                queued_last[node][port][stage_entry[node][port][slot].data[2:1]] = 1'b1;
              end
            end
          end
        end
      end
    end

    always_comb begin
      link_ok = 1'b1;
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < ROUTER_INPUTS; port++) begin
          layer_t layer;
          logic [1:0] count;
          logic received;
          logic sent;
          logic used;
          logic [1:0][1:0] distance;
          layer = router_layer[node];
          count = stage_count[node][port];
          used = active_valid[node] && table_used[layer[0]][node][port];
          received = input_done[node][port] || queued_last[node][port][layer[1:0]];
          for (int slot = 0; slot < 2; slot++) begin
            distance[slot] = stage_entry[node][port][slot].data[2:1] - layer[1:0];
          end
          sent = 1'b0;
          if (input_kind(node, port) == 1) begin
            int source;
            layer_t ahead;
            logic [1:0] source_layer;
            source = edge_source(node, port);
            source_layer = source_layer_q[source][1:0];
            ahead = source_layer_q[source] - layer;
            if (table_used[0][node][port] || table_used[1][node][port]) begin
              link_ok &= (ahead <= 3'd3);
            end
            sent = (ahead != '0);
            // Queued flits lie between the router's layer and the source's
            for (int slot = 0; slot < 2; slot++) begin
              if (32'(count) > slot) begin
                logic [1:0] back;
                back = source_layer - stage_entry[node][port][slot].data[2:1];
                link_ok &= ((3'(distance[slot]) + 3'(back)) == ahead);
                if (back == 2'd0) begin
                  link_ok &= (source_count_q[source] != '0) &&
                      !stage_entry[node][port][slot].data[3] &&
                      !stage_entry[node][port][slot].tag.last;
                end
              end
            end
            // Flits the source sent in its layer are queued or passed
            if (ahead != '0) begin
              link_ok &= 2'(queued_count[node][port][source_layer]) == 2'(source_count_q[source]);
            end else if (used) begin
              link_ok &= (3'(pass_count_q[node][port]) + 3'(queued_count[node][port][layer[1:0]]))
                        == 3'(source_count_q[source]);
            end
            for (int offset = 1; offset < 3; offset++) begin
              layer_t between;
              between = layer + 3'(offset);
              if ((32'(ahead) > offset) && table_used[between[0]][node][port]) begin
                link_ok &= queued_last[node][port][between[1:0]];
              end
            end
          end else if (input_kind(node, port) == 2) begin
            int up;
            int up_out;
            int up_port;
            int ahead_port;
            layer_t relative;
            up = upstream_node(node, port);
            up_out = upstream_output(port);
            relative = router_layer[up] - layer;
            up_port = 0;
            ahead_port = 0;
            for (int other = 0; other < ROUTER_INPUTS; other++) begin
              if (table_mask[layer[0]][up][up_out][other]) begin
                up_port = other;
              end
              if (table_mask[~layer[0]][up][up_out][other]) begin
                ahead_port = other;
              end
            end
            link_ok &= (relative == 3'd0) || (relative == 3'd1) || (relative == 3'd7);
            // Queued flits come from the upstream router's layer or the one before
            for (int slot = 0; slot < 2; slot++) begin
              if (32'(count) > slot) begin
                link_ok &= (relative != 3'd7) && (3'(distance[slot]) <= relative);
              end
            end
            if (used) begin
              sent = (relative == 3'd1) || ((relative == 3'd0) && (input_done[up][up_port] ||
                  (output_sent[up][up_out] && stage_entry[up][up_port][0].tag.last &&
                   (stage_entry[up][up_port][0].data[2:1] == layer[1:0]))));
            end
            // Nothing of this router's layer has come from an upstream router still behind it
            if (relative == 3'd7) begin
              link_ok &= (pass_count_q[node][port] == '0) && !input_done[node][port];
              if (table_mask[~layer[0]][up][up_out] != '0) begin
                link_ok &= input_done[up][ahead_port] || (output_sent[up][up_out] &&
                          stage_entry[up][ahead_port][0].tag.last);
              end
            end
            // Flits queued and passed here are those the upstream output took in the layer
            if ((relative == 3'd0) && used) begin
              link_ok &= (3'(pass_count_q[node][port]) + 3'(queued_count[node][port][layer[1:0]]))
                        == 3'(take_count_q[up][up_out]);
            end
            if (relative == 3'd1) begin
              link_ok &= queued_count[node][port][router_layer[up][1:0]] ==
                        take_count_q[up][up_out];
            end
            // A head that the upstream output already took is queued here, or passed here
            if (output_sent[up][up_out] && ((relative == 3'd0) || (relative == 3'd1))) begin
              hn_flit_t head;
              logic copied;
              head = (relative == 3'd0) ? stage_entry[up][up_port][0] :
                  stage_entry[up][ahead_port][0];
              copied = 1'b0;
              for (int slot = 0; slot < 2; slot++) begin
                if ((32'(count) > slot) &&
                    (stage_entry[node][port][slot].data[3:0] == head.data[3:0]) &&
                    (stage_entry[node][port][slot].tag.last == head.tag.last)) begin
                  copied = 1'b1;
                end
              end
              if (relative == 3'd1) begin
                link_ok &= copied;
              end else if (3'(pass_count_q[node][port]) == (3'(head.data[3]) + 3'd1)) begin
                link_ok &= input_done[node][port] == head.tag.last;
              end else begin
                link_ok &= copied;
              end
            end
            // While this router is behind, what the upstream router sent in its layer is queued
            if ((relative == 3'd1) && (table_mask[~layer[0]][up][up_out] != '0)) begin
              logic [1:0] up_layer;
              up_layer = router_layer[up][1:0];
              link_ok &= (input_done[up][ahead_port] || (output_sent[up][up_out] &&
                         stage_entry[up][ahead_port][0].tag.last)) ==
                        queued_last[node][port][up_layer];
            end
          end
          if (used) begin
            link_ok &= (sent == received);
          end
        end
      end
    end

    // Position of the tracked flit in its tree
    logic track_ok;


    always_comb begin
      track_ok = 1'b1;
      if (!tracking_q) begin
        track_ok &= (sent_q == '0) && (got_q == '0);
      end
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < LocalPorts; port++) begin
          track_ok &= (got_q[node][port] == sent_q[node][ROUTER_OUT_LOCAL0+port]);
          if (got_q[node][port]) begin
            track_ok &= expected[node][port];
          end
        end
        for (int port = 0; port < ROUTER_INPUTS; port++) begin
          logic arrived;
          logic queued;
          logic at_head;
          logic passable;
          at_head = (stage_count[node][port] != 2'd0) && stage_entry[node][port][0].data[0];
          passable = at_head && head_pass[node][port] &&
              (router_layer[node][1:0] == track_layer_q[1:0]);
          queued = at_head ||
              ((stage_count[node][port] == 2'd2) && stage_entry[node][port][1].data[0]);
          if (input_kind(node, port) == 1) begin
            arrived = tracking_q && (edge_source(node, port) == 32'(track_source_c));
          end else if (input_kind(node, port) == 2) begin
            arrived = sent_q[upstream_node(node, port)][upstream_output(port)];
          end else begin
            arrived = 1'b0;
          end
          if (queued) begin
            track_ok &= arrived;
          end
          if (arrived) begin
            track_ok &= table_used[track_parity_q][node][port];
          end
          for (int out = 0; out < Outputs; out++) begin
            if (table_mask[track_parity_q][node][out][port]) begin
              if (!arrived) begin
                track_ok &= !sent_q[node][out];
              end else if (!queued) begin
                track_ok &= sent_q[node][out];
              end else if (!passable) begin
                track_ok &= !sent_q[node][out];
              end else begin
                track_ok &= (sent_q[node][out] == output_sent[node][out]);
              end
            end
          end
        end
        for (int out = 0; out < Outputs; out++) begin
          if (table_mask[track_parity_q][node][out] == '0) begin
            track_ok &= !sent_q[node][out];
          end
        end
      end
      // The routers on the tracked flit's way have not passed its layer
      if (tracking_q && !done) begin
        track_ok &= (lag <= 3'd2);
      end
    end

    // Time bound of each phase, and the age as a sum of phases
    logic phase_ok;

    always_comb begin
      phase_ok = 1'b1;
      if (tracking_q && !done) begin
        if (lag != '0) begin
          phase_ok &= (timer < TimerWidth'(SWITCH_BOUND));
        end else begin
          phase_ok &= (timer < TimerWidth'(PATH_BOUND));
        end
        phase_ok &= (32'(age_q) <= SWITCH_BOUND * (2 - 32'(lag)) + 32'(timer));
      end
      if (!tracking_q) begin
        phase_ok &= (age_q == '0) && (timer_q == '0);
      end
    end

    // Prove the invariants on their own, then assume them where the bound is proved
    if (CHECK_BOUND) begin : g_bound
      always_comb begin
        if (rst_n) begin
          assume (invariant_ok && link_ok && track_ok);
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n) begin
          assert (phase_ok && (done || (age_q < AgeWidth'(BOUND))));
        end
      end
    end else begin : g_invariant
      always_ff @(posedge clk) begin
        if (rst_n) begin
          assert (invariant_ok && link_ok && track_ok);
        end
      end
    end
  end

endmodule
