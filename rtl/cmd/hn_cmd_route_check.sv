// Route table and listener rules

module hn_cmd_route_check
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Listeners are worked out once the placements are captured
    input logic                             start,
    // Each check reads only some fields of the sections
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_mapping_t                      mapping,
    input hn_placement_t [MAX_CLUSTERS-1:0] placements,
    /* verilator lint_on UNUSEDSIGNAL */

    // Route beats as they pass
    input logic                   beat_valid,
    input logic [DESC_BEAT_W-1:0] beat_index,
    input logic [ AXI_DATA_W-1:0] beat_data,

    output logic beat_fail
);

  localparam int RouteFirstBeat = DESC_OFF_ACT_ROUTES / AXI_BEAT_BYTES;
  localparam int WeightRouteBeat = DESC_OFF_WEIGHT_ROUTES / AXI_BEAT_BYTES;
  localparam int LastBeat = (DESC_OFF_WEIGHT_ROUTES + MAX_CLUSTERS * DESC_ROUTE_BYTES) /
      AXI_BEAT_BYTES - 1;
  localparam int RoutesPerBeat = AXI_BEAT_BYTES / DESC_ROUTE_BYTES;
  localparam int ShiftW = 3;
  localparam int FeederBeat = DESC_OFF_FEEDERS / AXI_BEAT_BYTES;
  localparam int FeederStep = DESC_FEEDER_BYTES / AXI_BEAT_BYTES;

  function automatic logic in_build(int row, int col);
    return (row < MESH_DIM) && (col < MESH_DIM);
  endfunction

  // Check one router's table entry against the tree rules
  function automatic logic route_bad(hn_route_t route, int row, int col, logic weight_network);
    logic bad;
    logic [ROUTER_INPUTS-1:0] has_source;
    hn_route_sel_e [ROUTER_OUTPUTS-1:0] select;
    bad = (route.reserved != '0);
    if (!in_build(row, col)) begin
      return (route != '0);
    end
    has_source[ROUTER_IN_NORTH] = (row > 0);
    has_source[ROUTER_IN_SOUTH] = (row < MESH_DIM - 1);
    if (weight_network) begin
      has_source[ROUTER_IN_WEST] = (col > 0) || (row == 0);
      has_source[ROUTER_IN_EAST] = (col < MESH_DIM - 1);
    end else begin
      has_source[ROUTER_IN_WEST] = 1'b1;
      has_source[ROUTER_IN_EAST] = 1'b1;
    end
    select[ROUTER_OUT_NORTH]  = route.north;
    select[ROUTER_OUT_SOUTH]  = route.south;
    select[ROUTER_OUT_EAST]   = route.east;
    select[ROUTER_OUT_WEST]   = route.west;
    select[ROUTER_OUT_LOCAL0] = route.local0;
    select[ROUTER_OUT_LOCAL1] = route.local1;
    for (int out = 0; out < ROUTER_OUTPUTS; out++) begin
      case (select[out])
        ROUTE_NONE: ;
        ROUTE_FROM_WEST: bad |= !has_source[ROUTER_IN_WEST];
        ROUTE_FROM_EAST: bad |= !has_source[ROUTER_IN_EAST];
        ROUTE_FROM_NORTH: bad |= !has_source[ROUTER_IN_NORTH];
        ROUTE_FROM_SOUTH: bad |= !has_source[ROUTER_IN_SOUTH];
        default: bad = 1'b1;
      endcase
    end

    // Outputs take only the inputs that keep every route a tree
    if (route.east != ROUTE_NONE) begin
      bad |= (route.east != ROUTE_FROM_WEST) || (col == MESH_DIM - 1);
    end
    if (route.west != ROUTE_NONE) begin
      bad |= (route.west != ROUTE_FROM_EAST) || (col == 0);
    end
    if (route.north != ROUTE_NONE) begin
      bad |= (route.north == ROUTE_FROM_NORTH) || (row == 0);
    end
    if (route.south != ROUTE_NONE) begin
      bad |= (route.south == ROUTE_FROM_SOUTH) || (row == MESH_DIM - 1);
    end
    if (weight_network) begin
      bad |= (route.local1 != ROUTE_NONE);
    end
    return bad;
  endfunction

  // Inputs that any output of one router selects
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ROUTER_INPUTS-1:0] route_inputs(hn_route_t route);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROUTER_INPUTS-1:0] takes;
    hn_route_sel_e [ROUTER_OUTPUTS-1:0] select;
    select[ROUTER_OUT_NORTH] = route.north;
    select[ROUTER_OUT_SOUTH] = route.south;
    select[ROUTER_OUT_EAST] = route.east;
    select[ROUTER_OUT_WEST] = route.west;
    select[ROUTER_OUT_LOCAL0] = route.local0;
    select[ROUTER_OUT_LOCAL1] = route.local1;
    takes = '0;
    for (int out = 0; out < ROUTER_OUTPUTS; out++) begin
      takes[ROUTER_IN_WEST] |= (select[out] == ROUTE_FROM_WEST);
      takes[ROUTER_IN_EAST] |= (select[out] == ROUTE_FROM_EAST);
      takes[ROUTER_IN_NORTH] |= (select[out] == ROUTE_FROM_NORTH);
      takes[ROUTER_IN_SOUTH] |= (select[out] == ROUTE_FROM_SOUTH);
    end
    return takes;
  endfunction

  // Bit 0 of a formula, which needs only bit 0 of each product
  function automatic logic formula_bit0(hn_formula_t formula, logic [7:0] lrow, logic [7:0] lcol);
    logic row_bit;
    logic col_bit;
    row_bit = lrow[formula.row_shift[ShiftW-1:0]] && formula.row_mask[0] && formula.row_mult[0];
    col_bit = lcol[formula.col_shift[ShiftW-1:0]] && formula.col_mask[0] && formula.col_mult[0];
    return row_bit ^ col_bit ^ formula.offset[0];
  endfunction

  // Stage 1: logical rows and columns of every PE position
  logic start_q;
  logic [MAX_CLUSTERS-1:0] enabled_q;
  logic [MAX_CLUSTERS-1:0][PE_DIM-1:0][7:0] pe_lrow_q;
  logic [MAX_CLUSTERS-1:0][PE_DIM-1:0][7:0] pe_lcol_q;
  logic [PES_PER_CLUSTER-1:0] pe_enabled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
        enabled_q[cluster] <= mapping.cluster_enable[cluster] && in_build(
            cluster / MAX_MESH_DIM, cluster % MAX_MESH_DIM
        );
        for (int position = 0; position < PE_DIM; position++) begin
          pe_lrow_q[cluster][position] <= placements[cluster].lrow + 8'(position);
          pe_lcol_q[cluster][position] <= placements[cluster].lcol + 8'(position);
        end
      end
      for (int pe = 0; pe < PES_PER_CLUSTER; pe++) begin
        pe_enabled_q[pe] <= mapping.pe_row_enable[pe/PE_DIM] && mapping.pe_col_enable[pe%PE_DIM];
      end
    end
  end

  // Stage 2: ports on which some enabled PE of each cluster listens
  logic [MAX_CLUSTERS-1:0] act_listen0_q;
  logic [MAX_CLUSTERS-1:0] act_listen1_q;
  logic [MAX_CLUSTERS-1:0] weight_listen_q;

  always_ff @(posedge clk) begin
    if (start_q) begin
      for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
        logic listen0;
        logic listen1;
        listen0 = 1'b0;
        listen1 = 1'b0;
        for (int pe = 0; pe < PES_PER_CLUSTER; pe++) begin
          if (pe_enabled_q[pe]) begin
            if (formula_bit0(
                    mapping.act_port, pe_lrow_q[cluster][pe/PE_DIM], pe_lcol_q[cluster][pe%PE_DIM]
                )) begin
              listen1 = 1'b1;
            end else begin
              listen0 = 1'b1;
            end
          end
        end
        act_listen0_q[cluster]   <= enabled_q[cluster] && listen0;
        act_listen1_q[cluster]   <= enabled_q[cluster] && listen1;
        weight_listen_q[cluster] <= enabled_q[cluster] && (pe_enabled_q != '0);
      end
    end
  end

  // Check each beat of four routers, one mesh row of one network
  logic weight_beat;
  logic route_beat;
  logic [1:0] beat_row;
  hn_route_t [RoutesPerBeat-1:0] beat_routes;

  assign weight_beat = (beat_index >= DESC_BEAT_W'(WeightRouteBeat));
  assign route_beat = beat_valid && (beat_index >= DESC_BEAT_W'(RouteFirstBeat)) &&
      (beat_index <= DESC_BEAT_W'(LastBeat));
  assign beat_row = beat_index[1:0];
  assign beat_routes = beat_data[RoutesPerBeat*DESC_ROUTE_BYTES*8-1:0];

  // Keep the enable of each feeder program from its first beat
  logic [MAX_FEEDERS-1:0] feeder_enable_q;
  // Only the enable bit of the program is read
  /* verilator lint_off UNUSEDSIGNAL */
  hn_feeder_prog_t beat_program;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_program = hn_feeder_prog_t'($bits(hn_feeder_prog_t)'(beat_data));

  always_ff @(posedge clk) begin
    for (int feeder = 0; feeder < MAX_FEEDERS; feeder++) begin
      if (beat_valid && (beat_index == DESC_BEAT_W'(FeederBeat + feeder * FeederStep))) begin
        feeder_enable_q[feeder] <= beat_program.enable;
      end
    end
  end

  // Inputs that each router of the beat selects
  logic [RoutesPerBeat-1:0][ROUTER_INPUTS-1:0] beat_takes;

  always_comb begin
    for (int part = 0; part < RoutesPerBeat; part++) begin
      beat_takes[part] = route_inputs(beat_routes[part]);
    end
  end

  // Keep the row above for the vertical links
  logic [RoutesPerBeat-1:0] above_south_q;
  logic [RoutesPerBeat-1:0] above_takes_south_q;

  always_ff @(posedge clk) begin
    if (route_beat) begin
      for (int part = 0; part < RoutesPerBeat; part++) begin
        above_south_q[part] <= (beat_routes[part].south != ROUTE_NONE);
        above_takes_south_q[part] <= beat_takes[part][ROUTER_IN_SOUTH];
      end
    end
  end

  // Match both ends of every link inside the build, and each activation edge input to its feeder
  logic link_fail;

  always_comb begin
    link_fail = 1'b0;
    if (route_beat && (32'(beat_row) < MESH_DIM)) begin
      for (int part = 0; part < MESH_DIM - 1; part++) begin
        link_fail |= ((beat_routes[part].east != ROUTE_NONE) !=
                      beat_takes[part+1][ROUTER_IN_WEST]) ||
            ((beat_routes[part+1].west != ROUTE_NONE) != beat_takes[part][ROUTER_IN_EAST]);
      end
      if (beat_row != '0) begin
        for (int part = 0; part < MESH_DIM; part++) begin
          link_fail |= (above_south_q[part] != beat_takes[part][ROUTER_IN_NORTH]) ||
              ((beat_routes[part].north != ROUTE_NONE) != above_takes_south_q[part]);
        end
      end
      if (!weight_beat) begin
        link_fail |= (feeder_enable_q[{1'b0, beat_row}] != beat_takes[0][ROUTER_IN_WEST]) ||
            (feeder_enable_q[MAX_MESH_DIM+32'(beat_row)] != beat_takes[MESH_DIM-1][ROUTER_IN_EAST]);
      end
    end
  end

  always_comb begin
    beat_fail = link_fail;
    if (route_beat) begin
      for (int part = 0; part < RoutesPerBeat; part++) begin
        beat_fail |= route_bad(beat_routes[part], 32'(beat_row), part, weight_beat);

        // Deliver to a local port exactly when a PE listens there
        if (weight_beat) begin
          beat_fail |= ((beat_routes[part].local0 != ROUTE_NONE) !=
                        weight_listen_q[{beat_row, 2'(part)}]);
        end else begin
          beat_fail |= ((beat_routes[part].local0 != ROUTE_NONE) !=
                        act_listen0_q[{beat_row, 2'(part)}]) ||
              ((beat_routes[part].local1 != ROUTE_NONE) != act_listen1_q[{beat_row, 2'(part)}]);
        end
      end
    end
  end

endmodule
