// Output identifiers of the chain-end PEs

module hn_cmd_end_ids
  import hn_pkg::*;
(
    input logic clk,

    // Stage enables: terms, products, identifiers
    input logic terms_enable,
    input logic products_enable,
    input logic ids_enable,

    input logic        [7:0] lrow,
    input logic        [7:0] lcol,
    input logic              used,
    // Only the output formulas and the PE enables are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_mapping_t       mapping,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PES_PER_CLUSTER-1:0]       active,
    output logic [PES_PER_CLUSTER-1:0][15:0] channel,
    output logic [PES_PER_CLUSTER-1:0][15:0] row,
    output logic [PES_PER_CLUSTER-1:0][15:0] col
);

  localparam int Pes = PES_PER_CLUSTER;
  localparam int ValueW = 16;
  localparam int Formulas = 3;
  localparam int FormulaChannel = 0;
  localparam int FormulaRow = 1;
  localparam int FormulaCol = 2;

  hn_formula_t [Formulas-1:0] formulas;

  assign formulas[FormulaChannel] = mapping.out_ch;
  assign formulas[FormulaRow] = mapping.out_row;
  assign formulas[FormulaCol] = mapping.out_col;

  // Shift and mask the logical positions of each formula
  logic [Formulas-1:0][PE_DIM-1:0][7:0] row_term_q;
  logic [Formulas-1:0][PE_DIM-1:0][7:0] col_term_q;
  logic [Pes-1:0] active_terms_q;

  always_ff @(posedge clk) begin
    if (terms_enable) begin
      for (int formula = 0; formula < Formulas; formula++) begin
        for (int position = 0; position < PE_DIM; position++) begin
          row_term_q[formula][position] <=
              ((lrow + 8'(position)) >> formulas[formula].row_shift[2:0]) &
              formulas[formula].row_mask;
          col_term_q[formula][position] <=
              ((lcol + 8'(position)) >> formulas[formula].col_shift[2:0]) &
              formulas[formula].col_mask;
        end
      end
      for (int pe = 0; pe < Pes; pe++) begin
        active_terms_q[pe] <= used && mapping.pe_row_enable[pe/PE_DIM] &&
            mapping.pe_col_enable[pe%PE_DIM] && mapping.chain_end_rows[pe/PE_DIM];
      end
    end
  end

  // Multiply the terms
  logic [Formulas-1:0][PE_DIM-1:0][ValueW-1:0] row_product_q;
  logic [Formulas-1:0][PE_DIM-1:0][ValueW-1:0] col_product_q;
  logic [Pes-1:0] active_products_q;

  always_ff @(posedge clk) begin
    if (products_enable) begin
      for (int formula = 0; formula < Formulas; formula++) begin
        for (int position = 0; position < PE_DIM; position++) begin
          row_product_q[formula][position] <=
              ValueW'(row_term_q[formula][position] * formulas[formula].row_mult);
          col_product_q[formula][position] <=
              ValueW'(col_term_q[formula][position] * formulas[formula].col_mult);
        end
      end
      active_products_q <= active_terms_q;
    end
  end

  // Sum the channel, row and column of every chain-end PE
  always_ff @(posedge clk) begin
    if (ids_enable) begin
      for (int pe = 0; pe < Pes; pe++) begin
        channel[pe] <= row_product_q[FormulaChannel][pe/PE_DIM] +
            col_product_q[FormulaChannel][pe%PE_DIM] + formulas[FormulaChannel].offset;
        row[pe] <= row_product_q[FormulaRow][pe/PE_DIM] +
            col_product_q[FormulaRow][pe%PE_DIM] + formulas[FormulaRow].offset;
        col[pe] <= row_product_q[FormulaCol][pe/PE_DIM] +
            col_product_q[FormulaCol][pe%PE_DIM] + formulas[FormulaCol].offset;
      end
      active <= active_products_q;
    end
  end

endmodule
