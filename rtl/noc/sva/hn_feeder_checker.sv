// Feeder checker

module hn_feeder_checker
  import hn_pkg::*;
#(
    parameter int FIFO_DEPTH = 8,
    parameter int ROW_WORDS  = 128
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        flush,
    input logic                                        start,
    input logic                                        busy,
    input logic                                        gbuf_valid,
    input logic                                        gbuf_ready,
    input hn_gb_req_t                                  gbuf_req,
    input logic                                        rsp_valid,
    input logic                                        rsp_error,
    input hn_gb_location_t                             rsp_location,
    input logic                                        layer_parity,
    input logic                                        ecc_valid,
    input hn_gb_ecc_fault_t                            ecc_fault,
    input logic                                        mesh_valid,
    input logic                                        mesh_ready,
    input hn_flit_t                                    mesh_flit,
    input logic                                        delay_push,
    input logic                                        fifo_in_ready,
    input logic             [     GB_READ_LATENCY-1:0] delay_valid_q,
    input logic                                        delay_pad,
    input logic                                        delay_reuse,
    input logic             [$clog2(FIFO_DEPTH+1)-1:0] credit_q,
    input logic                                        walk_valid_q,
    input logic                                        issue_fire,
    input logic                                        head_reuse,
    input logic                                        head_keep,
    input logic                                        head_waits_row,
    input logic             [ $clog2(ROW_WORDS+1)-1:0] row_landed_q,
    input logic             [ $clog2(ROW_WORDS+1)-1:0] row_free_q,
    input logic                                        row_write,
    input logic                                        row_read,
    input logic             [   $clog2(ROW_WORDS)-1:0] row_write_pointer_q,
    input logic             [   $clog2(ROW_WORDS)-1:0] row_read_pointer_q,
    input logic                                        row_rd_valid
);

  localparam int RowCountWidth = $clog2(ROW_WORDS + 1);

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
  assert property (delay_valid_q[GB_READ_LATENCY-1] && !delay_pad && !delay_reuse |-> rsp_valid)
  else $error("hn_feeder: read data missing at the end of the latency line");

  a_rsp_expected :
  assert property (rsp_valid && (flush_recent_q == '0)
      |-> delay_valid_q[GB_READ_LATENCY-1] && !delay_pad && !delay_reuse)
  else $error("hn_feeder: read data without a request");

  // Check the row buffer returns a word for every reused entry
  a_row_data :
  assert property (delay_valid_q[GB_READ_LATENCY-1] && delay_reuse |-> row_rd_valid)
  else $error("hn_feeder: row buffer word missing at the end of the latency line");

  // Check the row buffer counts stay in range and cover the words in flight
  a_row_landed_range :
  assert property (row_landed_q <= RowCountWidth'(ROW_WORDS))
  else $error("hn_feeder: row buffer holds %0d words", row_landed_q);

  a_row_free_range :
  assert property (row_free_q <= RowCountWidth'(ROW_WORDS))
  else $error("hn_feeder: row buffer has %0d free slots", row_free_q);

  a_row_claim_landed :
  assert property (issue_fire && head_reuse |-> row_landed_q != '0)
  else $error("hn_feeder: reused word issued before it landed");

  a_row_reserve_free :
  assert property (issue_fire && head_keep && !head_reuse |-> row_free_q != '0)
  else $error("hn_feeder: kept word issued into a full row buffer");

  a_row_same_slot :
  assert property (row_write && row_read |-> row_write_pointer_q != row_read_pointer_q)
  else $error("hn_feeder: row buffer slot read and written in one cycle");

  // Check a layer starts with an empty row buffer
  a_row_empty_at_start :
  assert property (start |-> row_landed_q == '0 && row_free_q == RowCountWidth'(ROW_WORDS)
      && row_write_pointer_q == row_read_pointer_q)
  else $error("hn_feeder: layer started with %0d words in the row buffer", row_landed_q);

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

  // Follow every accepted read through the buffer latency, dropping it at a flush
  logic [GB_READ_LATENCY:1] read_live_q;
  logic [GB_READ_LATENCY:1] read_parity_q;
  logic read_flagged_live;
  logic read_flagged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_live_q   <= '0;
      read_parity_q <= '0;
    end else begin
      read_live_q   <= flush ? '0 : {read_live_q[GB_READ_LATENCY-1:1], gbuf_valid && gbuf_ready};
      read_parity_q <= {read_parity_q[GB_READ_LATENCY-1:1], layer_parity};
    end
  end

  assign read_flagged = rsp_valid && rsp_error;
  assign read_flagged_live = read_flagged && read_live_q[GB_READ_LATENCY] && !flush;

  // Check a word is flagged exactly when it answers a live read and carries that read's layer
  a_ecc_live_only :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_valid == read_flagged_live)
  else
    $error(
        "hn_feeder: error flag %0d for a read whose live flag is %0d", ecc_valid, read_flagged_live
    );

  a_ecc_fault :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_valid
      |-> ecc_fault.location == rsp_location
      && ecc_fault.layer_parity == read_parity_q[GB_READ_LATENCY])
  else $error("hn_feeder: error report does not name the flagged word");

  c_ecc_live :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_valid);

  c_ecc_flushed :
  cover property (@(posedge clk) disable iff (!rst_n) read_flagged
      && (flush || !read_live_q[GB_READ_LATENCY]));

  c_stall :
  cover property (gbuf_valid && !gbuf_ready);

  c_pad :
  cover property (delay_valid_q[GB_READ_LATENCY-1] && delay_pad);

  c_row_reuse :
  cover property (issue_fire && head_reuse && !head_keep);

  c_row_keep :
  cover property (issue_fire && head_keep && !head_reuse);

  c_row_reuse_keep :
  cover property (issue_fire && head_reuse && head_keep);

  c_row_wait :
  cover property (head_waits_row);

  c_row_full :
  cover property (row_free_q == '0);

  c_row_reuse_pad :
  cover property (delay_valid_q[GB_READ_LATENCY-1] && delay_reuse && delay_pad);

endmodule
