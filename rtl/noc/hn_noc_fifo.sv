// Flushable FIFO

module hn_noc_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int PtrWidth = $clog2(DEPTH);
  localparam int LevelWidth = $clog2(DEPTH + 1);
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(DEPTH);

  if ((DEPTH < 2) || ((1 << PtrWidth) != DEPTH)) begin : gen_depth_check
    $error("hn_noc_fifo needs a power-of-two DEPTH of at least 2");
  end

  logic [WIDTH-1:0] entry_data_q[DEPTH];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [LevelWidth-1:0] count_q;

  logic in_push;
  logic out_pop;

  // Decode transfers
  assign in_push = in_valid & in_ready & ~flush;
  assign out_pop = out_valid & out_ready & ~flush;

  // Storage
  always_ff @(posedge clk) begin
    if (in_push) begin
      entry_data_q[wr_ptr_q] <= in_data;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (flush || in_push) begin
      wr_ptr_q <= flush ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (flush || out_pop) begin
      rd_ptr_q <= flush ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush || (in_push != out_pop)) begin
      if (flush) begin
        count_q <= '0;
      end else begin
        count_q <= in_push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Drive outputs
  assign in_ready = (count_q != LevelFull);
  assign out_valid = (count_q != '0);
  assign out_data = entry_data_q[rd_ptr_q];
  assign level = count_q;

endmodule
