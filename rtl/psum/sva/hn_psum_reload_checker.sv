// Psum reload reader checker

module hn_psum_reload_checker
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     flush,
    input logic             [     MESH_DIM-1:0][  PSUM_COUNT_W-1:0] words,
    input logic             [     MESH_DIM-1:0]                     start,
    input logic             [     MESH_DIM-1:0]                     walk_active,
    input logic             [     MESH_DIM-1:0]                     step,
    input logic             [     MESH_DIM-1:0][RELOAD_LEVEL_W-1:0] credit_level,
    input logic             [     MESH_DIM-1:0][RELOAD_LEVEL_W-1:0] stored_level,
    input logic             [     MESH_DIM-1:0][  PSUM_COUNT_W-1:0] requested_count,
    input logic             [     MESH_DIM-1:0][  PSUM_COUNT_W-1:0] source_count,
    input logic                                                     gbuf_rsp_valid,
    input logic             [GB_READ_LATENCY:1]                     tag_valid_q,
    input logic                                                     gbuf_valid,
    input logic                                                     gbuf_ready,
    input logic                                                     accept_parity,
    input logic                                                     gbuf_rsp_error,
    input hn_gb_location_t                                          gbuf_rsp_location,
    input logic                                                     ecc_valid,
    input hn_gb_ecc_fault_t                                         ecc_fault
);

  // Follow a flush through the read latency, because reads it cancels still return data
  logic [GB_READ_LATENCY:1] flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= '0;
    end else begin
      flushed_q <= {flushed_q[GB_READ_LATENCY-1:1], flush};
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Check returned data matches a read in flight
  a_rsp_tagged :
  assert property (gbuf_rsp_valid && (flushed_q == '0) |-> tag_valid_q[GB_READ_LATENCY])
  else $error("hn_psum_reload: data returned with no read in flight");

  a_tag_answered :
  assert property (tag_valid_q[GB_READ_LATENCY] |-> gbuf_rsp_valid)
  else $error("hn_psum_reload: read in flight returned no data");

  for (genvar stream = 0; stream < MESH_DIM; stream++) begin : gen_stream
    // Check stored words never exceed the reserved slots
    a_stored_reserved :
    assert property (stored_level[stream] <= credit_level[stream])
    else $error("hn_psum_reload: stream %0d holds more words than it reserved", stream);

    a_credit_bound :
    assert property (credit_level[stream] <= RELOAD_LEVEL_W'(RELOAD_DEPTH))
    else $error("hn_psum_reload: stream %0d over-reserved", stream);

    // Check the spill writer runs at most one pass of words ahead of the reads
    a_writer_ahead :
    assert property (walk_active[stream] |-> PSUM_COUNT_W'(source_count[stream]
        - requested_count[stream]) <= words[stream])
    else $error("hn_psum_reload: stream %0d writer ahead by more than a pass", stream);

    // Check a layer starts with no read counted and only after the walk of the one before
    a_start_idle :
    assert property (start[stream] |-> !walk_active[stream])
    else $error("hn_psum_reload: stream %0d started a layer during a walk", stream);

    a_start_count :
    assert property (start[stream] |=> requested_count[stream] == '0)
    else $error("hn_psum_reload: stream %0d read count not cleared at its start", stream);

    a_requested_written :
    assert property (walk_active[stream] |-> requested_count[stream] <= source_count[stream])
    else $error("hn_psum_reload: stream %0d requested more words than its source wrote", stream);

    a_step_written :
    assert property (step[stream] |-> source_count[stream] != requested_count[stream])
    else $error("hn_psum_reload: stream %0d read a word before its write was counted", stream);
  end

  // Follow every accepted read through the buffer latency, dropping it at a flush
  logic [GB_READ_LATENCY:1] read_live_q;
  logic [GB_READ_LATENCY:1] read_parity_q;
  logic read_flagged;
  logic read_flagged_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_live_q   <= '0;
      read_parity_q <= '0;
    end else begin
      read_live_q   <= flush ? '0 : {read_live_q[GB_READ_LATENCY-1:1], gbuf_valid && gbuf_ready};
      read_parity_q <= {read_parity_q[GB_READ_LATENCY-1:1], accept_parity};
    end
  end

  assign read_flagged = gbuf_rsp_valid && gbuf_rsp_error;
  assign read_flagged_live = read_flagged && read_live_q[GB_READ_LATENCY] && !flush;

  // Check a word is flagged exactly when it answers a live read and carries that read's layer
  a_ecc_live_only :
  assert property (disable iff (!rst_n) ecc_valid == read_flagged_live)
  else
    $error(
        "hn_psum_reload: error flag %0d for a read whose live flag is %0d",
        ecc_valid,
        read_flagged_live
    );

  a_ecc_fault :
  assert property (disable iff (!rst_n) ecc_valid |-> ecc_fault.location == gbuf_rsp_location
      && ecc_fault.layer_parity == read_parity_q[GB_READ_LATENCY])
  else $error("hn_psum_reload: error report does not name the flagged word");

  c_ecc_live :
  cover property (disable iff (!rst_n) ecc_valid);

  c_ecc_flushed :
  cover property (disable iff (!rst_n) read_flagged && (flush || !read_live_q[GB_READ_LATENCY]));

endmodule
