// PE multiply, accumulate and drain

module hn_pe_mac
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    // Issue
    input  logic                 operand_valid,
    input  hn_pe_operand_t       operand,
    input  logic                 drain_push,
    input  hn_pe_drain_t         drain_push_entry,
    output logic           [1:0] drain_count,
    output logic           [1:0] bank_busy,
    // Psum from the PE above
    input  logic                 psum_in_valid,
    output logic                 psum_in_ready,
    input  hn_pe_psum_t          psum_in,
    // Psum down the column
    output logic                 psum_out_valid,
    input  logic                 psum_out_ready,
    output hn_pe_psum_t          psum_out,
    output logic                 psum_out_chain_end
);

  localparam int LaneCount = LANES_PER_PE;
  localparam int PsumGroupW = PSUM_INDEX_W - 2;
  localparam int DrainDepth = 2;

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------

  // Each 8x8 multiplier is two 4x8 halves; INT4 keeps the halves apart
  logic [MULTS_PER_PE-1:0][PRODUCT_W-1:0] mult_full;
  logic [MULTS_PER_PE-1:0][PRODUCT_W-1:0] mult_low;
  logic [MULTS_PER_PE-1:0][PRODUCT_W-1:0] mult_high;
  logic [LaneCount-1:0][PRODUCT_W-1:0] mult_lanes;

  for (genvar mult = 0; mult < MULTS_PER_PE; mult++) begin : g_mult
    logic signed [PRODUCT_W-1:0] act_operand;
    logic signed [PRODUCT_W-1:0] low_operand;
    logic signed [PRODUCT_W-1:0] high_operand;
    logic signed [PRODUCT_W-1:0] low_product;
    logic signed [PRODUCT_W-1:0] high_product;

    // Sign-extend operands; the low nibble is unsigned in INT8 mode
    assign act_operand = {{(PRODUCT_W - ACT_W) {operand.act[mult][ACT_W-1]}}, operand.act[mult]};
    assign low_operand = {
      {(PRODUCT_W - 4) {operand.int4 & operand.weight[mult][3]}}, operand.weight[mult][3:0]
    };
    assign high_operand = {{(PRODUCT_W - 4) {operand.weight[mult][7]}}, operand.weight[mult][7:4]};
    assign low_product = act_operand * low_operand;
    assign high_product = act_operand * high_operand;
    assign mult_low[mult] = low_product;
    assign mult_high[mult] = high_product;
    assign mult_full[mult] = PRODUCT_W'(low_product + (high_product <<< 4));
  end

  always_comb begin
    mult_lanes = '0;
    if (operand.lanes4) begin
      mult_lanes = {mult_high[1], mult_low[1], mult_high[0], mult_low[0]};
    end else if (operand.upper) begin
      mult_lanes = {mult_full[1], mult_full[0], {2 * PRODUCT_W{1'b0}}};
    end else begin
      mult_lanes = {{2 * PRODUCT_W{1'b0}}, mult_full[1], mult_full[0]};
    end
  end

  logic mul_valid_q;
  logic [LaneCount-1:0][PRODUCT_W-1:0] mul_product_q;
  logic [LaneCount-1:0] mul_adders_q;
  logic [PsumGroupW-1:0] mul_group_q;
  logic mul_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
    end else if (flush) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= operand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid) begin
      mul_adders_q <= operand.adders;
      mul_group_q  <= operand.group;
      mul_last_q   <= operand.last;
    end
  end

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_product
    always_ff @(posedge clk) begin
      if (operand_valid && operand.adders[lane]) begin
        mul_product_q[lane] <= mult_lanes[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate
  // ---------------------------------------------------------------------------

  // Read, add and write back in one stage, so back-to-back products see the latest sum
  logic [PE_PSUM_ENTRIES-1:0][PE_PSUM_W-1:0] psum_q;
  logic [PE_PSUM_ENTRIES-1:0] live_q;
  logic [LaneCount-1:0][PE_PSUM_W-1:0] adder_sum;
  logic [PE_PSUM_ENTRIES-1:0] psum_write;
  logic [PE_PSUM_ENTRIES-1:0] psum_clear;

  for (genvar adder = 0; adder < LaneCount; adder++) begin : g_adder
    logic [PSUM_INDEX_W-1:0] entry;
    logic [PE_PSUM_W-1:0] current;

    assign entry = {mul_group_q, 2'(adder)};
    assign current = live_q[entry] ? psum_q[entry] : '0;
    assign adder_sum[adder] = current + PE_PSUM_W'($signed(mul_product_q[adder]));
  end

  for (genvar entry = 0; entry < PE_PSUM_ENTRIES; entry++) begin : g_psum
    assign psum_write[entry] = mul_valid_q & mul_adders_q[entry%4]
        & (mul_group_q == PsumGroupW'(entry / 4));

    always_ff @(posedge clk) begin
      if (psum_write[entry]) begin
        psum_q[entry] <= adder_sum[entry%4];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (flush) begin
      live_q <= '0;
    end else if ((psum_write | psum_clear) != '0) begin
      live_q <= (live_q | psum_write) & ~psum_clear;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------

  hn_pe_drain_t [DrainDepth-1:0] drain_q;
  hn_pe_drain_t drain_head;
  logic drain_head_q;
  logic drain_tail_q;
  logic [1:0] drain_count_q;
  logic [1:0] accum_done_q;
  logic [PAIR_W-1:0] drain_pair_q;
  logic [FMAP_W-1:0] drain_fmap_q;
  logic [PSUM_INDEX_W-1:0] drain_fmap_base_q;
  logic drain_ok;
  logic drain_fire;
  logic drain_pair_last;
  logic drain_fmap_last;
  logic drain_pop;
  logic out_free;
  logic [PSUM_INDEX_W-1:0] drain_offset;
  logic [PSUM_INDEX_W-1:0] drain_entry0;
  logic [PSUM_INDEX_W-1:0] drain_entry1;
  logic [1:0][PE_PSUM_W-1:0] drain_own;
  logic [1:0] bank_claim;
  logic [1:0] bank_release;
  logic [1:0] bank_busy_q;
  logic pair_valid_q;
  logic [1:0][PE_PSUM_W-1:0] pair_own_q;
  logic pair_parity_q;
  logic pair_end_q;
  logic [1:0] pair_lanes_q;
  logic pair_chain_start_q;
  logic pair_chain_end_q;
  logic pair_free;
  logic out_fire;
  logic out_valid_q;
  hn_pe_psum_t out_q;
  logic out_chain_end_q;

  assign drain_head = drain_q[drain_head_q];
  assign drain_ok = (drain_count_q != '0) & (accum_done_q != '0);
  assign out_free = ~out_valid_q | psum_out_ready;
  assign out_fire = pair_valid_q & out_free & (pair_chain_start_q | psum_in_valid);
  assign psum_in_ready = pair_valid_q & out_free & ~pair_chain_start_q;
  assign pair_free = ~pair_valid_q | out_fire;
  assign drain_fire = drain_ok & pair_free;
  assign drain_pair_last = (drain_pair_q == drain_head.pairs - 1'b1);
  assign drain_fmap_last = (drain_fmap_q == drain_head.fmap_last);
  assign drain_pop = drain_fire & drain_pair_last & drain_fmap_last;

  // Place the pair in its bank with an OR, since a double-buffered bank holds at most eight entries
  assign drain_offset = drain_fmap_base_q + PSUM_INDEX_W'({drain_pair_q, 1'b0});
  assign drain_entry0 = PSUM_INDEX_W'({drain_head.bank, 3'b000}) | drain_offset;
  assign drain_entry1 = drain_entry0 | PSUM_INDEX_W'(1);
  assign drain_own[0] = live_q[drain_entry0] ? psum_q[drain_entry0] : '0;
  assign drain_own[1] = live_q[drain_entry1] ? psum_q[drain_entry1] : '0;

  always_comb begin
    psum_clear = '0;
    if (drain_fire) begin
      psum_clear[drain_entry0] = 1'b1;
      psum_clear[drain_entry1] = 1'b1;
    end
  end

  // Queue pixels in issue order
  always_ff @(posedge clk) begin
    if (drain_push) begin
      drain_q[drain_tail_q] <= drain_push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_head_q <= 1'b0;
      drain_tail_q <= 1'b0;
      drain_count_q <= '0;
      accum_done_q <= '0;
      drain_pair_q <= '0;
      drain_fmap_q <= '0;
      drain_fmap_base_q <= '0;
    end else if (flush) begin
      drain_head_q <= 1'b0;
      drain_tail_q <= 1'b0;
      drain_count_q <= '0;
      accum_done_q <= '0;
      drain_pair_q <= '0;
      drain_fmap_q <= '0;
      drain_fmap_base_q <= '0;
    end else begin
      if (drain_push) begin
        drain_tail_q <= ~drain_tail_q;
      end
      if (drain_pop) begin
        drain_head_q <= ~drain_head_q;
      end
      if (drain_push != drain_pop) begin
        drain_count_q <= drain_push ? drain_count_q + 1'b1 : drain_count_q - 1'b1;
      end
      if ((mul_valid_q && mul_last_q) != drain_pop) begin
        accum_done_q <= drain_pop ? accum_done_q - 1'b1 : accum_done_q + 1'b1;
      end
      if (drain_fire) begin
        if (!drain_pair_last) begin
          drain_pair_q <= drain_pair_q + 1'b1;
        end else begin
          drain_pair_q <= '0;
          drain_fmap_q <= drain_fmap_last ? '0 : drain_fmap_q + 1'b1;
          drain_fmap_base_q <= drain_fmap_last ? '0 : drain_fmap_base_q + drain_head.fmap_psum_stride;
        end
      end
    end
  end

  // Claim psum banks at pixel start, release after the drain
  always_comb begin
    bank_claim   = '0;
    bank_release = '0;
    if (drain_push) begin
      bank_claim = drain_push_entry.single ? 2'b11 : (drain_push_entry.bank ? 2'b10 : 2'b01);
    end
    if (drain_pop) begin
      bank_release = drain_head.single ? 2'b11 : (drain_head.bank ? 2'b10 : 2'b01);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q <= '0;
    end else if (flush) begin
      bank_busy_q <= '0;
    end else if ((bank_claim | bank_release) != '0) begin
      bank_busy_q <= (bank_busy_q & ~bank_release) | bank_claim;
    end
  end

  // Read the pair one stage ahead of the add, so the psum select and the column add sit in separate
  // cycles. The entries are cleared as the pair is read, so the next pixel may reuse the bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else if (flush) begin
      pair_valid_q <= 1'b0;
    end else if (pair_free) begin
      pair_valid_q <= drain_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_fire) begin
      pair_own_q         <= drain_own;
      pair_parity_q      <= drain_head.parity;
      pair_end_q         <= drain_head.last & drain_pair_last & drain_fmap_last;
      pair_lanes_q       <= {~(drain_pair_last & drain_head.odd), 1'b1};
      pair_chain_start_q <= drain_head.chain_start;
      pair_chain_end_q   <= drain_head.chain_end;
    end
  end

  // Add the pair from above and register the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      out_q.layer_parity <= pair_parity_q;
      out_q.end_marker   <= pair_end_q;
      out_q.lane_valid   <= pair_lanes_q;
      for (int lane = 0; lane < 2; lane++) begin
        out_q.value[lane] <= pair_own_q[lane] + (pair_chain_start_q ? '0 : psum_in.value[lane]);
      end
      out_chain_end_q <= pair_chain_end_q;
    end
  end

  // The chained pair's tag is checked by the bound checker
  logic unused_tag;
  assign unused_tag = ^{psum_in.layer_parity, psum_in.end_marker, psum_in.lane_valid};

  assign drain_count = drain_count_q;
  assign bank_busy = bank_busy_q;
  assign psum_out_valid = out_valid_q;
  assign psum_out = out_q;
  assign psum_out_chain_end = out_chain_end_q;

endmodule
