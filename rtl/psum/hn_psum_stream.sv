// Psum stream layer switch

module hn_psum_stream
  import hn_psum_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic [ENTRIES-1:0] entry_load,
    input  logic               walk_active,
    output logic               start,
    output logic               next_entry,
    output logic               current_entry,
    output logic [ENTRIES-1:0] drained
);

  logic [ENTRIES-1:0] pending_q;
  logic next_q;
  logic current_q;
  logic [ENTRIES-1:0] start_entry;

  // Start each loaded entry once, in load order, after the walk of the one before has ended
  assign start = pending_q[next_q] & ~walk_active;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      start_entry[entry] = start & (next_q == 1'(entry));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (flush) begin
      pending_q <= '0;
    end else if (start || (entry_load != '0)) begin
      pending_q <= (pending_q & ~start_entry) | entry_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= 1'b0;
      current_q <= 1'b0;
    end else if (flush) begin
      next_q <= 1'b0;
      current_q <= 1'b0;
    end else if (start) begin
      next_q <= ~next_q;
      current_q <= next_q;
    end
  end

  // An entry is drained here once it is started and its walk has ended
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      drained[entry] = ~pending_q[entry] & ~(walk_active & (current_q == 1'(entry)));
    end
  end

  assign next_entry = next_q;
  assign current_entry = current_q;

endmodule
