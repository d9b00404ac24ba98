// Router mesh

module hn_mesh
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int LOCAL_PORTS = 2
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  cfg_valid,
    output logic                                                  cfg_ready,
    input  hn_mesh_cfg_t                                          cfg,
    input  logic         [         MESH_DIM-1:0]                  west_valid,
    output logic         [         MESH_DIM-1:0]                  west_ready,
    input  hn_flit_t     [         MESH_DIM-1:0]                  west_flit,
    input  logic         [         MESH_DIM-1:0]                  east_valid,
    output logic         [         MESH_DIM-1:0]                  east_ready,
    input  hn_flit_t     [         MESH_DIM-1:0]                  east_flit,
    output logic         [MESH_DIM*MESH_DIM-1:0][LOCAL_PORTS-1:0] local_valid,
    input  logic         [MESH_DIM*MESH_DIM-1:0][LOCAL_PORTS-1:0] local_ready,
    output hn_flit_t     [MESH_DIM*MESH_DIM-1:0][LOCAL_PORTS-1:0] local_flit,
    input  logic                                                  flush
);

  localparam int Routers = MESH_DIM * MESH_DIM;
  localparam int Outputs = ROUTER_OUT_LOCAL0 + LOCAL_PORTS;

  logic [Routers-1:0][ROUTER_INPUTS-1:0] link_in_valid;
  logic [Routers-1:0][ROUTER_INPUTS-1:0] link_in_ready;
  hn_flit_t [Routers-1:0][ROUTER_INPUTS-1:0] link_in_flit;
  logic [Routers-1:0][Outputs-1:0] link_out_valid;
  logic [Routers-1:0][Outputs-1:0] link_out_ready;
  hn_flit_t [Routers-1:0][Outputs-1:0] link_out_flit;
  logic [Routers-1:0] router_shadow_empty;
  logic cfg_load;
  logic active_q;

  // Keep the configuration port and the edge inputs closed through reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Load every shadow table at once
  assign cfg_ready = active_q & (&router_shadow_empty);
  assign cfg_load  = cfg_valid & cfg_ready;

  for (genvar row = 0; row < MESH_DIM; row++) begin : g_row
    for (genvar col = 0; col < MESH_DIM; col++) begin : g_col
      localparam int Node = row * MESH_DIM + col;
      localparam int TableIndex = row * MAX_MESH_DIM + col;

      hn_router #(
          .MESH_DIM   (MESH_DIM),
          .ROW        (row),
          .COL        (col),
          .LOCAL_PORTS(LOCAL_PORTS)
      ) u_router (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .cfg_load    (cfg_load),
          .cfg_route   (hn_route_t'(cfg.routes[TableIndex])),
          .cfg_parity  (cfg.layer_parity),
          .shadow_empty(router_shadow_empty[Node]),
          .in_valid    (link_in_valid[Node]),
          .in_ready    (link_in_ready[Node]),
          .in_flit     (link_in_flit[Node]),
          .out_valid   (link_out_valid[Node]),
          .out_ready   (link_out_ready[Node]),
          .out_flit    (link_out_flit[Node])
      );

      // West input from the row feeder or the router to the west. The edge valid is gated with
      // the ready, so the input stage never takes a flit that its source saw refused.
      if (col == 0) begin : g_west_edge
        assign link_in_valid[Node][ROUTER_IN_WEST] = west_valid[row] & active_q;
        assign link_in_flit[Node][ROUTER_IN_WEST]  = west_flit[row];
        assign west_ready[row]                     = link_in_ready[Node][ROUTER_IN_WEST] & active_q;
      end else begin : g_west_link
        assign link_in_valid[Node][ROUTER_IN_WEST] = link_out_valid[Node-1][ROUTER_OUT_EAST];
        assign link_in_flit[Node][ROUTER_IN_WEST]  = link_out_flit[Node-1][ROUTER_OUT_EAST];
      end

      // East input from the row feeder or the router to the east
      if (col == MESH_DIM - 1) begin : g_east_edge
        assign link_in_valid[Node][ROUTER_IN_EAST] = east_valid[row] & active_q;
        assign link_in_flit[Node][ROUTER_IN_EAST]  = east_flit[row];
        assign east_ready[row]                     = link_in_ready[Node][ROUTER_IN_EAST] & active_q;
      end else begin : g_east_link
        assign link_in_valid[Node][ROUTER_IN_EAST] = link_out_valid[Node+1][ROUTER_OUT_WEST];
        assign link_in_flit[Node][ROUTER_IN_EAST]  = link_out_flit[Node+1][ROUTER_OUT_WEST];
      end

      // North input from the router above, none on the top row
      if (row == 0) begin : g_north_edge
        assign link_in_valid[Node][ROUTER_IN_NORTH] = 1'b0;
        assign link_in_flit[Node][ROUTER_IN_NORTH]  = '0;
      end else begin : g_north_link
        assign link_in_valid[Node][ROUTER_IN_NORTH] = link_out_valid[Node-MESH_DIM][ROUTER_OUT_SOUTH];
        assign link_in_flit[Node][ROUTER_IN_NORTH] = link_out_flit[Node-MESH_DIM][ROUTER_OUT_SOUTH];
      end

      // South input from the router below, none on the bottom row
      if (row == MESH_DIM - 1) begin : g_south_edge
        assign link_in_valid[Node][ROUTER_IN_SOUTH] = 1'b0;
        assign link_in_flit[Node][ROUTER_IN_SOUTH]  = '0;
      end else begin : g_south_link
        assign link_in_valid[Node][ROUTER_IN_SOUTH] = link_out_valid[Node+MESH_DIM][ROUTER_OUT_NORTH];
        assign link_in_flit[Node][ROUTER_IN_SOUTH] = link_out_flit[Node+MESH_DIM][ROUTER_OUT_NORTH];
      end

      // Output readiness from the neighbours; outputs off the mesh never take a flit
      assign link_out_ready[Node][ROUTER_OUT_NORTH] =
          (row > 0) ? link_in_ready[(row > 0) ? Node - MESH_DIM : Node][ROUTER_IN_SOUTH] : 1'b0;
      assign link_out_ready[Node][ROUTER_OUT_SOUTH] =
          (row < MESH_DIM - 1) ? link_in_ready[(row < MESH_DIM - 1) ? Node + MESH_DIM : Node][ROUTER_IN_NORTH] : 1'b0;
      assign link_out_ready[Node][ROUTER_OUT_EAST] =
          (col < MESH_DIM - 1) ? link_in_ready[(col < MESH_DIM - 1) ? Node + 1 : Node][ROUTER_IN_WEST] : 1'b0;
      assign link_out_ready[Node][ROUTER_OUT_WEST] =
          (col > 0) ? link_in_ready[(col > 0) ? Node - 1 : Node][ROUTER_IN_EAST] : 1'b0;

      // Local ports toward the cluster
      for (genvar port = 0; port < LOCAL_PORTS; port++) begin : g_local
        assign local_valid[Node][port] = link_out_valid[Node][ROUTER_OUT_LOCAL0+port];
        assign local_flit[Node][port] = link_out_flit[Node][ROUTER_OUT_LOCAL0+port];
        assign link_out_ready[Node][ROUTER_OUT_LOCAL0+port] = local_ready[Node][port];
      end
    end
  end

endmodule
