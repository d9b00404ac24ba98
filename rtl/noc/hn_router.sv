// Circuit-switched mesh router

module hn_router
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int ROW = 0,
    parameter int COL = 0,
    parameter int LOCAL_PORTS = 2
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          flush,
    input  logic                                          cfg_load,
    input  hn_route_t                                     cfg_route,
    input  logic                                          cfg_parity,
    output logic                                          shadow_empty,
    input  logic      [                ROUTER_INPUTS-1:0] in_valid,
    output logic      [                ROUTER_INPUTS-1:0] in_ready,
    input  hn_flit_t  [                ROUTER_INPUTS-1:0] in_flit,
    output logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0] out_valid,
    input  logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0] out_ready,
    output hn_flit_t  [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0] out_flit
);

  localparam int Outputs = ROUTER_OUT_LOCAL0 + LOCAL_PORTS;
  localparam int FlitWidth = $bits(hn_flit_t);

  // Outputs and inputs that have a neighbour or an edge source
  localparam logic HasNorth = (ROW > 0);
  localparam logic HasSouth = (ROW < MESH_DIM - 1);
  localparam logic HasEast = (COL < MESH_DIM - 1);
  localparam logic HasWest = (COL > 0);

  typedef logic [ROUTER_INPUTS-1:0] input_mask_t;

  // Legal sources per output, by input position (south, north, east, west)
  localparam input_mask_t LegalNorth = {HasSouth, 1'b0, 1'b1, 1'b1};
  localparam input_mask_t LegalSouth = {1'b0, HasNorth, 1'b1, 1'b1};
  localparam input_mask_t LegalEast = 4'b0001;
  localparam input_mask_t LegalWest = 4'b0010;
  localparam input_mask_t LegalLocal = {HasSouth, HasNorth, 1'b1, 1'b1};

  input_mask_t [Outputs-1:0] legal_source;
  hn_route_sel_e [Outputs-1:0] cfg_select;
  input_mask_t [Outputs-1:0] cfg_onehot;

  input_mask_t [Outputs-1:0] active_select_q;
  logic active_valid_q;
  logic active_parity_q;
  input_mask_t [Outputs-1:0] shadow_select_q;
  logic shadow_valid_q;
  logic shadow_parity_q;
  input_mask_t input_done_q;
  logic [Outputs-1:0] output_sent_q;

  input_mask_t head_valid;
  input_mask_t head_ready;
  hn_flit_t [ROUTER_INPUTS-1:0] head_flit;
  input_mask_t input_used;
  input_mask_t input_pass;
  input_mask_t input_pop;
  input_mask_t input_blocked;
  logic [Outputs-1:0] output_taken;
  logic table_done;
  logic table_switch;
  logic [ROUTER_INPUTS-1:0][1:0] stage_level_unused;
  logic [13:0] route_reserved_unused;

  assign route_reserved_unused = cfg_route.reserved;

  // Legal selections for this position
  always_comb begin
    legal_source = '0;
    legal_source[ROUTER_OUT_NORTH] = HasNorth ? LegalNorth : '0;
    legal_source[ROUTER_OUT_SOUTH] = HasSouth ? LegalSouth : '0;
    legal_source[ROUTER_OUT_EAST] = HasEast ? LegalEast : '0;
    legal_source[ROUTER_OUT_WEST] = HasWest ? LegalWest : '0;
    for (int port = 0; port < LOCAL_PORTS; port++) begin
      legal_source[ROUTER_OUT_LOCAL0+port] = LegalLocal;
    end
  end

  // Decode the offered table into one-hot selections
  always_comb begin
    cfg_select = '{default: ROUTE_NONE};
    cfg_select[ROUTER_OUT_NORTH] = cfg_route.north;
    cfg_select[ROUTER_OUT_SOUTH] = cfg_route.south;
    cfg_select[ROUTER_OUT_EAST] = cfg_route.east;
    cfg_select[ROUTER_OUT_WEST] = cfg_route.west;
    cfg_select[ROUTER_OUT_LOCAL0] = cfg_route.local0;
    if (LOCAL_PORTS > 1) begin
      cfg_select[Outputs-1] = cfg_route.local1;
    end
  end

  // Drop selections that are illegal here, so a bad table cannot reach a missing link
  always_comb begin
    for (int out = 0; out < Outputs; out++) begin
      cfg_onehot[out] = '0;
      case (cfg_select[out])
        ROUTE_FROM_WEST: cfg_onehot[out][ROUTER_IN_WEST] = 1'b1;
        ROUTE_FROM_EAST: cfg_onehot[out][ROUTER_IN_EAST] = 1'b1;
        ROUTE_FROM_NORTH: cfg_onehot[out][ROUTER_IN_NORTH] = 1'b1;
        ROUTE_FROM_SOUTH: cfg_onehot[out][ROUTER_IN_SOUTH] = 1'b1;
        default: cfg_onehot[out] = '0;
      endcase
      cfg_onehot[out] &= legal_source[out];
    end
  end

  // Input register stages
  for (genvar port = 0; port < ROUTER_INPUTS; port++) begin : g_input
    hn_noc_fifo #(
        .WIDTH(FlitWidth),
        .DEPTH(2)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid[port]),
        .in_ready (in_ready[port]),
        .in_data  (in_flit[port]),
        .out_valid(head_valid[port]),
        .out_ready(input_pop[port]),
        .out_data (head_flit[port]),
        .level    (stage_level_unused[port])
    );
  end

  // Inputs in use by the active table
  always_comb begin
    input_used = '0;
    for (int out = 0; out < Outputs; out++) begin
      input_used |= active_select_q[out];
    end
  end

  // Hold flits of the next layer and flits behind a finished input
  always_comb begin
    for (int port = 0; port < ROUTER_INPUTS; port++) begin
      input_pass[port] = active_valid_q & ~input_done_q[port]
          & (head_flit[port].tag.layer_parity == active_parity_q);
    end
  end

  // Offer each head to its selecting outputs until each has taken it
  always_comb begin
    for (int out = 0; out < Outputs; out++) begin
      out_valid[out] = |(active_select_q[out] & head_valid & input_pass) & ~output_sent_q[out];
      out_flit[out]  = '0;
      for (int port = 0; port < ROUTER_INPUTS; port++) begin
        out_flit[out] |= active_select_q[out][port] ? head_flit[port] : '0;
      end
    end
  end

  assign output_taken = out_valid & out_ready;

  // Pop an input once every selecting output has taken its flit
  always_comb begin
    input_blocked = '0;
    for (int out = 0; out < Outputs; out++) begin
      if (!(output_sent_q[out] || output_taken[out])) begin
        input_blocked |= active_select_q[out];
      end
    end
    head_ready = input_used & input_pass & ~input_blocked;
    input_pop  = head_valid & head_ready;
  end

  // Track outputs that already took the current head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_sent_q <= '0;
    end else begin
      for (int out = 0; out < Outputs; out++) begin
        if (flush || (|(active_select_q[out] & input_pop))) begin
          output_sent_q[out] <= 1'b0;
        end else if (output_taken[out]) begin
          output_sent_q[out] <= 1'b1;
        end
      end
    end
  end

  // Record inputs that passed their last flit of the layer
  assign table_done   = &(input_done_q | ~input_used);
  assign table_switch = shadow_valid_q & (~active_valid_q | table_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_done_q <= '0;
    end else if (flush || table_switch) begin
      input_done_q <= '0;
    end else begin
      for (int port = 0; port < ROUTER_INPUTS; port++) begin
        if (input_pop[port] && head_flit[port].tag.last) begin
          input_done_q[port] <= 1'b1;
        end
      end
    end
  end

  // Shadow table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
    end else if (flush || cfg_load || table_switch) begin
      shadow_valid_q <= ~flush & cfg_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_select_q <= '0;
      shadow_parity_q <= 1'b0;
    end else if (cfg_load) begin
      shadow_select_q <= cfg_onehot;
      shadow_parity_q <= cfg_parity;
    end
  end

  // Active table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
    end else if (flush || table_switch) begin
      active_valid_q <= ~flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_select_q <= '0;
      active_parity_q <= 1'b0;
    end else if (flush || table_switch) begin
      active_select_q <= flush ? '0 : shadow_select_q;
      active_parity_q <= flush ? 1'b0 : shadow_parity_q;
    end
  end

  assign shadow_empty = ~shadow_valid_q;

endmodule
