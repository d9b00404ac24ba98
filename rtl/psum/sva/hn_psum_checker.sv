// Psum spill and reload checker

module hn_psum_checker
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       cmd_flush,
    input logic                                       cmd_psum_cfg_valid,
    input logic                                       psum_cmd_cfg_ready,
    input logic                                       psum_cmd_done,
    input logic          [MESH_DIM*MESH_DIM-1:0]      psum_cluster_spill_ready,
    input logic          [MESH_DIM*MESH_DIM-1:0]      psum_cluster_reload_valid,
    input logic          [MESH_DIM*MESH_DIM-1:0]      cluster_psum_reload_ready,
    input hn_psum_pair_t [MESH_DIM*MESH_DIM-1:0]      psum_cluster_reload,
    input logic          [         MESH_DIM-1:0]      spill_gbuf_valid,
    input logic          [         MESH_DIM-1:0]      gbuf_spill_ready,
    input hn_gb_req_t    [         MESH_DIM-1:0]      spill_gbuf_req,
    input logic          [         MESH_DIM-1:0]      reload_gbuf_valid,
    input logic          [         MESH_DIM-1:0]      gbuf_reload_ready,
    input hn_gb_req_t    [         MESH_DIM-1:0]      reload_gbuf_req,
    input logic          [                  1:0]      entry_valid_q,
    input logic          [                  1:0]      done_sent_q,
    input logic                                       load_ptr_q,
    input logic                                       done_ptr_q,
    input logic                                       old_ptr_q,
    input logic                                       done_fire,
    input logic                                       retire,
    input logic          [         MESH_DIM-1:0][1:0] spill_drained,
    input logic          [         MESH_DIM-1:0][1:0] reload_drained
);

  // Count configurations taken and not yet released
  logic [3:0] open_layers_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_layers_q <= '0;
    end else if (cmd_flush) begin
      open_layers_q <= '0;
    end else begin
      open_layers_q <= open_layers_q + 4'(cmd_psum_cfg_valid && psum_cmd_cfg_ready)
          - 4'(psum_cmd_done);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check every done pulse releases a configuration that was taken
  a_done_taken :
  assert property (psum_cmd_done |-> open_layers_q != '0)
  else $error("hn_psum: done with no configuration open");

  a_flush_closed :
  assert property (cmd_flush |-> !psum_cmd_cfg_ready)
  else $error("hn_psum: configuration taken during a flush");

  a_open_bound :
  assert property (open_layers_q <= 4'd2)
  else $error("hn_psum: %0d configurations open", open_layers_q);

  // Check the entries are loaded, reported and freed in order
  a_load_free :
  assert property (cmd_psum_cfg_valid && psum_cmd_cfg_ready |-> !entry_valid_q[load_ptr_q])
  else $error("hn_psum: configuration loaded into a busy entry");

  a_done_oldest :
  assert property (done_fire |-> entry_valid_q[done_ptr_q] && !done_sent_q[done_ptr_q]
                   && (done_ptr_q == old_ptr_q || done_sent_q[old_ptr_q]))
  else $error("hn_psum: done for an entry that is not the oldest unreported one");

  a_retire_reported :
  assert property (retire |-> entry_valid_q[old_ptr_q] && done_sent_q[old_ptr_q])
  else $error("hn_psum: entry freed before its done");

  // Check a free entry holds no walk, no queued request and no stream waiting to start it
  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_free
    for (genvar entry = 0; entry < 2; entry++) begin : gen_entry
      a_free_drained :
      assert property (!entry_valid_q[entry] |-> spill_drained[row][entry]
                       && reload_drained[row][entry])
      else $error("hn_psum: row %0d still uses free entry %0d", row, entry);
    end
  end

  c_two_entries :
  cover property (entry_valid_q == 2'b11 && !done_sent_q[old_ptr_q]);

  c_refused_full :
  cover property (cmd_psum_cfg_valid && entry_valid_q == 2'b11);

  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_row
    // Check buffer requests hold until taken
    a_spill_hold :
    assert property (spill_gbuf_valid[row] && !gbuf_spill_ready[row] && !cmd_flush
                     |=> cmd_flush || (spill_gbuf_valid[row] && $stable(
        spill_gbuf_req[row]
    )))
    else $error("hn_psum: row %0d spill write changed while stalled", row);

    a_reload_hold :
    assert property (reload_gbuf_valid[row] && !gbuf_reload_ready[row] && !cmd_flush
                     |=> cmd_flush || (reload_gbuf_valid[row] && $stable(
        reload_gbuf_req[row]
    )))
    else $error("hn_psum: row %0d reload read changed while stalled", row);

    // Check direction and range of every request
    a_spill_kind :
    assert property (spill_gbuf_valid[row] |-> spill_gbuf_req[row].write
                     && ({1'b0, spill_gbuf_req[row].index} < region_words(
        spill_gbuf_req[row].region
    )))
    else $error("hn_psum: row %0d spill write outside the spill region", row);

    a_reload_kind :
    assert property (reload_gbuf_valid[row] |-> !reload_gbuf_req[row].write
                     && ({1'b0, reload_gbuf_req[row].index} < region_words(
        reload_gbuf_req[row].region
    )))
    else $error("hn_psum: row %0d reload read outside the spill region", row);
  end

  // Count the accepted spill writes and reload reads of each buffer word since the flush
  logic [7:0] word_writes_q[GB_WORDS];
  logic [7:0] word_reads_q[GB_WORDS];
  logic [MESH_DIM-1:0] spill_accept;
  logic [MESH_DIM-1:0] reload_accept;
  logic [MESH_DIM-1:0][7:0] spill_same;
  logic [MESH_DIM-1:0][7:0] reload_same;
  logic [MESH_DIM-1:0][7:0] reload_before;
  logic [MESH_DIM-1:0] reload_early;

  // Count the rows that meet on one word in a cycle. Two open layers can use one word index in
  // different regions, so each row adds every same-cycle access of its index at once.
  always_comb begin
    for (int row = 0; row < MESH_DIM; row++) begin
      spill_accept[row]  = spill_gbuf_valid[row] && gbuf_spill_ready[row];
      reload_accept[row] = reload_gbuf_valid[row] && gbuf_reload_ready[row];
    end
    for (int row = 0; row < MESH_DIM; row++) begin
      spill_same[row] = '0;
      reload_same[row] = '0;
      reload_before[row] = '0;
      for (int other = 0; other < MESH_DIM; other++) begin
        if (spill_accept[other] && spill_gbuf_req[other].index == spill_gbuf_req[row].index) begin
          spill_same[row] = spill_same[row] + 8'd1;
        end
        if (reload_accept[other] && reload_gbuf_req[other].index == reload_gbuf_req[row].index)
        begin
          reload_same[row] = reload_same[row] + 8'd1;
          if (other < row) begin
            reload_before[row] = reload_before[row] + 8'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_flush) begin
      for (int word = 0; word < GB_WORDS; word++) begin
        word_writes_q[word] <= '0;
        word_reads_q[word]  <= '0;
      end
    end else begin
      for (int row = 0; row < MESH_DIM; row++) begin
        if (spill_accept[row]) begin
          word_writes_q[spill_gbuf_req[row].index] <= word_writes_q[spill_gbuf_req[row].index]
              + spill_same[row];
        end
        if (reload_accept[row]) begin
          word_reads_q[reload_gbuf_req[row].index] <= word_reads_q[reload_gbuf_req[row].index]
              + reload_same[row];
        end
      end
    end
  end

  // Flag a read that finds no unmatched write once the rows ahead of it in the same cycle have
  // taken theirs. The counts wrap at 256 and are not cleared between layers, because two layers
  // can be open, so only their difference is compared.
  always_comb begin
    for (int row = 0; row < MESH_DIM; row++) begin
      logic [7:0] unmatched;
      unmatched = word_writes_q[reload_gbuf_req[row].index]
          - word_reads_q[reload_gbuf_req[row].index];
      reload_early[row] = reload_accept[row] && (unmatched <= reload_before[row]);
    end
  end

  // Check a reload read of a word is accepted only after a spill write of it
  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_order
    a_reload_after_spill :
    assert property (disable iff (!rst_n || cmd_flush) !reload_early[row])
    else
      $error(
          "hn_psum: row %0d reload read of word %0d before its spill write",
          row,
          reload_gbuf_req[row].index
      );
  end

  for (genvar cluster = 0; cluster < MESH_DIM * MESH_DIM; cluster++) begin : gen_cluster
    // Check an offered reload pair holds until the cluster takes it
    a_reload_offer_hold :
    assert property (psum_cluster_reload_valid[cluster] && !cluster_psum_reload_ready[cluster]
                     && !cmd_flush |=> cmd_flush || (psum_cluster_reload_valid[cluster] && $stable(
        psum_cluster_reload[cluster]
    )))
    else $error("hn_psum: cluster %0d reload pair dropped or changed while stalled", cluster);
  end

  // Check no input port is ready while the unit is in reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_closed :
  assert property (disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !psum_cmd_cfg_ready && psum_cluster_spill_ready == '0)
  else
    $error(
        "hn_psum: port ready during reset (cfg %b, spill %b)",
        psum_cmd_cfg_ready,
        psum_cluster_spill_ready
    );

endmodule
