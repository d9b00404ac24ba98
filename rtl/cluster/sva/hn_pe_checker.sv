// Processing element checker

// A checker reads only the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hn_pe_checker
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic                              cfg_take,
    input logic                              layer_active,
    input logic                              act_take,
    input logic                              act_ready,
    input logic                              weight_take,
    input logic                              weight_ready,
    input logic                              preload_take,
    input logic                              preload_ready,
    input logic                              preload_open_q,
    input logic                              preload_full_q,
    input logic        [    WEIGHT_WORD_W:0] preload_word_q,
    input logic        [    WEIGHT_WORD_W:0] offered_weight_flits,
    input logic                              run,
    input logic        [        COUNT_W-1:0] fill_pass_q,
    input logic        [        COUNT_W-1:0] passes_q,
    input logic        [                1:0] weight_loaded_q,
    input logic                              fill_half_q,
    input logic                              comp_half_q,
    input logic                              psum_in_valid,
    input logic                              psum_in_ready,
    input hn_pe_psum_t                       psum_in,
    input logic                              psum_out_valid,
    input logic                              psum_out_ready,
    input hn_pe_psum_t                       psum_out,
    input logic                              psum_out_chain_end,
    input logic        [                2:0] mac_lanes,
    input logic        [                1:0] drain_count_q,
    input logic        [                1:0] accum_done_q,
    input logic                              drain_fire,
    input logic                              pair_valid_q,
    input logic                              out_fire,
    input logic                              drain_expect_parity,
    input logic                              drain_expect_end,
    input logic        [                1:0] drain_expect_lanes,
    input logic                              drain_bank,
    input logic        [   PSUM_INDEX_W-1:0] drain_offset,
    input logic        [PE_PSUM_ENTRIES-1:0] psum_write,
    input logic        [PE_PSUM_ENTRIES-1:0] psum_clear
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check takes only when ready
  a_act_take_ready :
  assert property (act_take |-> act_ready)
  else $error("hn_pe: activation taken while not ready");

  a_weight_take_ready :
  assert property (weight_take |-> weight_ready)
  else $error("hn_pe: weight taken while not ready");

  // Check the next-layer preload
  a_preload_take_ready :
  assert property (preload_take |-> preload_ready)
  else $error("hn_pe: preload weight taken while not ready");

  a_preload_take_window :
  assert property (preload_take |-> run && preload_open_q && fill_pass_q == passes_q
                   && weight_loaded_q <= 2'd1 && !preload_full_q)
  else $error("hn_pe: preload weight taken outside the preload window");

  a_preload_free_half :
  assert property (preload_take |-> fill_half_q != comp_half_q)
  else $error("hn_pe: preload weight written into the half being read");

  a_preload_one_take :
  assert property (!(preload_take && weight_take))
  else $error("hn_pe: weight and preload take in one cycle");

  a_preload_count :
  assert property (preload_word_q <= offered_weight_flits || !preload_open_q)
  else $error("hn_pe: more preload words than the next layer has");

  a_preload_flush :
  assert property (flush |=> preload_word_q == '0 && !preload_full_q && !preload_open_q)
  else $error("hn_pe: preload state survived a flush");

  a_preload_start_half :
  assert property (cfg_take && preload_word_q != '0 |=> comp_half_q == $past(fill_half_q))
  else $error("hn_pe: preloaded layer does not start in the half its preload wrote");

  a_preload_fresh_start :
  assert property (cfg_take && preload_word_q == '0 |=> !comp_half_q && !fill_half_q
                   && fill_pass_q == '0 && weight_loaded_q == '0)
  else $error("hn_pe: layer without preload does not start empty in half 0");

  a_preload_full_carry :
  assert property (cfg_take && preload_full_q |=> weight_loaded_q == 2'd1
                   && fill_pass_q == COUNT_W'(1) && fill_half_q != comp_half_q)
  else $error("hn_pe: full preload not carried as one loaded pass");

  c_preload_full :
  cover property (cfg_take && preload_full_q);

  c_preload_partial :
  cover property (cfg_take && preload_word_q != '0 && !preload_full_q);

  c_preload_half1 :
  cover property (cfg_take && preload_word_q != '0 && fill_half_q);

  c_preload_flushed :
  cover property (flush && preload_word_q != '0);

  a_cfg_take_idle :
  assert property (cfg_take |-> !layer_active)
  else $error("hn_pe: configuration taken during a layer");

  // Track a configuration or flush since reset, both of which clear the fill position
  logic fill_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_written_q <= 1'b0;
    end else if (flush || cfg_take) begin
      fill_written_q <= 1'b1;
    end
  end

  // Check no take and no layer before the fill position is first written
  a_fill_written :
  assert property (weight_take || preload_take || layer_active |-> fill_written_q)
  else $error("hn_pe: weight taken before the first configuration after reset");

  // Check the preload count stays clear until then, so the reset value of the fill half never
  // picks the half a layer starts in
  a_preload_clear_unwritten :
  assert property (!fill_written_q |-> (preload_word_q == '0))
  else $error("hn_pe: preload counted before the first configuration after reset");

  a_mac_lanes_range :
  assert property (mac_lanes <= 3'(LANES_PER_PE))
  else $error("hn_pe: more than four lanes reported");

  // A flush may drop a held item. The record is cleared by the asynchronous reset, because the gated
  // cluster clock can stop across a reset and a sampled reset would then never disable the check.
  logic out_wait_q;
  hn_pe_psum_t out_wait_psum_q;
  logic out_wait_chain_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wait_q <= 1'b0;
    end else begin
      out_wait_q <= psum_out_valid && !psum_out_ready && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (psum_out_valid) begin
      out_wait_psum_q <= psum_out;
      out_wait_chain_end_q <= psum_out_chain_end;
    end
  end

  // Check the column link handshake
  a_out_hold :
  assert property (out_wait_q |-> psum_out_valid && psum_out == out_wait_psum_q
                   && psum_out_chain_end == out_wait_chain_end_q)
  else $error("hn_pe: psum output changed while stalled");

  // Check the chained pair belongs to the same pixel position of the same layer
  a_chain_parity :
  assert property (psum_in_valid && psum_in_ready |-> psum_in.layer_parity == drain_expect_parity)
  else $error("hn_pe: chained pair of another layer");

  a_chain_end_marker :
  assert property (psum_in_valid && psum_in_ready |-> psum_in.end_marker == drain_expect_end)
  else $error("hn_pe: chained end marker out of step");

  a_chain_lanes :
  assert property (psum_in_valid && psum_in_ready |-> psum_in.lane_valid == drain_expect_lanes)
  else $error("hn_pe: chained lane mask differs");

  // Check the read stage feeds the add only with a pair and never reads over a waiting pair
  a_out_fire_pair :
  assert property (out_fire |-> pair_valid_q)
  else $error("hn_pe: psum add with no pair read");

  a_read_over_pair :
  assert property (drain_fire && pair_valid_q |-> out_fire)
  else $error("hn_pe: psum read over a waiting pair");

  // Check drain bookkeeping
  a_drain_count :
  assert property (drain_count_q <= 2'd2 && accum_done_q <= drain_count_q)
  else $error("hn_pe: drain queue count out of range");

  a_drain_bank_pairs :
  assert property (drain_count_q != '0 && drain_bank |-> drain_offset < PSUM_INDEX_W'(PSUM_BANK_ENTRIES))
  else $error("hn_pe: upper psum bank drained past its eight entries");

  a_write_not_draining :
  assert property ((psum_write & psum_clear) == '0)
  else $error("hn_pe: accumulate into a psum being drained");

  c_drain_backpressure :
  cover property (drain_fire && out_fire && psum_out_valid && psum_out_ready);

  c_chain_wait :
  cover property (!psum_in_valid && drain_count_q != 0 && accum_done_q != 0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
