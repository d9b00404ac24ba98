// Command processor port checker

module hn_cmd_port_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      cmd_dma_read_valid,
    input logic                                      dma_cmd_read_ready,
    input hn_dma_read_cmd_t                          cmd_dma_read_cmd,
    input logic                                      cmd_dma_write_valid,
    input logic                                      dma_cmd_write_ready,
    input hn_dma_write_cmd_t                         cmd_dma_write_cmd,
    input logic              [MESH_DIM*MESH_DIM-1:0] cmd_cluster_cfg_valid,
    input logic              [MESH_DIM*MESH_DIM-1:0] cluster_cmd_cfg_ready,
    input logic                                      cmd_feeder_cfg_valid,
    input logic                                      feeder_cmd_cfg_ready,
    input hn_feeder_cfg_t                            cmd_feeder_cfg,
    input logic                                      cmd_wpath_cfg_valid,
    input logic                                      wpath_cmd_cfg_ready,
    input hn_wpath_cfg_t                             cmd_wpath_cfg,
    input logic                                      cmd_post_cfg_valid,
    input logic                                      post_cmd_cfg_ready,
    input logic                                      cmd_psum_cfg_valid,
    input logic                                      psum_cmd_cfg_ready,
    input hn_psum_cfg_t                              cmd_psum_cfg,
    input logic                                      cmd_flush,
    input logic                                      cmd_flush_next,
    input logic                                      cmd_sources_stop,
    input logic                                      records_busy
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Commands hold until taken
  a_read_hold :
  assert property (cmd_dma_read_valid && !dma_cmd_read_ready |=> cmd_dma_read_valid && $stable(
      cmd_dma_read_cmd
  ))
  else $error("hn_cmd: DMA read command changed before it was taken");

  a_write_hold :
  assert property (cmd_dma_write_valid && !dma_cmd_write_ready |=> cmd_dma_write_valid && $stable(
      cmd_dma_write_cmd
  ))
  else $error("hn_cmd: DMA write command changed before it was taken");

  // Configurations hold until taken, except through a flush
  a_feeder_hold :
  assert property (cmd_feeder_cfg_valid && !feeder_cmd_cfg_ready && !cmd_flush |=>
                   cmd_feeder_cfg_valid && $stable(
      cmd_feeder_cfg
  ))
  else $error("hn_cmd: feeder configuration changed before it was taken");

  a_wpath_hold :
  assert property (cmd_wpath_cfg_valid && !wpath_cmd_cfg_ready && !cmd_flush |=>
                   cmd_wpath_cfg_valid && $stable(
      cmd_wpath_cfg
  ))
  else $error("hn_cmd: weight path configuration changed before it was taken");

  a_post_hold :
  assert property (cmd_post_cfg_valid && !post_cmd_cfg_ready && !cmd_flush |=> cmd_post_cfg_valid)
  else $error("hn_cmd: post configuration dropped before it was taken");

  a_psum_hold :
  assert property (cmd_psum_cfg_valid && !psum_cmd_cfg_ready && !cmd_flush |=>
                   cmd_psum_cfg_valid && $stable(
      cmd_psum_cfg
  ))
  else $error("hn_cmd: psum configuration changed before it was taken");

  a_cluster_hold :
  assert property ((cmd_cluster_cfg_valid & ~cluster_cmd_cfg_ready) != '0 && !cmd_flush |=>
                   ((cmd_cluster_cfg_valid & $past(
      cmd_cluster_cfg_valid & ~cluster_cmd_cfg_ready
  )) == $past(
      cmd_cluster_cfg_valid & ~cluster_cmd_cfg_ready
  )))
  else $error("hn_cmd: cluster configuration dropped before it was taken");

  // No store or semaphore write leaves while a record waits in the record writer or is unanswered
  a_write_behind_records :
  assert property (cmd_dma_write_valid && (cmd_dma_write_cmd.kind != DMA_WRITE_RECORD) |->
                   !records_busy)
  else $error("hn_cmd: store or semaphore write issued while an older record waits");

  // Sources stop before and during a flush
  a_stop_with_flush :
  assert property (cmd_flush |-> cmd_sources_stop)
  else $error("hn_cmd: flush without the sources stopped");

  c_flush :
  cover property ($rose(cmd_flush));

  // Check the early flush leads the flush by exactly one cycle
  a_flush_next :
  assert property (cmd_flush == $past(cmd_flush_next))
  else $error("hn_cmd: flush %b after an early flush of %b", cmd_flush, $past(cmd_flush_next));

  // Check both flushes are low in reset, from its second edge
  a_flush_reset :
  assert property (disable iff (1'b0) !rst_n && $past(!rst_n) |-> !cmd_flush && !cmd_flush_next)
  else $error("hn_cmd: flush in reset");

endmodule
