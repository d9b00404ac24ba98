// Router checker

module hn_router_checker
  import hn_pkg::*;
#(
    parameter int ROW = 0,
    parameter int COL = 0,
    parameter int LOCAL_PORTS = 2
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             flush,
    input logic                                                             cfg_load,
    input hn_route_t                                                        cfg_route,
    input logic      [                ROUTER_INPUTS-1:0]                    in_valid,
    input logic      [                ROUTER_INPUTS-1:0]                    in_ready,
    input hn_flit_t  [                ROUTER_INPUTS-1:0]                    in_flit,
    input logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0]                    out_valid,
    input logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0]                    out_ready,
    input hn_flit_t  [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0]                    out_flit,
    input logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0][ROUTER_INPUTS-1:0] active_select_q,
    input logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0][ROUTER_INPUTS-1:0] legal_source,
    input logic                                                             active_valid_q,
    input logic                                                             active_parity_q,
    input logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0]                    output_sent_q,
    input logic      [                ROUTER_INPUTS-1:0]                    input_pop,
    input logic      [                ROUTER_INPUTS-1:0]                    input_done_q,
    input logic      [                ROUTER_INPUTS-1:0]                    head_valid,
    input hn_flit_t  [                ROUTER_INPUTS-1:0]                    head_flit,
    input logic                                                             table_switch
);

  localparam int Outputs = ROUTER_OUT_LOCAL0 + LOCAL_PORTS;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Route selection legal at this position
  function automatic logic select_legal(hn_route_sel_e select, logic [ROUTER_INPUTS-1:0] legal);
    case (select)
      ROUTE_NONE: return 1'b1;
      ROUTE_FROM_WEST: return legal[ROUTER_IN_WEST];
      ROUTE_FROM_EAST: return legal[ROUTER_IN_EAST];
      ROUTE_FROM_NORTH: return legal[ROUTER_IN_NORTH];
      ROUTE_FROM_SOUTH: return legal[ROUTER_IN_SOUTH];
      default: return 1'b0;
    endcase
  endfunction

  logic cfg_legal;

  always_comb begin
    cfg_legal = select_legal(cfg_route.north, legal_source[ROUTER_OUT_NORTH]) &
        select_legal(cfg_route.south, legal_source[ROUTER_OUT_SOUTH]) &
        select_legal(cfg_route.east, legal_source[ROUTER_OUT_EAST]) &
        select_legal(cfg_route.west, legal_source[ROUTER_OUT_WEST]) &
        select_legal(cfg_route.local0, legal_source[ROUTER_OUT_LOCAL0]);
    if (LOCAL_PORTS > 1) begin
      cfg_legal &= select_legal(cfg_route.local1, legal_source[Outputs-1]);
    end else begin
      cfg_legal &= (cfg_route.local1 == ROUTE_NONE);
    end
  end

  // Check the loaded table is legal here
  a_cfg_legal :
  assert property (cfg_load |-> cfg_legal)
  else $error("hn_router(%0d,%0d): illegal route table %h", ROW, COL, cfg_route);

  // Check links hold their flit until taken
  for (genvar port = 0; port < ROUTER_INPUTS; port++) begin : g_in
    a_in_hold :
    assert property (in_valid[port] && !in_ready[port] |=> in_valid[port] && $stable(in_flit[port]))
    else $error("hn_router(%0d,%0d): input %0d dropped or changed while stalled", ROW, COL, port);
  end

  for (genvar out = 0; out < Outputs; out++) begin : g_out
    a_out_hold :
    assert property (out_valid[out] && !out_ready[out] |=> out_valid[out] && $stable(out_flit[out]))
    else $error("hn_router(%0d,%0d): output %0d dropped or changed while stalled", ROW, COL, out);

    // Check the active table stays legal and one-hot
    a_active_legal :
    assert property ($onehot0(
        active_select_q[out]
    ) && ((active_select_q[out] & ~legal_source[out]) == '0))
    else $error("hn_router(%0d,%0d): output %0d selects %b", ROW, COL, out, active_select_q[out]);

    // Check an output offers only its selected head, of the active layer
    a_out_source :
    assert property (out_valid[out] |-> active_valid_q && ((active_select_q[out] & head_valid) != '0)
                     && (out_flit[out].tag.layer_parity == active_parity_q))
    else $error("hn_router(%0d,%0d): output %0d valid without an active source", ROW, COL, out);

    // Check an output takes each head once
    a_sent_quiet :
    assert property (output_sent_q[out] |-> !out_valid[out])
    else $error("hn_router(%0d,%0d): output %0d offered a flit twice", ROW, COL, out);
  end

  // Check lockstep multicast: a head leaves only after every selecting output took it
  for (genvar port = 0; port < ROUTER_INPUTS; port++) begin : g_lockstep
    logic all_taken;

    always_comb begin
      all_taken = 1'b1;
      for (int out = 0; out < Outputs; out++) begin
        if (active_select_q[out][port] && !(output_sent_q[out] || (out_valid[out] && out_ready[out]))) begin
          all_taken = 1'b0;
        end
      end
    end

    a_lockstep :
    assert property (input_pop[port] |-> all_taken && head_valid[port])
    else $error("hn_router(%0d,%0d): input %0d left before every branch took it", ROW, COL, port);

    c_multicast :
    cover property (input_pop[port] && ($countones(
        {
      active_select_q[0][port],
      active_select_q[1][port],
      active_select_q[2][port],
      active_select_q[3][port],
      active_select_q[ROUTER_OUT_LOCAL0][port]
    }
    ) > 1));
  end

  // Count the heads each input passed and each output took in the active layer
  logic [ROUTER_INPUTS-1:0][7:0] input_passed_q;
  logic [Outputs-1:0][7:0] output_took_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_passed_q <= '0;
      output_took_q  <= '0;
    end else if (flush || table_switch) begin
      input_passed_q <= '0;
      output_took_q  <= '0;
    end else begin
      for (int port = 0; port < ROUTER_INPUTS; port++) begin
        input_passed_q[port] <= input_passed_q[port] + 8'(input_pop[port]);
      end
      for (int out = 0; out < Outputs; out++) begin
        output_took_q[out] <= output_took_q[out] + 8'(out_valid[out] && out_ready[out]);
      end
    end
  end

  // Check every output takes each head of its selected input once and in order, as proved
  for (genvar out = 0; out < Outputs; out++) begin : g_delivery
    logic [7:0] passed;

    always_comb begin
      passed = '0;
      for (int port = 0; port < ROUTER_INPUTS; port++) begin
        passed |= active_select_q[out][port] ? input_passed_q[port] : 8'd0;
      end
    end

    a_out_in_step :
    assert property (active_valid_q && (active_select_q[out] != '0)
                     |-> output_took_q[out] == passed + 8'(output_sent_q[out]))
    else $error("hn_router(%0d,%0d): output %0d out of step with its input", ROW, COL, out);
  end

  // Check a head that may pass leaves in the cycle in which every branch that selects it can take
  // it, which is the step of the router progress proof
  for (genvar port = 0; port < ROUTER_INPUTS; port++) begin : g_progress
    logic head_free;
    logic branches_open;

    always_comb begin
      branches_open = 1'b1;
      head_free = head_valid[port] && active_valid_q && !input_done_q[port]
          && (head_flit[port].tag.layer_parity == active_parity_q);
      for (int out = 0; out < Outputs; out++) begin
        if (active_select_q[out][port] && !(output_sent_q[out] || out_ready[out])) begin
          branches_open = 1'b0;
        end
      end
      head_free &= (active_select_q[0][port] || active_select_q[1][port] || active_select_q[2][port]
                    || active_select_q[3][port] || active_select_q[ROUTER_OUT_LOCAL0][port]
                    || active_select_q[Outputs-1][port]);
    end

    a_head_progress :
    assert property (head_free && branches_open |-> input_pop[port])
    else
      $error("hn_router(%0d,%0d): input %0d held while every branch could take it", ROW, COL, port);
  end

  // Check a table switch leaves no branch half served
  a_switch_clean :
  assert property (table_switch |-> (output_sent_q == '0))
  else $error("hn_router(%0d,%0d): table switch with outputs mid-flit", ROW, COL);

  c_switch_busy :
  cover property (table_switch && active_valid_q && (head_valid != '0));

  c_hold_next_layer :
  cover property (active_valid_q && head_valid[ROUTER_IN_WEST]
                  && (head_flit[ROUTER_IN_WEST].tag.layer_parity != active_parity_q));

endmodule
