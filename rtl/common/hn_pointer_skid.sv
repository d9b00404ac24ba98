// Two-entry pointer skid buffer

module hn_pointer_skid #(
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

  localparam int Entries = 2;

  logic [Entries-1:0]            entry_valid_q;
  logic [Entries-1:0][WIDTH-1:0] entry_data_q;
  logic                          write_ptr_q;
  logic                          read_ptr_q;

  logic                          in_push;
  logic                          out_pop;

  // Decode transfers. The output ready moves only the read pointer and one valid flag, so a late
  // ready from the far side never reaches the data registers.
  assign in_push = in_valid & in_ready;
  assign out_pop = out_valid & out_ready;

  // Entry flags
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic entry_set;
    logic entry_clear;

    assign entry_set   = in_push & (write_ptr_q == 1'(entry));
    assign entry_clear = out_pop & (read_ptr_q == 1'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (flush) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (entry_set || entry_clear) begin
        entry_valid_q[entry] <= entry_set;
      end
    end

    always_ff @(posedge clk) begin
      if (entry_set) begin
        entry_data_q[entry] <= in_data;
      end
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= 1'b0;
    end else if (flush) begin
      write_ptr_q <= 1'b0;
    end else if (in_push) begin
      write_ptr_q <= ~write_ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= 1'b0;
    end else if (flush) begin
      read_ptr_q <= 1'b0;
    end else if (out_pop) begin
      read_ptr_q <= ~read_ptr_q;
    end
  end

  // Drive outputs
  assign in_ready  = ~entry_valid_q[write_ptr_q];
  assign out_valid = entry_valid_q[read_ptr_q];
  assign out_data  = entry_data_q[read_ptr_q];

endmodule
