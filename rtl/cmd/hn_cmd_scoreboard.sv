// Buffer hazard scoreboard

module hn_cmd_scoreboard
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Oldest slot, for the age order. Every tail entry is older than every slot.
    input logic [SLOT_W-1:0] head_slot,

    // Insert a validated descriptor
    input logic                               insert_valid,
    input logic              [    SLOT_W-1:0] insert_slot,
    input hn_region_t        [SB_REGIONS-1:0] insert_regions,
    input logic              [SB_REGIONS-1:0] insert_used,
    input hn_cmd_mem_range_t [     XFERS-1:0] insert_ranges,

    // Release regions by their last access
    input logic [SLOTS-1:0][SB_REGIONS-1:0] release_regions,

    // Move the oldest slot's store into its tail entry, and release a tail's store
    input logic             handoff,
    input logic [SLOTS-1:0] release_tails,

    // Load query: one transfer of one slot
    input  logic                     load_query_valid,
    input  logic [       SLOT_W-1:0] load_query_slot,
    input  logic [$clog2(LOADS)-1:0] load_query_xfer,
    output logic                     load_ok,
    output logic [       SLOT_W-1:0] load_ok_slot,
    output logic [$clog2(LOADS)-1:0] load_ok_xfer,

    // Compute query
    input  logic              compute_query_valid,
    input  logic [SLOT_W-1:0] compute_query_slot,
    output logic              compute_ok,
    output logic [SLOT_W-1:0] compute_ok_slot,

    // Power and status
    output logic [GB_BANKS-1:0] bank_hold,
    output logic                busy
);

  localparam int LoadW = $clog2(LOADS);

  hn_cmd_sb_region_t [SLOTS-1:0][SB_REGIONS-1:0] region_q;
  logic [SLOTS-1:0][SB_REGIONS-1:0] pending_q;
  hn_cmd_mem_range_t [SLOTS-1:0][XFERS-1:0] range_q;
  hn_cmd_sb_region_t [SLOTS-1:0] tail_region_q;
  hn_cmd_mem_range_t [SLOTS-1:0] tail_range_q;
  logic [SLOTS-1:0] tail_pending_q;

  // Store entries and clear them on their release
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    logic slot_insert;
    logic slot_handoff;

    assign slot_insert  = insert_valid && (insert_slot == SLOT_W'(slot));
    assign slot_handoff = handoff && (head_slot == SLOT_W'(slot));

    always_ff @(posedge clk) begin
      if (slot_insert) begin
        for (int region = 0; region < SB_REGIONS; region++) begin
          region_q[slot][region] <= sb_region_of(insert_regions[region]);
        end
        range_q[slot] <= insert_ranges;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[slot] <= '0;
      end else if (clear) begin
        pending_q[slot] <= '0;
      end else if (slot_insert) begin
        pending_q[slot] <= insert_used;
      end else if (slot_handoff) begin
        pending_q[slot] <= '0;
      end else if (release_regions[slot] != '0) begin
        pending_q[slot] <= pending_q[slot] & ~release_regions[slot];
      end
    end

    // Tail entry of the same index, filled when the slot hands off
    always_ff @(posedge clk) begin
      if (slot_handoff) begin
        tail_region_q[slot] <= region_q[slot][SB_STORE];
        tail_range_q[slot]  <= range_q[slot][XFER_STORE];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_pending_q[slot] <= 1'b0;
      end else if (clear) begin
        tail_pending_q[slot] <= 1'b0;
      end else if (slot_handoff) begin
        tail_pending_q[slot] <= pending_q[slot][SB_STORE];
      end else if (release_tails[slot]) begin
        tail_pending_q[slot] <= 1'b0;
      end
    end
  end

  // Age of a slot behind the oldest one
  function automatic logic [SLOT_W-1:0] age_of(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] head);
    return slot - head;
  endfunction

  // Stage 1: register the queries with the querying slot's own regions
  logic load_query_q;
  logic [SLOT_W-1:0] load_slot_q;
  logic [LoadW-1:0] load_xfer_q;
  hn_cmd_sb_region_t load_region_q;
  hn_cmd_mem_range_t load_range_q;

  logic compute_query_q;
  logic [SLOT_W-1:0] compute_slot_q;
  hn_cmd_sb_region_t [SB_COMPUTE_REGIONS-1:0] compute_region_q;
  logic [SB_COMPUTE_REGIONS-1:0] compute_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_query_q <= 1'b0;
      compute_query_q <= 1'b0;
    end else begin
      load_query_q <= load_query_valid & ~clear;
      compute_query_q <= compute_query_valid & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (load_query_valid) begin
      load_slot_q   <= load_query_slot;
      load_xfer_q   <= load_query_xfer;
      load_region_q <= region_q[load_query_slot][SB_LOAD_INPUT+int'(load_query_xfer)];
      load_range_q  <= range_q[load_query_slot][load_query_xfer];
    end
  end

  always_ff @(posedge clk) begin
    if (compute_query_valid) begin
      compute_slot_q <= compute_query_slot;
      for (int region = SB_COMPUTE_FIRST; region <= SB_COMPUTE_LAST; region++) begin
        compute_region_q[region-SB_COMPUTE_FIRST] <= region_q[compute_query_slot][region];
        compute_used_q[region-SB_COMPUTE_FIRST]   <= pending_q[compute_query_slot][region];
      end
    end
  end

  // Stage 2: compare against every unfinished region of an older phase
  logic load_conflict;
  logic compute_conflict;

  always_comb begin
    load_conflict = 1'b0;
    compute_conflict = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic load_older;
      logic compute_older;
      load_older = age_of(SLOT_W'(slot), head_slot) < age_of(load_slot_q, head_slot);
      compute_older = age_of(SLOT_W'(slot), head_slot) < age_of(compute_slot_q, head_slot);
      for (int region = 0; region < SB_REGIONS; region++) begin
        logic entry_writes;
        logic load_earlier;
        logic compute_earlier;
        entry_writes = sb_region_writes(region);
        load_earlier = load_older;
        compute_earlier = compute_older ||
            ((SLOT_W'(slot) == compute_slot_q) && (sb_region_phase(region) < PHASE_COMPUTE));

        // A load writes, so any older access conflicts
        if (pending_q[slot][region] && load_earlier && sb_overlap(
                load_region_q, region_q[slot][region]
            )) begin
          load_conflict = 1'b1;
        end

        // Compute reads input, residual and parameters, writes the output, and both writes
        // and reads the spill region
        if (pending_q[slot][region] && compute_earlier) begin
          for (int own = SB_COMPUTE_FIRST; own <= SB_COMPUTE_LAST; own++) begin
            if (compute_used_q[own-SB_COMPUTE_FIRST] && (entry_writes || sb_region_writes(
                    own
                )) && sb_overlap(
                    compute_region_q[own-SB_COMPUTE_FIRST], region_q[slot][region]
                )) begin
              compute_conflict = 1'b1;
            end
          end
        end

      end

      // A load waits for an older unfinished store to the same memory
      if (pending_q[slot][SB_STORE] && load_older &&
          (load_range_q.first < range_q[slot][XFER_STORE].last) &&
          (range_q[slot][XFER_STORE].first < load_range_q.last)) begin
        load_conflict = 1'b1;
      end

      // A tail's store is older than every slot. It reads its region and writes its memory range,
      // so a load meets both and a compute meets the region with its writes.
      if (tail_pending_q[slot]) begin
        if (sb_overlap(
                load_region_q, tail_region_q[slot]
            ) || ((load_range_q.first < tail_range_q[slot].last) &&
                  (tail_range_q[slot].first < load_range_q.last))) begin
          load_conflict = 1'b1;
        end
        for (int own = SB_COMPUTE_FIRST; own <= SB_COMPUTE_LAST; own++) begin
          if (compute_used_q[own-SB_COMPUTE_FIRST] && sb_region_writes(
                  own
              ) && sb_overlap(
                  compute_region_q[own-SB_COMPUTE_FIRST], tail_region_q[slot]
              )) begin
            compute_conflict = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ok <= 1'b0;
      compute_ok <= 1'b0;
    end else begin
      load_ok <= load_query_q & ~load_conflict & ~clear & load_query_valid;
      compute_ok <= compute_query_q & ~compute_conflict & ~clear & compute_query_valid;
    end
  end

  always_ff @(posedge clk) begin
    load_ok_slot <= load_slot_q;
    load_ok_xfer <= load_xfer_q;
    compute_ok_slot <= compute_slot_q;
  end

  // Hold every bank an unfinished region uses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_hold <= '0;
      busy <= 1'b0;
    end else begin
      logic [GB_BANKS-1:0] banks;
      banks = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int region = 0; region < SB_REGIONS; region++) begin
          if (pending_q[slot][region]) begin
            banks |= region_q[slot][region].banks;
          end
        end
        if (tail_pending_q[slot]) begin
          banks |= tail_region_q[slot].banks;
        end
      end
      bank_hold <= banks;
      busy <= (pending_q != '0) || (tail_pending_q != '0);
    end
  end

endmodule
