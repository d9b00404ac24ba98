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

  // Shift and mask the logical positions of each formula, and copy the multipliers, so that
  // the products do not load the mapping registers
  logic [Formulas-1:0][PE_DIM-1:0][7:0] row_term_q;
  logic [Formulas-1:0][PE_DIM-1:0][7:0] col_term_q;
  logic [Formulas-1:0][7:0] row_mult_q;
  logic [Formulas-1:0][7:0] col_mult_q;
  logic [Pes-1:0] active_terms_q;

  always_ff @(posedge clk) begin
    if (terms_enable) begin
      for (int formula = 0; formula < Formulas; formula++) begin
        row_mult_q[formula] <= formulas[formula].row_mult;
        col_mult_q[formula] <= formulas[formula].col_mult;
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

  // Multiply the terms by each half of the multiplier. Two ends of a chain share the
  // multipliers, so their bits drive many products and each product is kept short.
  localparam int NibbleW = 4;
  localparam int PartialW = 8 + NibbleW;

  typedef struct packed {
    logic [PartialW-1:0] high;
    logic [PartialW-1:0] low;
  } partials_t;

  function automatic partials_t term_products(logic [7:0] term, logic [7:0] mult);
    partials_t partials;
    partials.high = PartialW'(term) * PartialW'(mult[7:NibbleW]);
    partials.low  = PartialW'(term) * PartialW'(mult[NibbleW-1:0]);
    return partials;
  endfunction

  function automatic logic [ValueW-1:0] term_sum(partials_t partials);
    return (ValueW'(partials.high) << NibbleW) + ValueW'(partials.low);
  endfunction

  partials_t [Formulas-1:0][PE_DIM-1:0] row_product_q;
  partials_t [Formulas-1:0][PE_DIM-1:0] col_product_q;
  logic [Pes-1:0] active_products_q;

  always_ff @(posedge clk) begin
    if (products_enable) begin
      for (int formula = 0; formula < Formulas; formula++) begin
        for (int position = 0; position < PE_DIM; position++) begin
          row_product_q[formula][position] <= term_products(
              row_term_q[formula][position], row_mult_q[formula]
          );
          col_product_q[formula][position] <= term_products(
              col_term_q[formula][position], col_mult_q[formula]
          );
        end
      end
      active_products_q <= active_terms_q;
    end
  end

  // Sum the channel, row and column of every chain-end PE
  always_ff @(posedge clk) begin
    if (ids_enable) begin
      for (int pe = 0; pe < Pes; pe++) begin
        logic [Formulas-1:0][ValueW-1:0] ids;
        for (int formula = 0; formula < Formulas; formula++) begin
          ids[formula] = term_sum(row_product_q[formula][pe/PE_DIM]) +
              term_sum(col_product_q[formula][pe%PE_DIM]) + formulas[formula].offset;
        end
        channel[pe] <= ids[FormulaChannel];
        row[pe] <= ids[FormulaRow];
        col[pe] <= ids[FormulaCol];
      end
      active <= active_products_q;
    end
  end

endmodule
