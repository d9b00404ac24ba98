// Post-processing FIFO with a head register

module hn_post_head_fifo #(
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

  // The head entry is the output register, so the body holds one entry less
  localparam int BodyDepth = DEPTH - 1;
  localparam int PtrWidth = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;
  localparam int CountWidth = $clog2(DEPTH);
  localparam int LevelWidth = $clog2(DEPTH + 1);
  localparam logic [PtrWidth-1:0] PtrLast = PtrWidth'(BodyDepth - 1);
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(BodyDepth);

  if (DEPTH < 2) begin : gen_depth_check
    $error("hn_post_head_fifo needs DEPTH of at least 2");
  end

  logic [WIDTH-1:0] body_data_q[BodyDepth];
  logic [PtrWidth-1:0] body_wr_ptr_q;
  logic [PtrWidth-1:0] body_rd_ptr_q;
  logic [CountWidth-1:0] body_count_q;
  logic head_valid_q;
  logic [WIDTH-1:0] head_data_q;

  logic in_push;
  logic head_free;
  logic body_empty;
  logic head_from_body;
  logic head_from_input;
  logic head_load;
  logic body_push;
  logic [WIDTH-1:0] body_head_data;

  // Decode transfers
  assign in_push = in_valid & in_ready;
  assign head_free = ~head_valid_q | out_ready;
  assign body_empty = (body_count_q == '0);
  assign head_from_body = head_free & ~body_empty;
  assign head_from_input = head_free & body_empty & in_push;
  assign head_load = head_from_body | head_from_input;
  assign body_push = in_push & ~head_from_input;

  // Head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= head_load;
    end
  end

  // Select the oldest body entry with an AND-OR mux, which never reads past the end
  always_comb begin
    body_head_data = '0;
    for (int entry = 0; entry < BodyDepth; entry++) begin
      body_head_data |= body_data_q[entry] & {WIDTH{body_rd_ptr_q == entry[PtrWidth-1:0]}};
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_body) begin
      head_data_q <= body_head_data;
    end else if (head_from_input) begin
      head_data_q <= in_data;
    end
  end

  // Write every accepted word at the write pointer, also one that goes straight to the head, so
  // that the output ready never reaches the body's enables. That entry is free whenever a word is
  // accepted, and a word that went to the head leaves the pointer where it was.
  for (genvar entry = 0; entry < BodyDepth; entry++) begin : gen_body
    always_ff @(posedge clk) begin
      if (in_push && body_wr_ptr_q == entry[PtrWidth-1:0]) begin
        body_data_q[entry] <= in_data;
      end
    end
  end

  // Body pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_wr_ptr_q <= '0;
    end else if (body_push) begin
      body_wr_ptr_q <= (body_wr_ptr_q == PtrLast) ? '0 : body_wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_rd_ptr_q <= '0;
    end else if (head_from_body) begin
      body_rd_ptr_q <= (body_rd_ptr_q == PtrLast) ? '0 : body_rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_count_q <= '0;
    end else if (body_push != head_from_body) begin
      body_count_q <= body_push ? body_count_q + 1'b1 : body_count_q - 1'b1;
    end
  end

  // Drive outputs
  assign level = LevelWidth'(body_count_q) + LevelWidth'(head_valid_q);
  assign in_ready = ~(head_valid_q & (body_count_q == CountFull));
  assign out_valid = head_valid_q;
  assign out_data = head_data_q;

endmodule
