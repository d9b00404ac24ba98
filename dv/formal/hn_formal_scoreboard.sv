// Formal harness of the hazard scoreboard

module hn_formal_scoreboard
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic [SLOT_W-1:0] producer_in,
    input logic [SLOT_W-1:0] consumer_in,
    input logic [3:0] producer_region_in,
    input logic [3:0] consumer_region_in,
    input logic producer_tail_in,
    input logic clear,
    input logic insert_offer,
    input logic handoff_offer,
    input logic [SLOTS-1:0] release_tails,
    input hn_region_t [SB_REGIONS-1:0] insert_regions,
    input logic [SB_REGIONS-1:0] insert_used,
    input hn_cmd_mem_range_t [XFERS-1:0] insert_ranges,
    input logic [SLOTS-1:0][SB_REGIONS-1:0] release_regions,
    input logic load_query_valid,
    input logic [SLOT_W-1:0] load_query_slot,
    input logic [$clog2(LOADS)-1:0] load_query_xfer,
    input logic compute_query_valid,
    input logic [SLOT_W-1:0] compute_query_slot
);

  localparam int RegionW = $clog2(SB_REGIONS);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Take the symbolic producer and consumer, each a slot and one of its regions, in reset
  logic [SLOT_W-1:0] producer_c;
  logic [SLOT_W-1:0] consumer_c;
  logic [RegionW-1:0] producer_region_c;
  logic [RegionW-1:0] consumer_region_c;
  logic producer_tail_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      producer_tail_c <= producer_tail_in;
      producer_c <= producer_in;
      consumer_c <= consumer_in;
      producer_region_c <= producer_region_in;
      consumer_region_c <= consumer_region_in;
    end
  end

  always_comb begin
    assume (32'(producer_region_c) < SB_REGIONS);
    assume (32'(consumer_region_c) < SB_REGIONS);
  end

  // Phase and direction of each region, from the region table of the specification
  function automatic logic [1:0] region_phase(logic [RegionW-1:0] region);
    if (region <= RegionW'(SB_LOAD_PARAM)) begin
      return 2'd0;
    end else if (region <= RegionW'(SB_COMPUTE_SPILL)) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  function automatic logic region_writes(logic [RegionW-1:0] region);
    return (region <= RegionW'(SB_LOAD_PARAM)) || (region == RegionW'(SB_COMPUTE_OUTPUT)) ||
        (region == RegionW'(SB_COMPUTE_SPILL));
  endfunction

  // Bank and row spans of two legal regions intersect
  function automatic logic regions_meet(hn_region_t a, hn_region_t b);
    logic [ 4:0] a_bank_end;
    logic [ 4:0] b_bank_end;
    logic [12:0] a_row_end;
    logic [12:0] b_row_end;
    a_bank_end = 5'(a.first_bank) + (5'd1 << a.bank_log2);
    b_bank_end = 5'(b.first_bank) + (5'd1 << b.bank_log2);
    a_row_end  = 13'(a.base_row) + 13'(a.row_count);
    b_row_end  = 13'(b.base_row) + 13'(b.row_count);
    return (5'(a.first_bank) < b_bank_end) && (5'(b.first_bank) < a_bank_end) &&
        (13'(a.base_row) < b_row_end) && (13'(b.base_row) < a_row_end);
  endfunction

  // Validation admits only aligned, nonempty regions inside the buffer
  function automatic logic region_valid(hn_region_t region);
    logic [3:0] span;
    span = 4'd1 << region.bank_log2;
    return (region.row_count != '0) && (region.reserved == '0) &&
        ((13'(region.base_row) + 13'(region.row_count)) <= 13'(GB_ROWS)) &&
        ((4'(region.first_bank) & (span - 4'd1)) == '0);
  endfunction

  // Slot ring: inserts behind the youngest, and the oldest slot hands off into the tail entry of
  // the same index once only its store is open and that entry holds no store. Tail entries are
  // older than every slot and release their store in any order.
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W:0] count_q;
  logic [SLOTS-1:0][SB_REGIONS-1:0] open_q;
  logic [SLOTS-1:0] tail_open_q;
  logic insert_valid;
  logic [SLOT_W-1:0] insert_slot;
  logic handoff;
  logic [SLOTS-1:0] queried_now;
  logic [SLOTS-1:0] queried_q;

  assign insert_valid = insert_offer && (32'(count_q) < SLOTS);
  assign insert_slot = head_q + SLOT_W'(count_q);
  assign handoff = handoff_offer && (count_q != '0) &&
      ((open_q[head_q] & ~(SB_REGIONS'(1) << SB_STORE)) == '0) && !tail_open_q[head_q] &&
      !queried_now[head_q] && !queried_q[head_q];

  // Slots named by a phase query, which stay in flight until the answer is back

  always_comb begin
    queried_now = '0;
    if (load_query_valid) begin
      queried_now[load_query_slot] = 1'b1;
    end
    if (compute_query_valid) begin
      queried_now[compute_query_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queried_q <= '0;
    end else begin
      queried_q <= queried_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (handoff) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (SLOT_W + 1)'(insert_valid) - (SLOT_W + 1)'(handoff);
    end
  end

  function automatic logic in_flight(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] head,
                                     logic [SLOT_W:0] count);
    return (SLOT_W + 1)'(slot - head) < count;
  endfunction

  // Regions are released only for descriptors in flight, and each used region is legal
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!in_flight(SLOT_W'(slot), head_q, count_q)) begin
        assume (release_regions[slot] == '0);
      end
    end
    if (insert_valid) begin
      for (int region = 0; region < SB_REGIONS; region++) begin
        if (insert_used[region]) begin
          assume (region_valid(insert_regions[region]));
        end
      end
    end
  end

  // Phases are queried only for descriptors in flight whose queried region is unreleased
  always_comb begin
    if (load_query_valid) begin
      assume (in_flight(load_query_slot, head_q, count_q));
      assume (open_q[load_query_slot][SB_LOAD_INPUT+32'(load_query_xfer)]);
    end
    if (compute_query_valid) begin
      assume (in_flight(compute_query_slot, head_q, count_q));
    end
    for (int tail = 0; tail < SLOTS; tail++) begin
      if (!tail_open_q[tail]) begin
        assume (!release_tails[tail]);
      end
    end
  end

  // Reference of unreleased regions, per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (clear) begin
          open_q[slot] <= '0;
        end else if (insert_valid && (insert_slot == SLOT_W'(slot))) begin
          open_q[slot] <= insert_used;
        end else if (handoff && (head_q == SLOT_W'(slot))) begin
          open_q[slot] <= '0;
        end else begin
          open_q[slot] <= open_q[slot] & ~release_regions[slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_open_q <= '0;
    end else begin
      for (int tail = 0; tail < SLOTS; tail++) begin
        if (clear) begin
          tail_open_q[tail] <= 1'b0;
        end else if (handoff && (head_q == SLOT_W'(tail))) begin
          tail_open_q[tail] <= open_q[tail][SB_STORE];
        end else if (release_tails[tail]) begin
          tail_open_q[tail] <= 1'b0;
        end
      end
    end
  end

  // Regions and memory ranges of the producer and the consumer
  hn_region_t producer_area_q;
  hn_region_t consumer_area_q;
  hn_cmd_mem_range_t producer_range_q;
  hn_cmd_mem_range_t consumer_range_q;
  hn_region_t slot_store_area_q;
  hn_cmd_mem_range_t slot_store_range_q;
  hn_region_t tail_area_q;
  hn_cmd_mem_range_t tail_range_q;

  // Store of the producer's slot, and the same store once it has moved into the tail entry
  always_ff @(posedge clk) begin
    if (insert_valid && (insert_slot == producer_c)) begin
      slot_store_area_q  <= insert_regions[SB_STORE];
      slot_store_range_q <= insert_ranges[XFER_STORE];
    end
    if (handoff && (head_q == producer_c)) begin
      tail_area_q  <= slot_store_area_q;
      tail_range_q <= slot_store_range_q;
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid && (insert_slot == producer_c)) begin
      producer_area_q  <= insert_regions[producer_region_c];
      producer_range_q <= insert_ranges[XFER_STORE];
    end
    if (insert_valid && (insert_slot == consumer_c)) begin
      consumer_area_q <= insert_regions[consumer_region_c];
      if (32'(consumer_region_c) < LOADS) begin
        consumer_range_q <= insert_ranges[consumer_region_c[1:0]];
      end
    end
  end

  // Design under proof
  logic load_ok;
  logic [SLOT_W-1:0] load_ok_slot;
  logic [$clog2(LOADS)-1:0] load_ok_xfer;
  logic compute_ok;
  logic [SLOT_W-1:0] compute_ok_slot;
  logic [GB_BANKS-1:0] bank_hold;
  logic busy;

  hn_cmd_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .head_slot          (head_q),
      .insert_valid       (insert_valid),
      .insert_slot        (insert_slot),
      .insert_regions     (insert_regions),
      .insert_used        (insert_used),
      .insert_ranges      (insert_ranges),
      .release_regions    (release_regions),
      .handoff            (handoff),
      .release_tails      (release_tails),
      .load_query_valid   (load_query_valid),
      .load_query_slot    (load_query_slot),
      .load_query_xfer    (load_query_xfer),
      .load_ok            (load_ok),
      .load_ok_slot       (load_ok_slot),
      .load_ok_xfer       (load_ok_xfer),
      .compute_query_valid(compute_query_valid),
      .compute_query_slot (compute_query_slot),
      .compute_ok         (compute_ok),
      .compute_ok_slot    (compute_ok_slot),
      .bank_hold          (bank_hold),
      .busy               (busy)
  );

  // Phase start granted to the consumer for the phase of its region
  logic grant;

  always_comb begin
    case (region_phase(
        consumer_region_c
    ))
      2'd0:
      grant = load_ok && (load_ok_slot == consumer_c)
          && (32'(load_ok_xfer) == 32'(consumer_region_c));
      2'd1: grant = compute_ok && (compute_ok_slot == consumer_c);
      default: grant = 1'b0;
    endcase
  end

  // The producer is an older descriptor, or an earlier phase of the same one
  logic producer_first;

  assign producer_first = in_flight(
      producer_c, head_q, count_q
  ) && in_flight(
      consumer_c, head_q, count_q
  ) && (((producer_c - head_q) < (consumer_c - head_q)) ||
        ((producer_c == consumer_c) && (region_phase(
      producer_region_c
  ) < region_phase(
      consumer_region_c
  ))));

  // A buffer access meets an unreleased access of the producer when one of them writes, and a
  // load meets an unfinished store of an older descriptor to overlapping memory
  logic buffer_hazard;
  logic memory_hazard;

  assign buffer_hazard = (region_writes(
      producer_region_c
  ) || region_writes(
      consumer_region_c
  )) && regions_meet(
      producer_area_q, consumer_area_q
  );
  assign memory_hazard = (32'(producer_region_c) == SB_STORE) && (32'(consumer_region_c) < LOADS)
      && (producer_c != consumer_c)
      && (producer_range_q.first < consumer_range_q.last)
      && (consumer_range_q.first < producer_range_q.last);

  always_ff @(posedge clk) begin
    if (rst_n && !producer_tail_c) begin
      assert (!(grant && producer_first && open_q[producer_c][producer_region_c] &&
                open_q[consumer_c][consumer_region_c] && (buffer_hazard || memory_hazard)));
    end
  end

  // A store in a tail entry is older than every slot: it reads its region and writes its range
  logic tail_buffer_hazard;
  logic tail_memory_hazard;

  assign tail_buffer_hazard = region_writes(
      consumer_region_c
  ) && regions_meet(
      tail_area_q, consumer_area_q
  );
  assign tail_memory_hazard = (32'(consumer_region_c) < LOADS) &&
      (tail_range_q.first < consumer_range_q.last) && (consumer_range_q.first < tail_range_q.last);

  always_ff @(posedge clk) begin
    if (rst_n && producer_tail_c) begin
      assert (!(grant && in_flight(consumer_c, head_q, count_q) && tail_open_q[producer_c] && open_q
                [consumer_c][consumer_region_c] && (tail_buffer_hazard || tail_memory_hazard)));
    end
  end

  // Strengthening invariants, so that the hazard assertion is inductive
  logic invariant_ok;

  always_comb begin
    invariant_ok = (u_scoreboard.pending_q == open_q) && (32'(count_q) <= SLOTS) &&
        (u_scoreboard.tail_pending_q == tail_open_q);
    if (open_q[producer_c][SB_STORE]) begin
      invariant_ok &= region_valid(slot_store_area_q);
      invariant_ok &= (u_scoreboard.region_q[producer_c][SB_STORE] == sb_region_of(
          slot_store_area_q
      ));
      invariant_ok &= (u_scoreboard.range_q[producer_c][XFER_STORE] == slot_store_range_q);
    end
    if (tail_open_q[producer_c]) begin
      invariant_ok &= region_valid(tail_area_q);
      invariant_ok &= (u_scoreboard.tail_region_q[producer_c] == sb_region_of(tail_area_q));
      invariant_ok &= (u_scoreboard.tail_range_q[producer_c] == tail_range_q);
    end
    if (open_q[producer_c][producer_region_c]) begin
      invariant_ok &= region_valid(producer_area_q);
      invariant_ok &= (u_scoreboard.region_q[producer_c][producer_region_c] == sb_region_of(
          producer_area_q
      ));
      invariant_ok &= (u_scoreboard.range_q[producer_c][XFER_STORE] == producer_range_q);
    end
    if (open_q[consumer_c][consumer_region_c]) begin
      invariant_ok &= region_valid(consumer_area_q);
      invariant_ok &= (u_scoreboard.region_q[consumer_c][consumer_region_c] == sb_region_of(
          consumer_area_q
      ));
      if (32'(consumer_region_c) < LOADS) begin
        invariant_ok &= (u_scoreboard.range_q[consumer_c][consumer_region_c[1:0]] ==
                         consumer_range_q);
      end
    end
    if (u_scoreboard.load_query_q &&
        open_q[u_scoreboard.load_slot_q][SB_LOAD_INPUT+32'(u_scoreboard.load_xfer_q)]) begin
      invariant_ok &= (u_scoreboard.load_region_q ==
                       u_scoreboard.region_q[u_scoreboard.load_slot_q][SB_LOAD_INPUT+32'(u_scoreboard.load_xfer_q)]);
      invariant_ok &= (u_scoreboard.load_range_q ==
                       u_scoreboard.range_q[u_scoreboard.load_slot_q][u_scoreboard.load_xfer_q]);
    end
    if (u_scoreboard.compute_query_q) begin
      for (int region = SB_COMPUTE_FIRST; region <= SB_COMPUTE_LAST; region++) begin
        if (open_q[u_scoreboard.compute_slot_q][region]) begin
          invariant_ok &= u_scoreboard.compute_used_q[region-SB_COMPUTE_FIRST];
          invariant_ok &= (u_scoreboard.compute_region_q[region-SB_COMPUTE_FIRST] ==
                           u_scoreboard.region_q[u_scoreboard.compute_slot_q][region]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (invariant_ok);
    end
  end

endmodule
