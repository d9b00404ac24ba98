// Post-processing ring FIFO

module hn_post_ring_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int LevelWidth = $clog2(DEPTH + 1);
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(DEPTH);
  localparam logic [DEPTH-1:0] PointerFirst = DEPTH'(1);

  if (DEPTH < 2) begin : gen_depth_check
    $error("hn_post_ring_fifo needs DEPTH of at least 2");
  end

  // Entries are written at the write pointer and read at the read pointer, so the output ready
  // moves only the read pointer and the level, and never reaches an entry's enable. The one-hot
  // pointers keep the output mux to one AND-OR level.
  logic [WIDTH-1:0] entry_data_q[DEPTH];
  logic [DEPTH-1:0] write_ptr_q;
  logic [DEPTH-1:0] read_ptr_q;
  logic [LevelWidth-1:0] level_q;

  logic in_push;
  logic out_pop;

  // Decode transfers
  assign in_push = in_valid & in_ready;
  assign out_pop = out_valid & out_ready;

  // Entry storage
  for (genvar entry = 0; entry < DEPTH; entry++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (in_push && write_ptr_q[entry]) begin
        entry_data_q[entry] <= in_data;
      end
    end
  end

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= PointerFirst;
    end else if (in_push) begin
      write_ptr_q <= {write_ptr_q[DEPTH-2:0], write_ptr_q[DEPTH-1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= PointerFirst;
    end else if (out_pop) begin
      read_ptr_q <= {read_ptr_q[DEPTH-2:0], read_ptr_q[DEPTH-1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (in_push != out_pop) begin
      level_q <= in_push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  // Select the oldest entry
  always_comb begin
    out_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      out_data |= entry_data_q[entry] & {WIDTH{read_ptr_q[entry]}};
    end
  end

  // Drive outputs
  assign level = level_q;
  assign in_ready = (level_q != LevelFull);
  assign out_valid = (level_q != '0);

endmodule
