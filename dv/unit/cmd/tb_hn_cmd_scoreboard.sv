// Hazard scoreboard testbench

module tb_hn_cmd_scoreboard;

  import hn_pkg::*;
  import hn_cmd_pkg::*;

  localparam int Cycles = 40000;
  localparam longint CycleLimit = 100000;
  localparam int LoadW = $clog2(LOADS);

  logic clk;
  logic rst_n;

  // Design inputs
  logic clear;
  logic [SLOT_W-1:0] head_slot;
  logic insert_valid;
  logic [SLOT_W-1:0] insert_slot;
  hn_region_t [SB_REGIONS-1:0] insert_regions;
  logic [SB_REGIONS-1:0] insert_used;
  hn_cmd_mem_range_t [XFERS-1:0] insert_ranges;
  logic [SLOTS-1:0][SB_REGIONS-1:0] release_regions;
  logic handoff;
  logic [SLOTS-1:0] release_tails;
  logic load_query_valid;
  logic [SLOT_W-1:0] load_query_slot;
  logic [LoadW-1:0] load_query_xfer;
  logic compute_query_valid;
  logic [SLOT_W-1:0] compute_query_slot;

  // Design outputs
  logic load_ok;
  logic [SLOT_W-1:0] load_ok_slot;
  logic [LoadW-1:0] load_ok_xfer;
  logic compute_ok;
  logic [SLOT_W-1:0] compute_ok_slot;
  logic [GB_BANKS-1:0] bank_hold;
  logic busy;

  hn_cmd_scoreboard u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .head_slot          (head_slot),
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

  // Reference model, written from the ordering rule
  typedef struct {
    int bank_first;
    int bank_count;
    int row_first;
    int row_count;
  } model_region_t;

  typedef struct {
    bit valid;
    int age;
    model_region_t regions[SB_REGIONS];
    bit pending[SB_REGIONS];
    longint range_first[XFERS];
    longint range_last[XFERS];
  } model_slot_t;

  // A tail entry keeps the store of a descriptor whose slot was freed. It is older than every slot.
  typedef struct {
    bit valid;
    model_region_t region;
    bit pending;
    longint range_first;
    longint range_last;
  } model_tail_t;

  model_slot_t model[SLOTS];
  model_slot_t model_before[SLOTS];
  model_tail_t tails[SLOTS];
  int model_head;
  int in_flight;

  function automatic bit regions_overlap(model_region_t a, model_region_t b);
    bit banks_meet;
    bit rows_meet;
    banks_meet = (a.bank_first < b.bank_first + b.bank_count) &&
        (b.bank_first < a.bank_first + a.bank_count);
    rows_meet = (a.row_first < b.row_first + b.row_count) &&
        (b.row_first < a.row_first + a.row_count);
    return banks_meet && rows_meet;
  endfunction

  function automatic int phase_of(int region);
    if (region <= SB_LOAD_PARAM) return 0;
    if (region <= SB_COMPUTE_SPILL) return 1;
    return 2;
  endfunction

  // The compute phase writes its output and both writes and reads its spill region
  function automatic bit writes(int region);
    return (region <= SB_LOAD_PARAM) || (region == SB_COMPUTE_OUTPUT) ||
        (region == SB_COMPUTE_SPILL);
  endfunction

  // Is entry (slot, region) an older phase than phase `phase` of `own`?
  function automatic bit older_phase(int slot, int region, int own, int phase);
    int slot_age;
    int own_age;
    slot_age = (slot - model_head + SLOTS) % SLOTS;
    own_age  = (own - model_head + SLOTS) % SLOTS;
    if (slot_age < own_age) return 1;
    return (slot == own) && (phase_of(region) < phase);
  endfunction

  // A phase may start when none of its accesses meets an older unfinished conflicting access
  function automatic bit phase_clear(int own, int own_regions[$], bit own_used[$], int phase,
                                     bit check_memory, int load_xfer);
    for (int index = 0; index < own_regions.size(); index++) begin
      if (!own_used[index]) continue;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int region = 0; region < SB_REGIONS; region++) begin
          if (!model[slot].pending[region]) continue;
          if (!older_phase(slot, region, own, phase)) continue;
          if (!(writes(own_regions[index]) || writes(region))) continue;
          if (regions_overlap(
                  model_before[own].regions[own_regions[index]], model[slot].regions[region]
              )) begin
            return 0;
          end
        end
      end
    end
    for (int index = 0; index < own_regions.size(); index++) begin
      if (!own_used[index] || !writes(own_regions[index])) continue;
      for (int tail = 0; tail < SLOTS; tail++) begin
        if (tails[tail].pending && regions_overlap(
                model_before[own].regions[own_regions[index]], tails[tail].region
            )) begin
          return 0;
        end
      end
    end
    if (check_memory) begin
      for (int tail = 0; tail < SLOTS; tail++) begin
        if (tails[tail].pending &&
            (model_before[own].range_first[load_xfer] < tails[tail].range_last) &&
            (tails[tail].range_first < model_before[own].range_last[load_xfer])) begin
          return 0;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        int slot_age;
        int own_age;
        slot_age = (slot - model_head + SLOTS) % SLOTS;
        own_age  = (own - model_head + SLOTS) % SLOTS;
        if ((slot_age < own_age) && model[slot].pending[SB_STORE] &&
            (model_before[own].range_first[load_xfer] < model[slot].range_last[XFER_STORE]) &&
            (model[slot].range_first[XFER_STORE] < model_before[own].range_last[load_xfer])) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  function automatic bit expect_load(int slot, int xfer);
    int regions[$];
    bit used[$];
    regions = '{xfer};
    used = '{1'b1};
    return phase_clear(slot, regions, used, 0, 1, xfer);
  endfunction

  function automatic bit expect_compute(int slot);
    int regions[$];
    bit used[$];
    regions = '{
        SB_COMPUTE_INPUT,
        SB_COMPUTE_RESIDUAL,
        SB_COMPUTE_PARAM,
        SB_COMPUTE_OUTPUT,
        SB_COMPUTE_SPILL
    };
    used = '{
        model_before[slot].pending[SB_COMPUTE_INPUT],
        model_before[slot].pending[SB_COMPUTE_RESIDUAL],
        model_before[slot].pending[SB_COMPUTE_PARAM],
        model_before[slot].pending[SB_COMPUTE_OUTPUT],
        model_before[slot].pending[SB_COMPUTE_SPILL]
    };
    return phase_clear(slot, regions, used, 1, 0, 0);
  endfunction

  function automatic logic [GB_BANKS-1:0] model_banks(model_slot_t state[SLOTS],
                                                      model_tail_t tail_state[SLOTS]);
    logic [GB_BANKS-1:0] banks;
    banks = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tail_state[slot].pending) begin
        for (int bank = 0; bank < tail_state[slot].region.bank_count; bank++) begin
          banks[tail_state[slot].region.bank_first+bank] = 1'b1;
        end
      end
      for (int region = 0; region < SB_REGIONS; region++) begin
        if (state[slot].pending[region]) begin
          for (int bank = 0; bank < state[slot].regions[region].bank_count; bank++) begin
            banks[state[slot].regions[region].bank_first+bank] = 1'b1;
          end
        end
      end
    end
    return banks;
  endfunction

  // Random region in a small buffer corner, so overlaps are common
  function automatic hn_region_t random_region();
    hn_region_t region;
    region = '0;
    region.bank_log2 = 2'($urandom_range(0, 3));
    region.first_bank = 3'($urandom_range(0, 7)) & ~3'((1 << region.bank_log2) - 1);
    region.base_row = GB_ROW_W'($urandom_range(0, 40));
    region.row_count = 12'($urandom_range(1, 12));
    return region;
  endfunction

  function automatic model_region_t model_region_of(hn_region_t region);
    model_region_t result;
    result.bank_count = 1 << region.bank_log2;
    result.bank_first = int'(region.first_bank);
    result.row_first  = int'(region.base_row);
    result.row_count  = int'(region.row_count);
    return result;
  endfunction

  // Clock and watchdog
  longint cycle_count;
  int passed;
  int failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > CycleLimit) begin
      $display("tb_hn_cmd_scoreboard: watchdog expired at cycle %0d", cycle_count);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("tb_hn_cmd_scoreboard: cycle %0d: FAIL %s", cycle_count, what);
      end
    end
  endtask

  // Queries of the last two cycles, for the two-stage result
  typedef struct {
    bit load_valid;
    int load_slot;
    int load_xfer;
    bit compute_valid;
    int compute_slot;
    bit clear;
  } query_t;

  query_t query_now;
  query_t query_last;
  bit expected_load;
  bit expected_compute;
  bit expected_valid;
  logic [GB_BANKS-1:0] expected_banks;
  int inserted_age[SLOTS];
  int load_hits;
  int compute_hits;
  int handoffs;
  int tail_waits;
  int conflicts_seen;

  // Pick the next inputs
  task automatic drive_inputs();
    int tail;
    clear = 1'b0;
    insert_valid = 1'b0;
    release_regions = '0;
    handoff = 1'b0;
    release_tails = '0;

    // Rare scoreboard clear
    if ($urandom_range(0, 2999) == 0) begin
      clear = 1'b1;
    end

    // Insert a descriptor behind the youngest
    tail = (model_head + in_flight) % SLOTS;
    if (!clear && (in_flight < SLOTS) && ($urandom_range(0, 5) == 0)) begin
      insert_valid = 1'b1;
      insert_slot  = SLOT_W'(tail);
      for (int region = 0; region < SB_REGIONS; region++) begin
        insert_regions[region] = random_region();
        insert_used[region] = ($urandom_range(0, 3) != 0);
      end
      for (int xfer = 0; xfer < XFERS; xfer++) begin
        insert_ranges[xfer].first = MEM_RANGE_W'($urandom_range(0, 400));
        insert_ranges[xfer].last  = insert_ranges[xfer].first + MEM_RANGE_W'($urandom_range(1, 80));
      end
    end

    // Release random pending regions, in any order
    if (!clear && ($urandom_range(0, 2) == 0)) begin
      int slot;
      int region;
      slot   = $urandom_range(0, SLOTS - 1);
      region = $urandom_range(0, SB_REGIONS - 1);
      if (model[slot].valid && model[slot].pending[region] && (region != SB_STORE) &&
          !(insert_valid && (int'(insert_slot) == slot))) begin
        release_regions[slot][region] = 1'b1;
      end
    end

    // Release the store of a random tail entry
    if (!clear && ($urandom_range(0, 3) == 0)) begin
      int tail;
      tail = $urandom_range(0, SLOTS - 1);
      if (tails[tail].pending) begin
        release_tails[tail] = 1'b1;
      end
    end

    // Query random slots, holding each query for a few cycles
    if ($urandom_range(0, 2) == 0) begin
      int slot;
      slot = $urandom_range(0, SLOTS - 1);
      load_query_valid = model[slot].valid && (inserted_age[slot] > 0) &&
          ($urandom_range(0, 4) != 0);
      load_query_slot = SLOT_W'(slot);
      load_query_xfer = LoadW'($urandom_range(0, LOADS - 1));
    end
    if ($urandom_range(0, 2) == 0) begin
      int slot;
      slot = $urandom_range(0, SLOTS - 1);
      compute_query_valid = model[slot].valid && (inserted_age[slot] > 0) &&
          ($urandom_range(0, 4) != 0);
      compute_query_slot = SLOT_W'(slot);
    end
    head_slot = SLOT_W'(model_head);

    // Hand the oldest slot off once only its store is left, into a free tail entry, and never
    // while a query of it is in flight, which the phase engine does not do either
    if (!clear && (in_flight > 0) && !tails[model_head].valid && ($urandom_range(
            0, 1
        ) == 0) && !(insert_valid && (int'(insert_slot) == model_head))) begin
      bit drained;
      drained = 1;
      for (int region = 0; region < SB_REGIONS; region++) begin
        if (region != SB_STORE) drained &= !model[model_head].pending[region];
      end
      drained &= !(load_query_valid && (int'(load_query_slot) == model_head));
      drained &= !(compute_query_valid && (int'(compute_query_slot) == model_head));
      drained &= !(query_now.load_valid && (query_now.load_slot == model_head));
      drained &= !(query_now.compute_valid && (query_now.compute_slot == model_head));
      handoff = drained;
    end
  endtask

  // Mirror the register updates of the clock edge in the model
  task automatic update_model();
    model_before = model;
    if (clear) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int region = 0; region < SB_REGIONS; region++) begin
          model[slot].pending[region] = 0;
        end
        tails[slot].pending = 0;
        tails[slot].valid   = 0;
      end
    end else begin
      for (int tail = 0; tail < SLOTS; tail++) begin
        if (release_tails[tail]) tails[tail].pending = 0;
      end
    end
    if (!clear && handoff) begin
      tails[model_head].valid = 1;
      tails[model_head].region = model[model_head].regions[SB_STORE];
      tails[model_head].pending = model[model_head].pending[SB_STORE];
      tails[model_head].range_first = model[model_head].range_first[XFER_STORE];
      tails[model_head].range_last = model[model_head].range_last[XFER_STORE];
      for (int region = 0; region < SB_REGIONS; region++) begin
        model[model_head].pending[region] = 0;
      end
      handoffs++;
    end
    if (clear) begin
    end else if (insert_valid) begin
      int slot;
      slot = int'(insert_slot);
      model[slot].valid = 1;
      inserted_age[slot] = 0;
      for (int region = 0; region < SB_REGIONS; region++) begin
        model[slot].regions[region] = model_region_of(insert_regions[region]);
        model[slot].pending[region] = insert_used[region];
      end
      for (int xfer = 0; xfer < XFERS; xfer++) begin
        model[slot].range_first[xfer] = longint'(insert_ranges[xfer].first);
        model[slot].range_last[xfer]  = longint'(insert_ranges[xfer].last);
      end
      in_flight++;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int region = 0; region < SB_REGIONS; region++) begin
        if (release_regions[slot][region] && !clear) begin
          model[slot].pending[region] = 0;
        end
      end
      if (model[slot].valid) begin
        inserted_age[slot]++;
      end
    end
  endtask

  // Free the slot that handed off, and retire tail entries whose store is released; a clear
  // empties every slot
  task automatic retire_model();
    if (clear) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        model[slot].valid = 0;
      end
      model_head = (model_head + in_flight) % SLOTS;
      in_flight  = 0;
      return;
    end
    for (int tail = 0; tail < SLOTS; tail++) begin
      if (tails[tail].valid && !tails[tail].pending && ($urandom_range(0, 3) == 0)) begin
        tails[tail].valid = 0;
      end
    end
    if (handoff) begin
      model[model_head].valid = 0;
      model_head = (model_head + 1) % SLOTS;
      in_flight--;
    end
  endtask

  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    cycle_count = 0;
    model_head = 0;
    in_flight = 0;
    load_hits = 0;
    compute_hits = 0;
    handoffs = 0;
    tail_waits = 0;
    conflicts_seen = 0;
    expected_valid = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      model[slot].valid   = 0;
      tails[slot].valid   = 0;
      tails[slot].pending = 0;
      inserted_age[slot]  = 0;
      for (int region = 0; region < SB_REGIONS; region++) begin
        model[slot].pending[region] = 0;
      end
    end
    model_before = model;
    clear = 1'b0;
    insert_valid = 1'b0;
    release_regions = '0;
    load_query_valid = 1'b0;
    compute_query_valid = 1'b0;
    handoff = 1'b0;
    release_tails = '0;
    load_query_slot = '0;
    load_query_xfer = '0;
    compute_query_slot = '0;
    head_slot = '0;
    insert_slot = '0;
    insert_regions = '0;
    insert_used = '0;
    insert_ranges = '0;
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 1;
    end
    $display("tb_hn_cmd_scoreboard: seed %0d, %0d cycles", seed, Cycles);

    // Reset
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 10000) == 0) begin
        $display("tb_hn_cmd_scoreboard: cycle %0d, %0d checks passed", cycle, passed);
      end

      // Inputs for this cycle
      drive_inputs();
      query_last = query_now;
      query_now.load_valid = load_query_valid;
      query_now.load_slot = int'(load_query_slot);
      query_now.load_xfer = int'(load_query_xfer);
      query_now.compute_valid = compute_query_valid;
      query_now.compute_slot = int'(compute_query_slot);
      query_now.clear = clear;

      // Results due after this edge: the query of the last cycle against the state of this one
      expected_banks = model_banks(model, tails);
      expected_load = query_last.load_valid && !query_last.clear && query_now.load_valid &&
          !query_now.clear && expect_load(query_last.load_slot, query_last.load_xfer);
      expected_compute = query_last.compute_valid && !query_last.clear &&
          query_now.compute_valid && !query_now.clear && expect_compute(query_last.compute_slot);
      expected_valid = (cycle > 1);

      @(posedge clk);
      #1;
      if (expected_valid) begin
        check(load_ok == expected_load, $sformatf(
              "load ok %0b, expected %0b", load_ok, expected_load));
        check(compute_ok == expected_compute, $sformatf(
              "compute ok %0b, expected %0b", compute_ok, expected_compute));
        if (load_ok) begin
          check(
              (int'(load_ok_slot) == query_last.load_slot) &&
                (int'(load_ok_xfer) == query_last.load_xfer),
              "load ok tag");
        end
        if (compute_ok) begin
          check(int'(compute_ok_slot) == query_last.compute_slot, "compute ok tag");
        end
        check(bank_hold == expected_banks, $sformatf(
              "bank hold %b, expected %b", bank_hold, expected_banks));
        load_hits += int'(load_ok);
        compute_hits += int'(compute_ok);
        conflicts_seen += int'(query_last.load_valid && query_now.load_valid && !load_ok);
        tail_waits += int'(query_last.load_valid && query_now.load_valid && !load_ok &&
                           (u_dut.tail_pending_q != '0));
      end

      // Advance the model past this edge
      update_model();
      retire_model();
      @(negedge clk);
    end

    $display(
        "tb_hn_cmd_scoreboard: load passes %0d, compute passes %0d, load waits %0d (%0d with a tail store), handoffs %0d",
        load_hits, compute_hits, conflicts_seen, tail_waits, handoffs);
    check(
        (load_hits > 100) && (compute_hits > 100) && (conflicts_seen > 100) &&
              (tail_waits > 100) && (handoffs > 100),
        "both outcomes of every query seen");
    $display("tb_hn_cmd_scoreboard: %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
