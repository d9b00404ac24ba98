// Buffer error report merge checker

module hn_gbuf_ecc_report_checker
  import hn_pkg::*;
#(
    parameter int SOURCES = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic             [SOURCES-1:0] source_valid,
    input hn_gb_ecc_fault_t [SOURCES-1:0] source_fault,
    input logic                           pending_valid_q,
    input logic                           report_valid,
    input hn_gb_ecc_fault_t               report
);

  // Flagged live words of the last two cycles
  logic [SOURCES-1:0] flagged_q1;
  logic [SOURCES-1:0] flagged_q2;
  hn_gb_ecc_fault_t [SOURCES-1:0] fault_q1;
  hn_gb_ecc_fault_t [SOURCES-1:0] fault_q2;
  logic [1:0] parity_seen;
  logic [1:0] parity_seen_q1;
  logic [1:0] parity_seen_q2;
  logic [1:0] parity_reported_q1;
  logic report_matches;

  always_comb begin
    parity_seen = '0;
    for (int source = 0; source < SOURCES; source++) begin
      parity_seen[source_fault[source].layer_parity] |= source_valid[source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_q1 <= '0;
      flagged_q2 <= '0;
      fault_q1 <= '0;
      fault_q2 <= '0;
      parity_seen_q1 <= '0;
      parity_seen_q2 <= '0;
      parity_reported_q1 <= '0;
    end else begin
      flagged_q1 <= source_valid;
      flagged_q2 <= flagged_q1;
      fault_q1 <= source_fault;
      fault_q2 <= fault_q1;
      parity_seen_q1 <= parity_seen;
      parity_seen_q2 <= parity_seen_q1;
      parity_reported_q1 <= {
        report_valid && report.layer_parity, report_valid && !report.layer_parity
      };
    end
  end

  always_comb begin
    report_matches = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      report_matches |= flagged_q1[source] && (fault_q1[source] == report);
      report_matches |= flagged_q2[source] && (fault_q2[source] == report);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check every report names a word flagged live one or two cycles before
  a_ecc_report_flagged :
  assert property (report_valid |-> report_matches)
  else $error("%m: error report for no flagged live word");

  // Check a flagged live word is reported in the next cycle, by its own report or one of its
  // parity that it merged into, or else in the cycle after
  for (genvar parity = 0; parity < 2; parity++) begin : gen_parity
    a_ecc_report_made :
    assert property (parity_seen_q2[parity] && !parity_reported_q1[parity]
        |-> report_valid && report.layer_parity == 1'(parity))
    else $error("%m: flagged live word of parity %0d not reported", parity);

    c_ecc_report :
    cover property (report_valid && report.layer_parity == 1'(parity));
  end

  c_ecc_both_parities :
  cover property (parity_seen == 2'b11);

  c_ecc_deferred :
  cover property (pending_valid_q);

  c_ecc_merged :
  cover property (!$onehot0(source_valid));

endmodule
