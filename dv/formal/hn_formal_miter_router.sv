// Reset miter of the router

module hn_formal_miter_router
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int ROW = 1,
    parameter int COL = 1,
    parameter int LOCAL_PORTS = 2
) (
    input logic                                          clk,
    input logic                                          reset_request,
    input logic                                          flush,
    input logic                                          cfg_load,
    input hn_route_t                                     cfg_route,
    input logic                                          cfg_parity,
    input logic      [                ROUTER_INPUTS-1:0] in_valid,
    input logic      [                ROUTER_INPUTS-1:0] in_parity,
    input logic      [                ROUTER_INPUTS-1:0] in_last,
    input logic      [                ROUTER_INPUTS-1:0] in_data,
    input logic      [ROUTER_OUT_LOCAL0+LOCAL_PORTS-1:0] out_ready
);

  localparam int Outputs = ROUTER_OUT_LOCAL0 + LOCAL_PORTS;

  // Reset in the first cycle and whenever requested later
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q & ~reset_request;

  // The router reads only the parity and last bits of a flit, so one data bit stands for the rest
  hn_flit_t [ROUTER_INPUTS-1:0] in_flit;

  always_comb begin
    for (int port = 0; port < ROUTER_INPUTS; port++) begin
      in_flit[port] = '0;
      in_flit[port].tag.layer_parity = in_parity[port];
      in_flit[port].tag.last = in_last[port];
      in_flit[port].data[0] = in_data[port];
    end
  end

  // Original and mutated router on the same inputs
  logic [ROUTER_INPUTS-1:0] gold_in_ready;
  logic [ROUTER_INPUTS-1:0] gate_in_ready;
  logic [Outputs-1:0] gold_out_valid;
  logic [Outputs-1:0] gate_out_valid;
  hn_flit_t [Outputs-1:0] gold_out_flit;
  hn_flit_t [Outputs-1:0] gate_out_flit;
  logic gold_shadow_empty;
  logic gate_shadow_empty;

  hn_router #(
      .MESH_DIM   (MESH_DIM),
      .ROW        (ROW),
      .COL        (COL),
      .LOCAL_PORTS(LOCAL_PORTS)
  ) u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cfg_load    (cfg_load),
      .cfg_route   (cfg_route),
      .cfg_parity  (cfg_parity),
      .shadow_empty(gold_shadow_empty),
      .in_valid    (in_valid),
      .in_ready    (gold_in_ready),
      .in_flit     (in_flit),
      .out_valid   (gold_out_valid),
      .out_ready   (out_ready),
      .out_flit    (gold_out_flit)
  );

  hn_router_mutant #(
      .MESH_DIM   (MESH_DIM),
      .ROW        (ROW),
      .COL        (COL),
      .LOCAL_PORTS(LOCAL_PORTS)
  ) u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .cfg_load    (cfg_load),
      .cfg_route   (cfg_route),
      .cfg_parity  (cfg_parity),
      .shadow_empty(gate_shadow_empty),
      .in_valid    (in_valid),
      .in_ready    (gate_in_ready),
      .in_flit     (in_flit),
      .out_valid   (gate_out_valid),
      .out_ready   (out_ready),
      .out_flit    (gate_out_flit)
  );

  // Compare every output in every cycle out of reset
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((gold_in_ready == gate_in_ready) && (gold_out_valid == gate_out_valid)
              && (gold_out_flit == gate_out_flit) && (gold_shadow_empty == gate_shadow_empty));
    end
  end

endmodule
