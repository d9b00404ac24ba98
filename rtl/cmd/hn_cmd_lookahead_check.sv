// Feeder program order against the PE look-ahead

module hn_cmd_lookahead_check
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Only the window, stride, weight width and PE shape fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_layer_t   layer,
    input hn_mapping_t mapping,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   beat_valid,
    input logic [DESC_BEAT_W-1:0] beat_index,
    input logic [ AXI_DATA_W-1:0] beat_data,

    output logic beat_fail,
    output logic busy
);

  localparam int FirstBeat = DESC_OFF_FEEDERS / AXI_BEAT_BYTES;
  localparam int LastBeat = DESC_OFF_ACT_ROUTES / AXI_BEAT_BYTES - 1;
  localparam int Beats = DESC_FEEDER_BYTES / AXI_BEAT_BYTES;
  localparam int ProgramW = $bits(hn_feeder_prog_t);
  localparam int Loops = 4;
  localparam int TagLoops = 3;
  localparam int FactorW = 6;
  localparam int ProductW = 2 * FactorW;
  localparam int TagW = TAG_ID_W + 1;
  localparam int ShiftW = 4;
  localparam int BudgetW = 8;
  localparam int Stages = 6;
  localparam logic [FactorW-1:0] FactorMax = '1;

  typedef logic [FactorW-1:0] factor_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [ShiftW-1:0] shift_t;

  // Assemble each program from its two beats
  logic program_beat;
  logic program_push;
  logic [AXI_DATA_W-1:0] low_half_q;
  logic [Beats-1:0][AXI_DATA_W-1:0] halves;
  // Only the counts and the tag fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  hn_feeder_prog_t program_now;
  /* verilator lint_on UNUSEDSIGNAL */

  assign program_beat = beat_valid && (beat_index >= DESC_BEAT_W'(FirstBeat)) &&
      (beat_index <= DESC_BEAT_W'(LastBeat));
  assign program_push = program_beat && beat_index[0];
  assign halves = {beat_data, low_half_q};
  assign program_now = ProgramW'(halves);

  always_ff @(posedge clk) begin
    if (program_beat && !beat_index[0]) begin
      low_half_q <= beat_data;
    end
  end

  // Stage valids
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], program_push};
    end
  end

  assign busy = (valid_q != '0);

  function automatic factor_t saturate(logic [15:0] count);
    return (count >= 16'(FactorMax)) ? FactorMax : count[FactorW-1:0];
  endfunction

  function automatic shift_t window_shift(logic [7:0] shift);
    return (shift >= 8'd8) ? shift_t'(8) : shift[ShiftW-1:0];
  endfunction

  function automatic tag_t window_mask(shift_t shift);
    return tag_t'(((TagW + 1)'(1) << shift) - (TagW + 1)'(1));
  endfunction

  // Take the loops that drive each tag field, and the counts in narrow form
  logic enable1_q;
  logic [Loops-1:0] row_drive_q;
  logic [Loops-1:0] col_drive_q;
  logic [TagLoops-1:1] repeats_q;
  logic [TagLoops-1:0] wraps_q;
  factor_t [TagLoops-1:0] count_q;
  tag_t [TagLoops-1:0] tag_count_q;
  tag_t row_base_q;
  tag_t col_base_q;

  always_ff @(posedge clk) begin
    if (program_push) begin
      logic [Loops-1:0][15:0] counts;
      logic [Loops-1:0] repeats;
      counts = {program_now.count3, program_now.count2, program_now.count1, program_now.count0};
      for (int loop = 0; loop < Loops; loop++) begin
        repeats[loop] = (counts[loop] > 16'd1);
      end
      for (int loop = 0; loop < TagLoops; loop++) begin
        wraps_q[loop] <= (counts[loop] > 16'(1 << TAG_ID_W));
        count_q[loop] <= saturate(counts[loop]);
        tag_count_q[loop] <= counts[loop][TagW-1:0];
      end
      enable1_q <= program_now.enable;
      row_drive_q <= program_now.tag_row_select[Loops-1:0] & repeats &
          {Loops{!program_now.row_all}};
      col_drive_q <= program_now.tag_col_select[Loops-1:0] & repeats &
          {Loops{!program_now.col_all}};
      repeats_q <= repeats[TagLoops-1:1];
      row_base_q <= tag_t'(program_now.tag_row_base);
      col_base_q <= tag_t'(program_now.tag_col_base);
    end
  end

  // Find the outermost selecting loop, the loops enclosed it, and the driving counts
  logic enable2_q;
  logic shape_bad2_q;
  logic selects2_q;
  logic interleaves_q;
  logic [TagLoops-1:0] selecting_q;
  logic [TagLoops-1:0] enclosed_q;
  logic [TagLoops-1:0] both_q;
  logic [TagLoops-1:0] row_only_q;
  factor_t [TagLoops-1:0] count2_q;
  shift_t row_shift_q;
  shift_t col_shift_q;
  logic row_selects_q;
  logic col_selects_q;
  tag_t row_count_q;
  tag_t col_count_q;
  tag_t row_base2_q;
  tag_t col_base2_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      logic [TagLoops-1:0] selecting;
      logic [TagLoops-1:0] enclosed;
      tag_t row_count;
      tag_t col_count;
      selecting   = row_drive_q[TagLoops-1:0] | col_drive_q[TagLoops-1:0];
      enclosed[2] = selecting[2];
      enclosed[1] = selecting[2] || selecting[1];
      enclosed[0] = (selecting != '0);
      row_count   = '0;
      col_count   = '0;
      for (int loop = 0; loop < TagLoops; loop++) begin
        if (row_drive_q[loop]) row_count = row_count | tag_count_q[loop];
        if (col_drive_q[loop]) col_count = col_count | tag_count_q[loop];
      end
      enable2_q <= enable1_q;
      shape_bad2_q <= ((row_drive_q & (row_drive_q - 1'b1)) != '0) ||
          ((col_drive_q & (col_drive_q - 1'b1)) != '0) || ((selecting & wraps_q) != '0);
      selects2_q <= (selecting != '0);
      interleaves_q <= (repeats_q[2] && !enclosed[2]) || (repeats_q[1] && !enclosed[1]);
      selecting_q <= selecting;
      enclosed_q <= enclosed;
      both_q <= row_drive_q[TagLoops-1:0] & col_drive_q[TagLoops-1:0];
      row_only_q <= row_drive_q[TagLoops-1:0] & ~col_drive_q[TagLoops-1:0];
      count2_q <= count_q;
      row_shift_q <= window_shift(mapping.act_row_match_shift);
      col_shift_q <= window_shift(mapping.act_col_match_shift);
      row_selects_q <= (row_drive_q[TagLoops-1:0] != '0);
      col_selects_q <= (col_drive_q[TagLoops-1:0] != '0);
      row_count_q <= row_count;
      col_count_q <= col_count;
      row_base2_q <= row_base_q;
      col_base2_q <= col_base_q;
    end
  end

  // Flits of one PE per loop, and the last tag value of each selecting field
  logic enable3_q;
  logic shape_bad3_q;
  logic selects3_q;
  logic interleaves3_q;
  logic both_bad_q;
  factor_t [TagLoops-1:0] factor_q;
  shift_t row_shift3_q;
  shift_t col_shift3_q;
  logic row_selects3_q;
  logic col_selects3_q;
  tag_t row_first_q;
  tag_t col_first_q;
  tag_t row_last_q;
  tag_t col_last_q;
  tag_t row_count3_q;
  tag_t col_count3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int loop = 0; loop < TagLoops; loop++) begin
        shift_t  shift;
        factor_t window;
        if (both_q[loop]) begin
          shift = (row_shift_q < col_shift_q) ? row_shift_q : col_shift_q;
        end else if (row_only_q[loop]) begin
          shift = row_shift_q;
        end else begin
          shift = col_shift_q;
        end
        window = (shift >= shift_t'(FactorW)) ? FactorMax : factor_t'(1 << shift);
        if (!enclosed_q[loop]) begin
          factor_q[loop] <= factor_t'(1);
        end else if (selecting_q[loop] && (window < count2_q[loop])) begin
          factor_q[loop] <= window;
        end else begin
          factor_q[loop] <= count2_q[loop];
        end
      end
      enable3_q <= enable2_q;
      shape_bad3_q <= shape_bad2_q;
      selects3_q <= selects2_q;
      interleaves3_q <= interleaves_q;
      both_bad_q <= (both_q != '0) && (row_shift_q != '0) && (col_shift_q != '0);
      row_shift3_q <= row_shift_q;
      col_shift3_q <= col_shift_q;
      row_selects3_q <= row_selects_q;
      col_selects3_q <= col_selects_q;
      row_first_q <= row_base2_q;
      col_first_q <= col_base2_q;
      row_last_q <= row_base2_q + row_count_q - tag_t'(1);
      col_last_q <= col_base2_q + col_count_q - tag_t'(1);
      row_count3_q <= row_count_q;
      col_count3_q <= col_count_q;
    end
  end

  // Product of the two inner loops, and whether every served PE takes whole windows
  logic enable4_q;
  logic shape_bad4_q;
  logic selects4_q;
  logic interleaves4_q;
  logic uneven_q;
  factor_t inner_q;
  factor_t outer_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      logic [ProductW-1:0] product;
      tag_t row_mask;
      tag_t col_mask;
      logic row_even;
      logic col_even;
      product = ProductW'(factor_q[0]) * ProductW'(factor_q[1]);
      row_mask = window_mask(row_shift3_q);
      col_mask = window_mask(col_shift3_q);
      row_even = !row_selects3_q || (row_shift3_q == '0) ||
          (((row_first_q | row_count3_q) & row_mask) == '0) ||
          (((row_first_q ^ row_last_q) & ~row_mask) == '0);
      col_even = !col_selects3_q || (col_shift3_q == '0) ||
          (((col_first_q | col_count3_q) & col_mask) == '0) ||
          (((col_first_q ^ col_last_q) & ~col_mask) == '0);
      enable4_q <= enable3_q;
      shape_bad4_q <= shape_bad3_q;
      selects4_q <= selects3_q;
      interleaves4_q <= interleaves3_q;
      uneven_q <= both_bad_q || !row_even || !col_even;
      inner_q <= (product >= ProductW'(FactorMax)) ? FactorMax : product[FactorW-1:0];
      outer_q <= factor_q[2];
    end
  end

  // Look-ahead of a PE in positions, from the mapping and the layer
  logic [BudgetW-1:0] window_positions_q;
  logic [BudgetW-1:0] drain_positions_q;
  logic [BudgetW-1:0] taps_q;
  logic [2:0] flits_log2_q;
  logic [BudgetW-1:0] look_ahead_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      logic [2:0] fmaps_log2;
      logic [2:0] channels_log2;
      logic [2:0] groups_log2;
      logic [3:0] bytes_log2;
      logic [5:0] filters;
      logic [5:0] padded;
      logic [7:0] psums;
      case (mapping.fmaps)
        8'd2: fmaps_log2 = 3'd1;
        8'd4: fmaps_log2 = 3'd2;
        default: fmaps_log2 = 3'd0;
      endcase
      channels_log2 = (mapping.channels_per_flit == 8'd4) ? 3'd2 : 3'd3;
      groups_log2 = (mapping.group_log2 > 8'd4) ? 3'd4 : mapping.group_log2[2:0];
      bytes_log2 = 4'(fmaps_log2) + 4'(channels_log2) + 4'(groups_log2);
      if (layer.kind == LAYER_DEPTHWISE) begin
        filters = (bytes_log2 > 4'd4) ? 6'd32 : 6'(1 << (channels_log2 + groups_log2));
      end else begin
        filters = (mapping.filters > 8'd16) ? 6'd32 : 6'(mapping.filters);
      end
      if (layer.int4 != '0) begin
        padded = (filters + 6'd3) & ~6'd3;
      end else begin
        padded = (filters + 6'd1) & ~6'd1;
      end
      psums = 8'(padded) << fmaps_log2;
      window_positions_q <= (bytes_log2 > 4'd4) ? '0 : BudgetW'(16 >> bytes_log2);
      drain_positions_q <= (psums <= 8'd8) ? BudgetW'(layer.stride[1:0]) << 1 :
          BudgetW'(layer.stride[1:0]);
      taps_q <= BudgetW'(layer.filter_cols[1:0]);
      flits_log2_q <= fmaps_log2 + groups_log2;
    end
    if (valid_q[2]) begin
      look_ahead_q <= drain_positions_q + window_positions_q;
    end
  end

  // Positions one PE may run ahead: L, or L - S when the selection repeats per position
  logic [BudgetW-1:0] limit_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (!interleaves4_q) begin
        limit_q <= look_ahead_q;
      end else if (look_ahead_q > taps_q) begin
        limit_q <= look_ahead_q - taps_q;
      end else begin
        limit_q <= '0;
      end
    end
  end

  // Flits one PE takes per iteration of the loops outside the selection
  logic enable5_q;
  logic shape_bad5_q;
  logic selects5_q;
  logic interleaves5_q;
  logic uneven5_q;
  logic [ProductW-1:0] flits_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      enable5_q <= enable4_q;
      shape_bad5_q <= shape_bad4_q;
      selects5_q <= selects4_q;
      interleaves5_q <= interleaves4_q;
      uneven5_q <= uneven_q;
      flits_q <= ProductW'(inner_q) * ProductW'(outer_q);
    end
  end

  // Flits against the limit in flits, n*G to a position
  logic fail_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      logic [ProductW-1:0] budget;
      budget = ProductW'(limit_q) << flits_log2_q;
      fail_q <= enable5_q && (shape_bad5_q || (selects5_q &&
          ((flits_q > budget) || (interleaves5_q && uneven5_q))));
    end
  end

  assign beat_fail = valid_q[5] && fail_q;

endmodule
