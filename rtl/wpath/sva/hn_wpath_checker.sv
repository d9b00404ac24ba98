// Weight path checker

module hn_wpath_checker
  import hn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             cmd_flush,
    input logic                             cmd_sources_stop,
    input logic                             cmd_wpath_cfg_valid,
    input logic                             wpath_cmd_cfg_ready,
    input hn_wpath_cfg_t                    cmd_wpath_cfg,
    input logic                             dma_wpath_reserve_valid,
    input logic                             wpath_dma_reserve_ready,
    input logic          [             4:0] dma_wpath_reserve_beats,
    input logic                             wpath_mesh_valid,
    input logic                             mesh_wpath_ready,
    input hn_flit_t                         wpath_mesh_flit,
    input logic                             wpath_cmd_done,
    input logic          [  WRING_SLOT_W:0] reserve_ptr_q,
    input logic          [  WRING_SLOT_W:0] read_ptr_q,
    input logic          [  WRING_SLOT_W:0] free_ptr_q,
    input logic                             write_valid_q,
    input logic          [WRING_SLOT_W-1:0] write_slot_q,
    input logic          [ WRING_SLOTS-1:0] landed_q,
    input logic                             issue_read,
    input logic                             slot_landed,
    input logic                             pipe_out_valid,
    input logic                             queue_in_ready,
    input logic                             ram_rd_valid,
    input logic                             issue_empty_q
);

  localparam int PtrWidth = WRING_SLOT_W + 1;
  localparam logic [PtrWidth-1:0] RingSlots = PtrWidth'(WRING_SLOTS);

  logic [PtrWidth-1:0] reserved_span;
  logic [PtrWidth-1:0] read_span;

  assign reserved_span = reserve_ptr_q - free_ptr_q;
  assign read_span = read_ptr_q - free_ptr_q;

  // Reads issued before a flush still leave the RAM afterwards
  logic [1:0] flush_recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_recent_q <= '0;
    end else begin
      flush_recent_q <= {flush_recent_q[0], cmd_flush};
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || cmd_flush);

  // Check handshakes hold until taken
  a_cfg_hold :
  assert property (cmd_wpath_cfg_valid && !wpath_cmd_cfg_ready |=> cmd_wpath_cfg_valid && $stable(
      cmd_wpath_cfg
  ))
  else $error("hn_wpath: configuration changed while waiting");

  // The fault sequence's cancel may withdraw a reservation that waits while the sources are stopped
  a_reserve_hold :
  assert property (dma_wpath_reserve_valid && !wpath_dma_reserve_ready && !cmd_sources_stop |=>
                   dma_wpath_reserve_valid
                   && $stable(
      dma_wpath_reserve_beats
  ))
  else $error("hn_wpath: reservation changed while waiting");

  a_mesh_hold :
  assert property (wpath_mesh_valid && !mesh_wpath_ready |=> wpath_mesh_valid && $stable(
      wpath_mesh_flit
  ))
  else $error("hn_wpath: flit changed while stalled");

  // Check that a fault grants no ring slots before its cancel, because a weight read of the faulted
  // descriptors would hold them unfilled ahead of the read pointer
  a_reserve_stopped :
  assert property (cmd_sources_stop |-> !(dma_wpath_reserve_valid && wpath_dma_reserve_ready))
  else $error("hn_wpath: ring slots reserved while the fault sequence drains");

  // Check pointer order: free, then read, then reserve, within one ring
  a_pointer_order :
  assert property ((read_span <= reserved_span) && (reserved_span <= RingSlots))
  else $error("hn_wpath: pointers out of order");

  // Check a slot lands once per reservation and is read only after landing
  a_no_double_land :
  assert property (write_valid_q |-> !landed_q[write_slot_q])
  else $error("hn_wpath: slot %0d written twice", write_slot_q);

  a_read_landed :
  assert property (issue_read |-> slot_landed)
  else $error("hn_wpath: read of a slot that has not landed");

  // Check the beat queue never drops RAM data
  a_queue_room :
  assert property (pipe_out_valid |-> queue_in_ready)
  else $error("hn_wpath: beat queue overflow");

  a_ram_in_step :
  assert property (ram_rd_valid && (flush_recent_q == '0) |-> pipe_out_valid)
  else $error("hn_wpath: RAM data without a tracked read");

  // Check no input port is ready while the unit is in reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_closed :
  assert property (disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !wpath_cmd_cfg_ready && !wpath_dma_reserve_ready)
  else
    $error(
        "hn_wpath: port ready during reset (cfg %b, reserve %b)",
        wpath_cmd_cfg_ready,
        wpath_dma_reserve_ready
    );

  c_ring_full :
  cover property (dma_wpath_reserve_valid && !wpath_dma_reserve_ready);

  c_empty_layer :
  cover property (issue_empty_q && wpath_cmd_done);

  c_stall :
  cover property (wpath_mesh_valid && !mesh_wpath_ready);

endmodule
