// Two-entry skid buffer

module hn_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;

  logic in_push;
  logic main_free;
  logic main_load;
  logic skid_load;

  // Decode transfers
  assign in_push   = in_valid & ~skid_valid_q;
  assign main_free = ~main_valid_q | out_ready;
  assign main_load = main_free & (skid_valid_q | in_push);
  assign skid_load = ~main_free & in_push;

  // Main register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
    end else if (flush) begin
      main_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= main_load;
    end
  end

  always_ff @(posedge clk) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  // Skid register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (flush) begin
      skid_valid_q <= 1'b0;
    end else if (skid_load || main_free) begin
      skid_valid_q <= skid_load;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  // Drive outputs
  assign in_ready  = ~skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
