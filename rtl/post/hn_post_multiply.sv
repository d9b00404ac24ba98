// Signed carry-save multiplier

module hn_post_multiply #(
    parameter int WIDTH = 17,
    parameter int RESULT_W = 2 * WIDTH
) (
    input  logic [   WIDTH-1:0] multiplicand,
    input  logic [   WIDTH-1:0] multiplier,
    output logic [RESULT_W-1:0] product_save,
    output logic [RESULT_W-1:0] product_carry
);

  // Rows: one per multiplier bit, the sign row inverted, and the one that completes its negation
  localparam int ROWS = WIDTH + 1;

  // Rows left after a level of 3:2 compression
  function automatic int rows_after(int levels);
    int count;
    count = ROWS;
    for (int level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int level_count();
    int count;
    int levels;
    count  = ROWS;
    levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  // First row of each level in the flat row store
  function automatic int level_base(int levels);
    int base;
    base = 0;
    for (int level = 0; level < levels; level++) begin
      base = base + rows_after(level);
    end
    return base;
  endfunction

  localparam int LEVELS = level_count();
  localparam int TOTAL_ROWS = level_base(LEVELS) + 2;

  logic [RESULT_W-1:0] extended;
  logic [TOTAL_ROWS-1:0][RESULT_W-1:0] row;

  assign extended = RESULT_W'($signed(multiplicand));

  // Form the partial products, negating the sign row as its complement plus one
  for (genvar bit_index = 0; bit_index < WIDTH - 1; bit_index++) begin : gen_partial
    assign row[bit_index] = multiplier[bit_index] ? extended << bit_index : '0;
  end

  assign row[WIDTH-1] = ~(multiplier[WIDTH-1] ? extended << (WIDTH - 1) : '0);
  assign row[WIDTH]   = RESULT_W'(1);

  // Compress three rows into two per group, passing leftover rows down
  for (genvar level = 0; level < LEVELS; level++) begin : gen_level
    localparam int InBase = level_base(level);
    localparam int InRows = rows_after(level);
    localparam int OutBase = level_base(level + 1);
    localparam int Groups = InRows / 3;

    for (genvar group = 0; group < Groups; group++) begin : gen_group
      logic [RESULT_W-1:0] first;
      logic [RESULT_W-1:0] second;
      logic [RESULT_W-1:0] third;

      assign first = row[InBase+3*group];
      assign second = row[InBase+3*group+1];
      assign third = row[InBase+3*group+2];
      assign row[OutBase+2*group] = first ^ second ^ third;
      assign row[OutBase+2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar spare = 0; spare < InRows % 3; spare++) begin : gen_spare
      assign row[OutBase+2*Groups+spare] = row[InBase+3*Groups+spare];
    end
  end

  // Drive outputs
  assign product_save  = row[TOTAL_ROWS-2];
  assign product_carry = row[TOTAL_ROWS-1];

endmodule
