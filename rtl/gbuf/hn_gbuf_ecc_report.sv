// Buffer error report merge

module hn_gbuf_ecc_report
  import hn_pkg::*;
#(
    parameter int SOURCES = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic             [SOURCES-1:0] source_valid,
    input  hn_gb_ecc_fault_t [SOURCES-1:0] source_fault,
    output logic                           report_valid,
    output hn_gb_ecc_fault_t               report
);

  logic [1:0] hit;
  hn_gb_location_t [1:0] hit_location;
  logic report_next_valid;
  hn_gb_ecc_fault_t report_next;
  logic defer_parity;
  logic defer_valid;
  logic pending_valid_q;
  hn_gb_ecc_fault_t pending_q;

  // Find the flagged words of each layer parity, lowest source first
  always_comb begin
    hit = '0;
    hit_location = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (source_valid[source]) begin
        hit[source_fault[source].layer_parity] = 1'b1;
        hit_location[source_fault[source].layer_parity] = source_fault[source].location;
      end
    end
  end

  // Report one word a cycle. The sources may work on both layers at once, so a word of the other
  // parity waits a cycle rather than being dropped, while further words of the reported parity are
  // merged into its report because that layer faults either way.
  always_comb begin
    report_next_valid = pending_valid_q | (hit != '0);
    if (pending_valid_q) begin
      report_next = pending_q;
    end else begin
      report_next.layer_parity = ~hit[0];
      report_next.location = hit[0] ? hit_location[0] : hit_location[1];
    end
    defer_parity = ~report_next.layer_parity;
    defer_valid  = hit[defer_parity];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      report_valid    <= 1'b0;
    end else begin
      pending_valid_q <= defer_valid;
      report_valid    <= report_next_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (defer_valid) begin
      pending_q.layer_parity <= defer_parity;
      pending_q.location <= hit_location[defer_parity];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report <= '0;
    end else if (report_next_valid) begin
      report <= report_next;
    end
  end

endmodule
