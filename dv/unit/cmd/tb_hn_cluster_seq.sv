// Cluster sequencer testbench

module tb_hn_cluster_seq;

  import hn_pkg::*;
  import hn_cluster_pkg::*;

  localparam longint CycleLimit = 400_000;
  localparam int Layers = 60;
  localparam int TagValues = 1 << TAG_ID_W;
  localparam int FmapChoices[3] = '{1, 2, 4};

  logic clk;
  logic rst_n;

  logic cfg_valid;
  logic cfg_ready;
  hn_cluster_cfg_t cfg;
  logic [CONSUMERS-1:0] consumer_take;
  logic [CONSUMERS-1:0] consumer_done;
  logic [CONSUMERS-1:0] consumer_offer;
  logic [CONSUMERS-1:0] consumer_slot;
  hn_layer_common_t [1:0] slot_common;
  hn_pe_ids_t [1:0][PES_PER_CLUSTER-1:0] slot_ids;
  logic [1:0][CONSUMERS-1:0] slot_pending;
  logic [LAYER_SEQ_W-1:0] publish_count;
  logic busy;

  hn_cluster_seq u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (1'b0),
      .cfg_valid     (cfg_valid),
      .cfg_ready     (cfg_ready),
      .cfg           (cfg),
      .consumer_take (consumer_take),
      .consumer_done (consumer_done),
      .consumer_offer(consumer_offer),
      .consumer_slot (consumer_slot),
      .slot_common   (slot_common),
      .slot_ids      (slot_ids),
      .slot_pending  (slot_pending),
      .publish_count (publish_count),
      .layer_hold    (1'b0),
      .busy          (busy)
  );

  // Clock, cycle count and time limit
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("tb_hn_cluster_seq: time limit reached");
      $display("tb_hn_cluster_seq: 0 passed, 1 failed");
      $finish;
    end
  end

  // Results
  int passed;
  int failed;

  function automatic void check(logic condition, string what);
    if (condition === 1'b1) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("tb_hn_cluster_seq: FAIL at cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Identifier of a formula at a logical row and column, to 16 bits
  function automatic logic [15:0] formula_value(hn_formula_t formula, int lrow, int lcol);
    logic [ 7:0] row_field;
    logic [ 7:0] col_field;
    logic [15:0] value;
    row_field = (8'(lrow) >> formula.row_shift) & formula.row_mask;
    col_field = (8'(lcol) >> formula.col_shift) & formula.col_mask;
    value = 16'(row_field) * 16'(formula.row_mult) + 16'(col_field) * 16'(formula.col_mult);
    return value + formula.offset;
  endfunction

  function automatic hn_formula_t random_formula();
    hn_formula_t formula;
    formula.offset = 16'($urandom);
    formula.row_mult = 8'($urandom_range(0, 5));
    formula.col_mult = 8'($urandom_range(0, 5));
    formula.row_mask = ($urandom_range(0, 3) == 0) ? 8'h00 : 8'($urandom);
    formula.col_mask = ($urandom_range(0, 3) == 0) ? 8'h00 : 8'($urandom);
    formula.row_shift = 8'($urandom_range(0, 3));
    formula.col_shift = 8'($urandom_range(0, 3));
    // Keep a quarter of the identifiers at zero, the one value that a shift of 8 or more accepts
    if ($urandom_range(0, 3) == 0) begin
      formula.row_mult = '0;
      formula.col_mult = '0;
      formula.offset   = '0;
    end
    return formula;
  endfunction

  // Shifts below, at and above the 8-bit tag width
  function automatic logic [7:0] random_shift();
    case ($urandom_range(
        0, 3
    ))
      0: return 8'($urandom_range(0, 7));
      1: return 8'd8;
      2: return 8'($urandom_range(9, 255));
      default: return 8'($urandom_range(0, 2));
    endcase
  endfunction

  // A PE takes a tag value when the tag, shifted right by the match shift, equals its identifier
  function automatic logic spec_match(int tag, logic [15:0] id, logic [7:0] shift);
    int shifted;
    shifted = (shift >= 8'd8) ? 0 : (tag >> shift);
    return shifted == int'(id[7:0]);
  endfunction

  // Compare one match key and mask with the rule for every tag value
  function automatic void check_key(hn_match_key_t key, logic [TAG_ID_W-1:0] mask, logic [15:0] id,
                                    logic [7:0] shift, string what);
    int mismatches;
    mismatches = 0;
    for (int tag = 0; tag < TagValues; tag++) begin
      logic taken;
      taken = key.ok && ((TAG_ID_W'(tag) & mask) == key.key);
      mismatches += int'(taken != spec_match(tag, id, shift));
    end
    check(mismatches == 0, $sformatf(
          "%s: identifier 0x%04x, shift %0d, key 0x%02x ok %0b, mask 0x%02x: %0d tag values differ",
          what,
          id,
          shift,
          key.key,
          key.ok,
          mask,
          mismatches
          ));
  endfunction

  // Check the identifiers and shared fields of a published layer
  function automatic void check_layer(hn_cluster_cfg_t layer_cfg, int slot, int fmaps, int index);
    hn_layer_common_t common;
    int shift_counts[4];
    common = slot_common[slot];
    check(int'(common.fmap_last) == fmaps - 1, $sformatf(
          "layer %0d: fmap_last %0d with %0d fmaps", index, common.fmap_last, fmaps));
    for (int pe = 0; pe < PES_PER_CLUSTER; pe++) begin
      int row;
      int col;
      int lrow;
      int lcol;
      hn_pe_ids_t ids;
      string where;
      row   = pe / PE_DIM;
      col   = pe % PE_DIM;
      lrow  = int'(layer_cfg.placement.lrow) + row;
      lcol  = int'(layer_cfg.placement.lcol) + col;
      ids   = slot_ids[slot][pe];
      where = $sformatf("layer %0d PE (%0d,%0d)", index, row, col);
      check(
          ids.enabled == (layer_cfg.mapping.pe_row_enable[row] && layer_cfg.mapping.pe_col_enable[col]),
          {where, ": enable"});
      check_key(ids.act_row, common.act_row_mask, formula_value(
                layer_cfg.mapping.act_row, lrow, lcol), layer_cfg.mapping.act_row_match_shift, {
                where, " act_row"});
      check_key(ids.act_col, common.act_col_mask, formula_value(
                layer_cfg.mapping.act_col, lrow, lcol), layer_cfg.mapping.act_col_match_shift, {
                where, " act_col"});
      check_key(ids.w_row, common.w_row_mask, formula_value(layer_cfg.mapping.w_row, lrow, lcol),
                layer_cfg.mapping.w_row_match_shift, {where, " w_row"});
      check_key(ids.w_col, common.w_col_mask, formula_value(layer_cfg.mapping.w_col, lrow, lcol),
                layer_cfg.mapping.w_col_match_shift, {where, " w_col"});
    end
  endfunction

  // Hand one layer to the sequencer, check what it publishes, then let every consumer finish it
  task automatic run_layer(int index, output int wide_shifts, output int fmaps);
    hn_cluster_cfg_t layer_cfg;
    logic [LAYER_SEQ_W-1:0] count_before;
    int slot;
    int waited;

    layer_cfg = '0;
    layer_cfg.layer_parity = 1'(index);
    layer_cfg.layer.kind = LAYER_CONV;
    layer_cfg.layer.filter_cols = 8'd1;
    layer_cfg.layer.stride = 8'd1;
    fmaps = FmapChoices[$urandom_range(0, 2)];
    layer_cfg.mapping.fmaps = 8'(fmaps);
    layer_cfg.mapping.channels_per_flit = 8'd4;
    layer_cfg.mapping.filters = 8'd4;
    layer_cfg.mapping.outputs_per_pass = 16'd1;
    layer_cfg.mapping.passes = 16'd1;
    layer_cfg.mapping.pe_row_enable = 8'($urandom_range(0, 15));
    layer_cfg.mapping.pe_col_enable = 8'($urandom_range(0, 15));
    layer_cfg.mapping.act_row = random_formula();
    layer_cfg.mapping.act_col = random_formula();
    layer_cfg.mapping.w_row = random_formula();
    layer_cfg.mapping.w_col = random_formula();
    layer_cfg.mapping.act_row_match_shift = random_shift();
    layer_cfg.mapping.act_col_match_shift = random_shift();
    layer_cfg.mapping.w_row_match_shift = random_shift();
    layer_cfg.mapping.w_col_match_shift = random_shift();
    layer_cfg.placement.lrow = 8'($urandom_range(0, 12));
    layer_cfg.placement.lcol = 8'($urandom_range(0, 12));
    wide_shifts = int'(layer_cfg.mapping.act_row_match_shift >= 8'd8) +
        int'(layer_cfg.mapping.act_col_match_shift >= 8'd8) +
        int'(layer_cfg.mapping.w_row_match_shift >= 8'd8) +
        int'(layer_cfg.mapping.w_col_match_shift >= 8'd8);

    count_before = publish_count;
    cfg <= layer_cfg;
    cfg_valid <= 1'b1;
    @(posedge clk);
    while (!cfg_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    cfg_valid <= 1'b0;
    waited = 0;
    while (publish_count == count_before && waited < 100) begin
      wait_cycles(1);
      waited++;
    end
    check(publish_count != count_before, $sformatf("layer %0d was not published", index));
    slot = int'(count_before[0]);
    check(slot_pending[slot] == '1, $sformatf("layer %0d pending for every consumer", index));
    check_layer(layer_cfg, slot, fmaps, index);

    // Take and finish the layer in every consumer
    check(consumer_offer == '1, $sformatf("layer %0d offered to every consumer", index));
    consumer_take <= '1;
    wait_cycles(1);
    consumer_take <= '0;
    check(consumer_slot == {CONSUMERS{1'(slot)}}, $sformatf(
          "layer %0d taken from slot %0d", index, slot));
    wait_cycles(2);
    consumer_done <= '1;
    wait_cycles(1);
    consumer_done <= '0;
    wait_cycles(1);
    check(slot_pending[slot] == '0, $sformatf("layer %0d finished by every consumer", index));
  endtask

  // Sequence
  initial begin
    int seed;
    int wide_total;
    int fmap_counts[5];

    passed = 0;
    failed = 0;
    wide_total = 0;
    fmap_counts = '{default: 0};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cfg_valid = 1'b0;
    cfg = '0;
    consumer_take = '0;
    consumer_done = '0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);

    $display("tb_hn_cluster_seq: %0d layers with match shifts up to 255 and 1, 2 or 4 fmaps",
             Layers);
    for (int index = 0; index < Layers; index++) begin
      int wide_shifts;
      int fmaps;
      run_layer(index, wide_shifts, fmaps);
      wide_total += wide_shifts;
      fmap_counts[fmaps]++;
      if (index % 20 == 19) begin
        $display("tb_hn_cluster_seq: %0d layers checked", index + 1);
      end
    end
    $display("tb_hn_cluster_seq: %0d match shifts of 8 or more, fmaps 1/2/4 in %0d/%0d/%0d layers",
             wide_total, fmap_counts[1], fmap_counts[2], fmap_counts[4]);
    check(wide_total > 0 && fmap_counts[4] > 0,
          "no layer with a shift of 8 or more, or with 4 fmaps");

    $display("tb_hn_cluster_seq: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
