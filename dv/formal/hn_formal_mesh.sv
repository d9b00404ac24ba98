// Formal harness of the 2x2 mesh

module hn_formal_mesh
  import hn_pkg::*;
#(
    parameter bit PROGRESS = 1'b0,
    parameter int SINK_WAIT = 2,
    parameter int LAYER_FLITS = 2,
    parameter int BOUND = 24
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

  // Mesh configuration, one layer after the other with alternating parity
  hn_mesh_cfg_t cfg;
  logic cfg_valid;
  logic cfg_ready;
  logic cfg_parity_q;

  assign cfg_valid = PROGRESS ? 1'b1 : cfg_offer;

  always_comb begin
    cfg = '0;
    cfg.layer_parity = cfg_parity_q;
    for (int row = 0; row < MeshDim; row++) begin
      for (int col = 0; col < MeshDim; col++) begin
        cfg.routes[row*MAX_MESH_DIM+col] = table_c[cfg_parity_q][row*MeshDim+col];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_parity_q <= 1'b0;
    end else if (cfg_valid && cfg_ready) begin
      cfg_parity_q <= ~cfg_parity_q;
    end
  end

  // Sources: each sends its layers in order and skips a layer its edge input does not carry, which
  // is the feeder rule
  logic [Sources-1:0] source_parity_q;
  logic [Sources-1:0] source_enabled;
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_ready;
  logic [Sources-1:0] source_take;
  logic [Sources-1:0] source_end;
  hn_flit_t [Sources-1:0] source_flit;
  logic [Sources-1:0][$clog2(LAYER_FLITS+1)-1:0] source_count_q;
  logic tracking_q;
  logic track_parity_q;
  logic [Sources-1:0][1:0] source_class;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      source_enabled[source] = source_used(table_c[source_parity_q[source]], source);
      source_valid[source] = source_enabled[source] & (PROGRESS | source_offer[source]);
      source_end[source] = PROGRESS ?
          (source_last[source] || (source_count_q[source] == ($clog2(LAYER_FLITS + 1))
                                   '(LAYER_FLITS - 1))) : source_last[source];
      source_take[source] = source_valid[source] & source_ready[source];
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
      source_flit[source].tag.layer_parity = source_parity_q[source];
      source_flit[source].tag.last = source_end[source];
      source_flit[source].data[1:0] = 2'(source);
      source_flit[source].data[3:2] = source_class[source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_parity_q <= '0;
      source_count_q  <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (!source_enabled[source] || (source_take[source] && source_end[source])) begin
          source_parity_q[source] <= ~source_parity_q[source];
          source_count_q[source]  <= '0;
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
    end else if (source_take[track_source_c] && !tracking_q && track_pick) begin
      tracking_q <= 1'b1;
      track_parity_q <= source_parity_q[track_source_c];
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
          if (take[node][port] && (local_flit[node][port].data[1:0] == track_source_c)
              && (local_flit[node][port].data[3:2] == ClassTracked)) begin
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

  // Progress: sinks ready at least once every SINK_WAIT cycles, sources and configuration
  // eager, and layers of at most LAYER_FLITS flits; the tracked flit then reaches every port of
  // its set within BOUND cycles of entering the mesh
  logic [$clog2(BOUND+1)-1:0] age_q;
  logic done;

  assign done = ((expected & ~got_q) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (tracking_q && !done && (age_q != ($clog2(BOUND + 1))'(BOUND))) begin
      age_q <= age_q + 1'b1;
    end
  end

  if (PROGRESS) begin : g_progress
    always_comb begin
      for (int node = 0; node < Routers; node++) begin
        for (int port = 0; port < LocalPorts; port++) begin
          assume (sink_ready[node][port] ||
                  (sink_wait_q[node][port] < ($clog2(SINK_WAIT + 1))'(SINK_WAIT - 1)));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (done || (age_q < ($clog2(BOUND + 1))'(BOUND)));
      end
    end
  end

endmodule
