// Post-processing checker

module hn_post_checker
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cmd_flush,
    input logic          [         MESH_DIM-1:0] request_flush_q,
    input logic                                  cmd_post_cfg_valid,
    input logic                                  post_cmd_cfg_ready,
    input logic                                  cfg_parity,
    input logic          [                  1:0] slot_valid_q,
    input logic          [MESH_DIM*MESH_DIM-1:0] cluster_post_valid,
    input logic          [MESH_DIM*MESH_DIM-1:0] post_cluster_ready,
    input hn_psum_pair_t [MESH_DIM*MESH_DIM-1:0] cluster_post_psum,
    input logic          [         MESH_DIM-1:0] post_gbuf_write_valid,
    input logic          [         MESH_DIM-1:0] gbuf_post_write_ready,
    input hn_gb_req_t    [         MESH_DIM-1:0] post_gbuf_write_req,
    input logic          [         MESH_DIM-1:0] post_gbuf_read_valid,
    input logic          [         MESH_DIM-1:0] gbuf_post_read_ready,
    input hn_gb_req_t    [         MESH_DIM-1:0] post_gbuf_read_req,
    input logic                                  post_cmd_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check a configuration lands in a free slot
  a_cfg_slot_free :
  assert property (cmd_post_cfg_valid && post_cmd_cfg_ready |-> !slot_valid_q[cfg_parity])
  else $error("hn_post: configuration for parity %0d while that layer is active", cfg_parity);

  // Check a done pulse retires an active layer
  a_done_has_layer :
  assert property (post_cmd_done |-> $past(slot_valid_q != '0) && !$past(cmd_flush))
  else $error("hn_post: done with no active layer");

  for (genvar cluster = 0; cluster < MESH_DIM * MESH_DIM; cluster++) begin : gen_cluster
    // Check the cluster holds an offered pair
    a_psum_hold :
    assert property (cluster_post_valid[cluster] && !post_cluster_ready[cluster] && !cmd_flush
                     |=> cmd_flush || (cluster_post_valid[cluster]
                                       && $stable(
        cluster_post_psum[cluster]
    )))
    else $error("hn_post: cluster %0d dropped or changed an offered pair", cluster);
  end

  for (genvar group = 0; group < MESH_DIM; group++) begin : gen_group
    // Check buffer requests hold until taken
    a_write_hold :
    assert property (post_gbuf_write_valid[group] && !gbuf_post_write_ready[group] && !cmd_flush
                     |=> cmd_flush || (post_gbuf_write_valid[group]
                                       && $stable(
        post_gbuf_write_req[group]
    )))
    else $error("hn_post: group %0d write request changed while stalled", group);

    a_read_hold :
    assert property (post_gbuf_read_valid[group] && !gbuf_post_read_ready[group] && !cmd_flush
                     |=> cmd_flush || (post_gbuf_read_valid[group]
                                       && $stable(
        post_gbuf_read_req[group]
    )))
    else $error("hn_post: group %0d read request changed while stalled", group);

    // Check request direction and range
    a_write_kind :
    assert property (post_gbuf_write_valid[group] |-> post_gbuf_write_req[group].write
                     && ({1'b0, post_gbuf_write_req[group].index}
                         < region_words(
        post_gbuf_write_req[group].region
    )))
    else $error("hn_post: group %0d write outside its region", group);

    a_read_kind :
    assert property (post_gbuf_read_valid[group] |-> !post_gbuf_read_req[group].write
                     && ({1'b0, post_gbuf_read_req[group].index}
                         < region_words(
        post_gbuf_read_req[group].region
    )))
    else $error("hn_post: group %0d read request outside its region or marked as write", group);

    // Check nothing leaves during a flush
    a_flush_quiet :
    assert property (cmd_flush |-> !post_gbuf_write_valid[group] && !post_gbuf_read_valid[group])
    else $error("hn_post: group %0d request during flush", group);

    c_write_stall :
    cover property (post_gbuf_write_valid[group] && !gbuf_post_write_ready[group]);
  end

  // Check every group's copy of the flush equals the flush
  a_request_flush :
  assert property (request_flush_q == {MESH_DIM{cmd_flush}})
  else $error("hn_post: request flush %b with the flush at %b", request_flush_q, cmd_flush);

  // Check no input port is ready while the unit is in reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_closed :
  assert property (disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !post_cmd_cfg_ready && post_cluster_ready == '0)
  else
    $error(
        "hn_post: port ready during reset (cfg %b, psum %b)", post_cmd_cfg_ready, post_cluster_ready
    );

  c_two_layers :
  cover property (slot_valid_q == 2'b11);

  c_done :
  cover property (post_cmd_done);

endmodule
