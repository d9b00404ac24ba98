// Feeder checker

module hn_feeder_checker
  import hn_pkg::*;
#(
    parameter int FIFO_DEPTH = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input logic                                  start,
    input logic                                  busy,
    input logic                                  gbuf_valid,
    input logic                                  gbuf_ready,
    input hn_gb_req_t                            gbuf_req,
    input logic                                  rsp_valid,
    input logic                                  mesh_valid,
    input logic                                  mesh_ready,
    input hn_flit_t                              mesh_flit,
    input logic                                  delay_push,
    input logic                                  fifo_in_ready,
    input logic       [     GB_READ_LATENCY-1:0] delay_valid_q,
    input logic                                  delay_pad,
    input logic       [$clog2(FIFO_DEPTH+1)-1:0] credit_q,
    input logic                                  walk_valid_q
);

  localparam int CreditWidth = $clog2(FIFO_DEPTH + 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Reads issued before a flush still return afterwards
  logic [GB_READ_LATENCY:0] flush_recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_recent_q <= '0;
    end else begin
      flush_recent_q <= {flush_recent_q[GB_READ_LATENCY-1:0], flush};
    end
  end

  // Check buffer and mesh handshakes hold until taken
  a_gbuf_hold :
  assert property (gbuf_valid && !gbuf_ready |=> gbuf_valid && $stable(gbuf_req))
  else $error("hn_feeder: buffer request changed while stalled");

  a_gbuf_read_only :
  assert property (gbuf_valid |-> !gbuf_req.write)
  else $error("hn_feeder: write request");

  a_mesh_hold :
  assert property (mesh_valid && !mesh_ready |=> mesh_valid && $stable(mesh_flit))
  else $error("hn_feeder: flit changed while stalled");

  // Check read data arrives exactly with its entry
  a_rsp_with_entry :
  assert property (delay_valid_q[GB_READ_LATENCY-1] && !delay_pad |-> rsp_valid)
  else $error("hn_feeder: read data missing at the end of the latency line");

  a_rsp_expected :
  assert property (rsp_valid && (flush_recent_q == '0) |-> delay_valid_q[GB_READ_LATENCY-1] && !delay_pad)
  else $error("hn_feeder: read data without a request");

  // Check the output queue always has room for returning data
  a_queue_room :
  assert property (delay_push |-> fifo_in_ready)
  else $error("hn_feeder: output queue overflow");

  a_credit_range :
  assert property (credit_q <= CreditWidth'(FIFO_DEPTH))
  else $error("hn_feeder: credit %0d out of range", credit_q);

  // Check the walker only runs inside a layer
  a_walk_in_layer :
  assert property (walk_valid_q |-> busy)
  else $error("hn_feeder: walking while idle");

  a_start_idle :
  assert property (start |-> !busy)
  else $error("hn_feeder: started while busy");

  c_stall :
  cover property (gbuf_valid && !gbuf_ready);

  c_pad :
  cover property (delay_valid_q[GB_READ_LATENCY-1] && delay_pad);

endmodule
