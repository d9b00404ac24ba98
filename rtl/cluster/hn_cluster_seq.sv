// Cluster local sequencer

module hn_cluster_seq
  import hn_pkg::*;
  import hn_cluster_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    flush,
    // Configuration from the command processor
    input  logic                                                    cfg_valid,
    output logic                                                    cfg_ready,
    input  hn_cluster_cfg_t                                         cfg,
    // Layer handover to the PEs and the output stage
    input  logic             [  CONSUMERS-1:0]                      consumer_take,
    input  logic             [  CONSUMERS-1:0]                      consumer_done,
    output logic             [  CONSUMERS-1:0]                      consumer_offer,
    output logic             [  CONSUMERS-1:0]                      consumer_slot,
    // Layer slots
    output hn_layer_common_t [            1:0]                      slot_common,
    output hn_pe_ids_t       [            1:0][PES_PER_CLUSTER-1:0] slot_ids,
    output logic             [            1:0][      CONSUMERS-1:0] slot_pending,
    output logic             [LAYER_SEQ_W-1:0]                      publish_count,
    input  logic                                                    layer_hold,
    output logic                                                    busy
);

  localparam int FormulaCount = 9;
  localparam int StepW = $clog2(FormulaCount + 1);
  localparam int IdW = 16;
  localparam int TermW = 16;

  typedef enum logic [StepW-1:0] {
    FORMULA_ACT_ROW  = StepW'(0),
    FORMULA_ACT_COL  = StepW'(1),
    FORMULA_ACT_HALF = StepW'(2),
    FORMULA_ACT_PORT = StepW'(3),
    FORMULA_W_ROW    = StepW'(4),
    FORMULA_W_COL    = StepW'(5),
    FORMULA_OUT_CH   = StepW'(6),
    FORMULA_OUT_ROW  = StepW'(7),
    FORMULA_OUT_COL  = StepW'(8)
  } formula_e;

  typedef enum logic {
    SEQ_IDLE,
    SEQ_DERIVE
  } seq_state_e;

  seq_state_e state_q;
  logic raw_valid_q;
  hn_cluster_cfg_t raw_q;
  logic [StepW-1:0] step_q;
  logic write_slot_q;
  logic [LAYER_SEQ_W-1:0] publish_count_q;
  logic [1:0][CONSUMERS-1:0] pending_q;
  logic [CONSUMERS-1:0] consumer_slot_q;
  hn_layer_common_t [1:0] common_q;
  hn_pe_ids_t [1:0][PES_PER_CLUSTER-1:0] ids_q;

  logic derive_start;
  logic derive_last;
  logic publish;
  logic fields_valid_q;
  logic terms_valid_q;

  // Accept a configuration into the raw shadow
  assign cfg_ready = ~raw_valid_q;

  // Overwrite the older slot only once every consumer and every switch port has passed its layer
  assign derive_start = (state_q == SEQ_IDLE) & ~fields_valid_q & ~terms_valid_q & raw_valid_q
      & (pending_q[write_slot_q] == '0) & ~layer_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid_q <= 1'b0;
    end else if (flush) begin
      raw_valid_q <= 1'b0;
    end else if (cfg_valid && cfg_ready) begin
      raw_valid_q <= 1'b1;
    end else if (publish) begin
      raw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_valid && cfg_ready) begin
      raw_q <= cfg;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared fields
  // ---------------------------------------------------------------------------

  hn_layer_common_t common_next;
  logic [2:0] chan_log2;
  logic [FILTER_W-1:0] filters_effective;
  logic [FILTER_W:0] filters_padded;
  logic [6:0] units_per_filter;
  logic [12:0] weight_units;
  logic [12:0] weight_bytes;
  logic [12:0] weight_flits;
  logic [POSITION_W-1:0] span;
  logic [1:0] fmap_log2;
  logic [2:0] window_log2;
  logic [PSUM_INDEX_W+2:0] fmap_psums;

  // Compute a tag mask from a match shift
  function automatic logic [TAG_ID_W-1:0] match_mask(logic [7:0] shift);
    return (shift >= 8'd8) ? '0 : TAG_ID_W'(8'hff << shift[2:0]);
  endfunction

  assign chan_log2 = (raw_q.mapping.channels_per_flit == 8'd8) ? 3'd3 : 3'd2;
  assign filters_effective = (raw_q.layer.kind == LAYER_DEPTHWISE)
      ? FILTER_W'(6'd1 << (chan_log2 + 3'(raw_q.mapping.group_log2[1:0]))) : raw_q.mapping.filters[FILTER_W-1:0];
  assign filters_padded = ((raw_q.layer.int4 != '0) && (raw_q.layer.kind != LAYER_DEPTHWISE))
      ? ((FILTER_W + 1)'(filters_effective) + 6'd3) & ~6'd3
      : ((FILTER_W + 1)'(filters_effective) + 6'd1) & ~6'd1;
  assign units_per_filter = 7'(raw_q.layer.filter_cols[1:0]) << (chan_log2 + 3'(raw_q.mapping.group_log2[1:0]));
  assign weight_units = (raw_q.layer.kind == LAYER_DEPTHWISE) ? 13'(units_per_filter)
      : 13'(units_per_filter) * 13'(filters_padded);
  assign weight_bytes = (raw_q.layer.int4 != '0) ? (weight_units + 13'd1) >> 1 : weight_units;
  assign weight_flits = (weight_bytes + 13'd7) >> 3;
  assign fmap_log2 = (raw_q.mapping.fmaps == 8'd4) ? 2'd2 : ((raw_q.mapping.fmaps == 8'd2) ? 2'd1 : 2'd0);
  assign window_log2 = chan_log2 + 3'(raw_q.mapping.group_log2[1:0]) + 3'(fmap_log2);
  assign fmap_psums = (PSUM_INDEX_W + 3)'(filters_padded) << fmap_log2;
  assign span = (raw_q.layer.stride[1:0] == 2'd2) ? {raw_q.mapping.outputs_per_pass - 1'b1, 1'b0}
      : POSITION_W'(raw_q.mapping.outputs_per_pass - 1'b1);

  always_comb begin
    common_next = '0;
    common_next.layer_parity = raw_q.layer_parity;
    common_next.depthwise = (raw_q.layer.kind == LAYER_DEPTHWISE);
    common_next.int4 = (raw_q.layer.int4 != '0);
    common_next.q8 = (raw_q.mapping.channels_per_flit == 8'd8);
    common_next.group_log2 = raw_q.mapping.group_log2[GROUP_LOG2_W-1:0];
    common_next.taps = raw_q.layer.filter_cols[TAP_W-1:0];
    common_next.stride = raw_q.layer.stride[STRIDE_W-1:0];
    common_next.filters = filters_effective;
    common_next.outputs = raw_q.mapping.outputs_per_pass;
    common_next.passes = raw_q.mapping.passes;
    common_next.positions = span + POSITION_W'(raw_q.layer.filter_cols[TAP_W-1:0]);
    common_next.weight_flits = (WEIGHT_WORD_W + 1)'(weight_flits);
    common_next.weight_double = (weight_bytes <= 13'(PE_WEIGHT_HALF_BYTES));
    common_next.fmap_last = FMAP_W'((3'd1 << fmap_log2) - 3'd1);
    common_next.fmap_psum_stride = (PSUM_INDEX_W + 1)'(filters_padded);
    common_next.psum_double = (fmap_psums <= (PSUM_INDEX_W + 3)'(PSUM_BANK_ENTRIES));
    common_next.pairs = PAIR_W'(((FILTER_W + 1)'(filters_effective) + 1'b1) >> 1);
    common_next.slot_log2 = 2'(3'd4 - window_log2);
    common_next.pixel_step = ACT_BYTE_W'(8'(raw_q.layer.stride[1:0]) << window_log2);
    common_next.act_row_mask = match_mask(raw_q.mapping.act_row_match_shift);
    common_next.act_col_mask = match_mask(raw_q.mapping.act_col_match_shift);
    common_next.w_row_mask = match_mask(raw_q.mapping.w_row_match_shift);
    common_next.w_col_mask = match_mask(raw_q.mapping.w_col_match_shift);
    common_next.dest = raw_q.placement.dest;
    common_next.chain_in = raw_q.placement.chain_in;
    common_next.reload_in = raw_q.placement.reload_in;
    common_next.out_ch_pass_step = raw_q.mapping.out_ch_pass_step;
    common_next.out_row_pass_step = raw_q.mapping.out_row_pass_step;
    common_next.out_col_pass_step = raw_q.mapping.out_col_pass_step;
    common_next.fmap_out_row_step = raw_q.mapping.fmap_out_row_step;
    common_next.channel_passes = (raw_q.mapping.channel_passes == '0) ? COUNT_W'(1) : raw_q.mapping.channel_passes;
  end

  // ---------------------------------------------------------------------------
  // Identifier formulas, one formula per cycle
  // ---------------------------------------------------------------------------

  hn_formula_t formula;
  logic [PE_DIM-1:0][TermW-1:0] row_term;
  logic [PE_DIM-1:0][TermW-1:0] col_term;
  logic [PE_DIM-1:0][7:0] row_field;
  logic [PE_DIM-1:0][7:0] col_field;
  logic [StepW-1:0] fields_step_q;
  logic [PE_DIM-1:0][7:0] row_field_q;
  logic [PE_DIM-1:0][7:0] col_field_q;
  logic [7:0] row_mult_q;
  logic [7:0] col_mult_q;
  logic [IdW-1:0] fields_offset_q;
  logic [StepW-1:0] terms_field_q;
  logic [PE_DIM-1:0][TermW-1:0] row_term_q;
  logic [PE_DIM-1:0][TermW-1:0] col_term_q;
  logic [IdW-1:0] offset_q;

  always_comb begin
    case (formula_e'(step_q))
      FORMULA_ACT_ROW: formula = raw_q.mapping.act_row;
      FORMULA_ACT_COL: formula = raw_q.mapping.act_col;
      FORMULA_ACT_HALF: formula = raw_q.mapping.act_half;
      FORMULA_ACT_PORT: formula = raw_q.mapping.act_port;
      FORMULA_W_ROW: formula = raw_q.mapping.w_row;
      FORMULA_W_COL: formula = raw_q.mapping.w_col;
      FORMULA_OUT_CH: formula = raw_q.mapping.out_ch;
      FORMULA_OUT_ROW: formula = raw_q.mapping.out_row;
      default: formula = raw_q.mapping.out_col;
    endcase
  end

  // Split each formula into a row field and a column field
  for (genvar index = 0; index < PE_DIM; index++) begin : g_term
    logic [7:0] logical_row;
    logic [7:0] logical_col;

    assign logical_row = raw_q.placement.lrow + 8'(index);
    assign logical_col = raw_q.placement.lcol + 8'(index);
    assign row_field[index] = (logical_row >> formula.row_shift[2:0]) & formula.row_mask;
    assign col_field[index] = (logical_col >> formula.col_shift[2:0]) & formula.col_mask;
    assign row_term[index] = TermW'(row_field_q[index]) * TermW'(row_mult_q);
    assign col_term[index] = TermW'(col_field_q[index]) * TermW'(col_mult_q);
  end

  assign derive_last = (state_q == SEQ_DERIVE) & (step_q == StepW'(FormulaCount - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      step_q <= '0;
      fields_valid_q <= 1'b0;
      terms_valid_q <= 1'b0;
    end else if (flush) begin
      state_q <= SEQ_IDLE;
      step_q <= '0;
      fields_valid_q <= 1'b0;
      terms_valid_q <= 1'b0;
    end else begin
      fields_valid_q <= (state_q == SEQ_DERIVE);
      terms_valid_q  <= fields_valid_q;
      if (derive_start) begin
        state_q <= SEQ_DERIVE;
        step_q  <= '0;
      end else if (derive_last) begin
        state_q <= SEQ_IDLE;
        step_q  <= '0;
      end else if (state_q == SEQ_DERIVE) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Register the fields, then multiply in the next stage
  always_ff @(posedge clk) begin
    if (state_q == SEQ_DERIVE) begin
      row_field_q <= row_field;
      col_field_q <= col_field;
      row_mult_q <= formula.row_mult;
      col_mult_q <= formula.col_mult;
      fields_offset_q <= formula.offset;
      fields_step_q <= step_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fields_valid_q) begin
      row_term_q <= row_term;
      col_term_q <= col_term;
      offset_q <= fields_offset_q;
      terms_field_q <= fields_step_q;
    end
  end

  // Publish once the last formula is written
  logic terms_last;
  assign terms_last = terms_valid_q & (terms_field_q == StepW'(FormulaCount - 1));
  assign publish = terms_last;

  // Make a match key from an identifier and a match shift
  function automatic hn_match_key_t match_key(logic [TAG_ID_W-1:0] id, logic [7:0] shift);
    hn_match_key_t key;
    logic [7:0] low;
    low = id;
    if (shift >= 8'd8) begin
      key.ok  = (low == '0);
      key.key = '0;
    end else begin
      key.ok  = ((low >> (4'd8 - 4'(shift[2:0]))) == '0);
      key.key = TAG_ID_W'(low << shift[2:0]);
    end
    return key;
  endfunction

  // Write slot fields
  for (genvar pe = 0; pe < PES_PER_CLUSTER; pe++) begin : g_ids
    localparam int Row = pe / PE_DIM;
    localparam int Col = pe % PE_DIM;
    logic [IdW-1:0] id;

    hn_pe_ids_t [1:0] pe_ids_q;

    assign id = row_term_q[Row] + col_term_q[Col] + offset_q;
    assign ids_q[0][pe] = pe_ids_q[0];
    assign ids_q[1][pe] = pe_ids_q[1];

    always_ff @(posedge clk) begin
      if (derive_start) begin
        pe_ids_q[write_slot_q].enabled <= raw_q.mapping.pe_row_enable[Row] & raw_q.mapping.pe_col_enable[Col];
        pe_ids_q[write_slot_q].chain_start <= raw_q.mapping.chain_start_rows[Row];
        pe_ids_q[write_slot_q].chain_end <= raw_q.mapping.chain_end_rows[Row];
      end
      if (terms_valid_q) begin
        case (formula_e'(terms_field_q))
          FORMULA_ACT_ROW:
          pe_ids_q[write_slot_q].act_row <= match_key(
              id[TAG_ID_W-1:0], raw_q.mapping.act_row_match_shift
          );
          FORMULA_ACT_COL:
          pe_ids_q[write_slot_q].act_col <= match_key(
              id[TAG_ID_W-1:0], raw_q.mapping.act_col_match_shift
          );
          FORMULA_ACT_HALF: pe_ids_q[write_slot_q].act_half <= id[0];
          FORMULA_ACT_PORT: pe_ids_q[write_slot_q].act_port <= id[0];
          FORMULA_W_ROW:
          pe_ids_q[write_slot_q].w_row <= match_key(
              id[TAG_ID_W-1:0], raw_q.mapping.w_row_match_shift
          );
          FORMULA_W_COL:
          pe_ids_q[write_slot_q].w_col <= match_key(
              id[TAG_ID_W-1:0], raw_q.mapping.w_col_match_shift
          );
          FORMULA_OUT_CH: pe_ids_q[write_slot_q].out_ch <= id[OUT_CH_W-1:0];
          FORMULA_OUT_ROW: pe_ids_q[write_slot_q].out_row <= id[OUT_ROW_W-1:0];
          default: pe_ids_q[write_slot_q].out_col <= id[OUT_COL_W-1:0];
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (derive_start) begin
      common_q[write_slot_q] <= common_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------

  // Count published layers; the low bit is the slot written next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      publish_count_q <= '0;
    end else if (flush) begin
      publish_count_q <= '0;
    end else if (publish) begin
      publish_count_q <= publish_count_q + 1'b1;
    end
  end

  assign write_slot_q = publish_count_q[0];

  // Each consumer clears its pending bit when it finishes the layer of its slot
  for (genvar slot = 0; slot < 2; slot++) begin : g_pending
    logic [CONSUMERS-1:0] finished;
    for (genvar consumer = 0; consumer < CONSUMERS; consumer++) begin : g_consumer
      assign finished[consumer] = consumer_done[consumer] & (consumer_slot_q[consumer] == 1'(slot));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[slot] <= '0;
      end else if (flush) begin
        pending_q[slot] <= '0;
      end else if (publish && (write_slot_q == 1'(slot))) begin
        pending_q[slot] <= '1;
      end else if (finished != '0) begin
        pending_q[slot] <= pending_q[slot] & ~finished;
      end
    end
  end

  // A consumer starts on slot 1 so that the first layer, in slot 0, is offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumer_slot_q <= '1;
    end else if (flush) begin
      consumer_slot_q <= '1;
    end else if (consumer_take != '0) begin
      consumer_slot_q <= consumer_slot_q ^ consumer_take;
    end
  end

  for (genvar consumer = 0; consumer < CONSUMERS; consumer++) begin : g_offer
    assign consumer_offer[consumer] = pending_q[~consumer_slot_q[consumer]][consumer];
  end

  // Drive outputs
  assign consumer_slot = consumer_slot_q;
  assign slot_common = common_q;
  assign slot_ids = ids_q;
  assign slot_pending = pending_q;
  assign publish_count = publish_count_q;
  // Flit counts above the scratchpad size are rejected by validation
  logic unused_flits;
  assign unused_flits = ^weight_flits[12:WEIGHT_WORD_W+1];

  assign busy = raw_valid_q | (state_q == SEQ_DERIVE) | fields_valid_q | terms_valid_q | (pending_q != '0);

endmodule
