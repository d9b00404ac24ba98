// Hazard scoreboard checker

module hn_cmd_scoreboard_checker
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  clear,
    input logic                                                  insert_valid,
    input logic              [       SLOT_W-1:0]                 insert_slot,
    input logic              [        SLOTS-1:0][SB_REGIONS-1:0] release_regions,
    input logic              [        SLOTS-1:0][SB_REGIONS-1:0] pending_q,
    input logic                                                  handoff,
    input logic              [        SLOTS-1:0]                 release_tails,
    input logic              [        SLOTS-1:0]                 tail_pending_q,
    input hn_cmd_sb_region_t [        SLOTS-1:0]                 tail_region_q,
    input hn_cmd_mem_range_t [        SLOTS-1:0]                 tail_range_q,
    input logic                                                  load_query_valid,
    input logic                                                  load_ok,
    input logic                                                  compute_query_valid,
    input logic                                                  compute_ok,
    input logic                                                  load_conflict,
    input logic                                                  compute_conflict,
    input logic                                                  load_query_q,
    input logic                                                  compute_query_q,
    input logic              [       SLOT_W-1:0]                 head_slot,
    input logic              [       SLOT_W-1:0]                 load_query_slot,
    input logic              [$clog2(LOADS)-1:0]                 load_query_xfer,
    input logic              [       SLOT_W-1:0]                 load_ok_slot,
    input logic              [$clog2(LOADS)-1:0]                 load_ok_xfer,
    input logic              [       SLOT_W-1:0]                 compute_query_slot,
    input logic              [       SLOT_W-1:0]                 compute_ok_slot,
    input hn_cmd_sb_region_t [        SLOTS-1:0][SB_REGIONS-1:0] region_q,
    input hn_cmd_mem_range_t [        SLOTS-1:0][     XFERS-1:0] range_q
);

  // Access of one unreleased region of a slot against every unreleased region of an earlier phase
  function automatic logic meets(hn_cmd_sb_region_t a, hn_cmd_sb_region_t b);
    return ((a.banks & b.banks) != '0) && (ROW_END_W'(a.row_first) < b.row_end) &&
        (ROW_END_W'(b.row_first) < a.row_end);
  endfunction

  function automatic logic region_writes(int region);
    return (region <= SB_LOAD_PARAM) || (region == SB_COMPUTE_OUTPUT) ||
        (region == SB_COMPUTE_SPILL);
  endfunction

  function automatic int region_phase(int region);
    return (region <= SB_LOAD_PARAM) ? 0 : ((region <= SB_COMPUTE_SPILL) ? 1 : 2);
  endfunction

  function automatic logic hazard(logic [SLOT_W-1:0] slot, int own);
    logic found;
    found = 1'b0;
    for (int other = 0; other < SLOTS; other++) begin
      logic older;
      older = SLOT_W'(SLOT_W'(other) - head_slot) < SLOT_W'(slot - head_slot);
      for (int region = 0; region < SB_REGIONS; region++) begin
        if (pending_q[other][region] && (region_writes(
                region
            ) || region_writes(
                own
            )) && (older || ((SLOT_W'(other) == slot) && (region_phase(
                region
            ) < region_phase(
                own
            )))) && meets(
                region_q[other][region], region_q[slot][own]
            )) begin
          found = 1'b1;
        end
      end
      if (older && (own < LOADS) && pending_q[other][SB_STORE] &&
          (range_q[slot][own].first < range_q[other][XFER_STORE].last) &&
          (range_q[other][XFER_STORE].first < range_q[slot][own].last)) begin
        found = 1'b1;
      end

      // Tail entries are older than every slot and hold a store, which reads its region
      if (tail_pending_q[other] && region_writes(
              own
          ) && meets(
              tail_region_q[other], region_q[slot][own]
          )) begin
        found = 1'b1;
      end
      if (tail_pending_q[other] && (own < LOADS) &&
          (range_q[slot][own].first < tail_range_q[other].last) &&
          (tail_range_q[other].first < range_q[slot][own].last)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Phase starts that the phase engine takes, with the hazards they would meet
  logic load_start;
  logic compute_start;
  logic load_hazard;
  logic compute_hazard;

  // An answer is two cycles behind its query, so a slot refilled since then is not judged
  logic [SLOTS-1:0] refilled_q;
  logic [SLOTS-1:0] refilled_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refilled_q  <= '0;
      refilled_qq <= '0;
    end else begin
      refilled_q  <= '0;
      refilled_qq <= refilled_q;
      if (insert_valid) begin
        refilled_q[insert_slot] <= 1'b1;
      end
    end
  end

  assign load_start = load_ok && load_query_valid && (load_query_slot == load_ok_slot) &&
      (load_query_xfer == load_ok_xfer) && !refilled_q[load_ok_slot] &&
      !refilled_qq[load_ok_slot];
  assign compute_start = compute_ok && compute_query_valid &&
      (compute_query_slot == compute_ok_slot) && !refilled_q[compute_ok_slot] &&
      !refilled_qq[compute_ok_slot];

  always_comb begin
    load_hazard = pending_q[load_ok_slot][SB_LOAD_INPUT+int'(load_ok_xfer)] &&
        hazard(load_ok_slot, SB_LOAD_INPUT + int'(load_ok_xfer));
    compute_hazard = 1'b0;
    for (int region = SB_COMPUTE_FIRST; region <= SB_COMPUTE_LAST; region++) begin
      if (pending_q[compute_ok_slot][region] && hazard(compute_ok_slot, region)) begin
        compute_hazard = 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A slot is reused only once every region of its last descriptor is released
  a_insert_into_idle_slot :
  assert property (insert_valid && !clear |-> pending_q[insert_slot] == '0)
  else $error("hn_cmd_scoreboard: insert over pending regions of slot %0d", insert_slot);

  // A clear empties the scoreboard
  a_clear_empties :
  assert property (clear |=> (pending_q == '0) && (tail_pending_q == '0))
  else $error("hn_cmd_scoreboard: regions left after clear");

  // A slot hands off only with its other regions released and into a free tail entry, and its
  // store moves with it
  a_handoff_drained :
  assert property (handoff && !clear |-> ((pending_q[head_slot] & ~(SB_REGIONS'(1) << SB_STORE)) ==
                                          '0) && !tail_pending_q[head_slot])
  else $error("hn_cmd_scoreboard: handoff of slot %0d with regions still held", head_slot);

  logic handoff_q;
  logic [SLOT_W-1:0] handoff_slot_q;
  logic handoff_store_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_q <= 1'b0;
    end else begin
      handoff_q <= handoff && !clear;
    end
  end

  always_ff @(posedge clk) begin
    handoff_slot_q  <= head_slot;
    handoff_store_q <= pending_q[head_slot][SB_STORE];
  end

  a_handoff_moves_store :
  assert property (handoff_q |-> (tail_pending_q[handoff_slot_q] == handoff_store_q) &&
                   (pending_q[handoff_slot_q] == '0))
  else $error("hn_cmd_scoreboard: store of slot %0d not moved at its handoff", handoff_slot_q);

  for (genvar tail = 0; tail < SLOTS; tail++) begin : gen_tail
    a_tail_release_only :
    assert property (tail_pending_q[tail] && !release_tails[tail] && !clear
                     |=> tail_pending_q[tail])
    else $error("hn_cmd_scoreboard: store of tail %0d left without release", tail);
  end

  // Pending regions leave only by their release
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    for (genvar region = 0; region < SB_REGIONS; region++) begin : gen_region
      a_release_only :
      assert property (pending_q[slot][region] && !release_regions[slot][region] && !clear &&
                       !(insert_valid && (insert_slot == SLOT_W'(slot))) &&
                       !(handoff && (head_slot == SLOT_W'(slot)))
                       |=> pending_q[slot][region])
      else $error("hn_cmd_scoreboard: region %0d of slot %0d left without release", region, slot);
    end
  end

  // No phase passes while it overlaps an older unfinished conflicting access
  a_load_ok_clean :
  assert property (load_ok |-> $past(load_query_q && !load_conflict && load_query_valid))
  else $error("hn_cmd_scoreboard: load passed over a conflict");

  a_compute_ok_clean :
  assert property (compute_ok |-> $past(
      compute_query_q && !compute_conflict && compute_query_valid
  ))
  else $error("hn_cmd_scoreboard: compute passed over a conflict");

  a_ok_needs_query :
  assert property (load_ok || compute_ok |-> $past(load_query_valid || compute_query_valid, 2))
  else $error("hn_cmd_scoreboard: result without a query");

  // No phase starts while an earlier phase still holds a region it conflicts with
  a_load_after_producer :
  assert property (load_start |-> !load_hazard)
  else
    $error("hn_cmd_scoreboard: load of slot %0d started over an unreleased region", load_ok_slot);

  a_compute_after_producer :
  assert property (compute_start |-> !compute_hazard)
  else
    $error(
        "hn_cmd_scoreboard: compute of slot %0d started over an unreleased region", compute_ok_slot
    );


  c_load_waits :
  cover property (load_query_q && load_conflict);

  c_compute_waits :
  cover property (compute_query_q && compute_conflict);

  c_load_waits_for_tail :
  cover property (load_query_q && load_conflict && (tail_pending_q != '0));

endmodule
