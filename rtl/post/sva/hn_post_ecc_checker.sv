// Post-processing error report checker

module hn_post_ecc_checker
  import hn_pkg::*;
#(
    parameter int ROWS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic             [ROWS-1:0] row_ecc_valid,
    input hn_gb_ecc_fault_t [ROWS-1:0] row_ecc_fault,
    input logic                        ecc_pending_valid_q,
    input logic                        report_valid,
    input hn_gb_ecc_fault_t            report
);

  // Flagged live words of the last two cycles
  logic [ROWS-1:0] flagged_q1;
  logic [ROWS-1:0] flagged_q2;
  hn_gb_ecc_fault_t [ROWS-1:0] fault_q1;
  hn_gb_ecc_fault_t [ROWS-1:0] fault_q2;
  logic [1:0] parity_seen;
  logic [1:0] parity_seen_q1;
  logic [1:0] parity_seen_q2;
  logic [1:0] parity_reported_q1;
  logic report_matches;

  always_comb begin
    parity_seen = '0;
    for (int row = 0; row < ROWS; row++) begin
      parity_seen[row_ecc_fault[row].layer_parity] |= row_ecc_valid[row];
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
      flagged_q1 <= row_ecc_valid;
      flagged_q2 <= flagged_q1;
      fault_q1 <= row_ecc_fault;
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
    for (int row = 0; row < ROWS; row++) begin
      report_matches |= flagged_q1[row] && (fault_q1[row] == report);
      report_matches |= flagged_q2[row] && (fault_q2[row] == report);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check every report names a word flagged live one or two cycles before
  a_ecc_report_flagged :
  assert property (report_valid |-> report_matches)
  else $error("hn_post: error report for no flagged live word");

  // Check a flagged live word is reported in the next cycle, by its own report or one of its
  // parity that it merged into, or else in the cycle after
  for (genvar parity = 0; parity < 2; parity++) begin : gen_parity
    a_ecc_report_made :
    assert property (parity_seen_q2[parity] && !parity_reported_q1[parity]
        |-> report_valid && report.layer_parity == 1'(parity))
    else $error("hn_post: flagged live word of parity %0d not reported", parity);

    c_ecc_report :
    cover property (report_valid && report.layer_parity == 1'(parity));
  end

  c_ecc_both_parities :
  cover property (parity_seen == 2'b11);

  c_ecc_deferred :
  cover property (ecc_pending_valid_q);

  c_ecc_merged :
  cover property (!$onehot0(row_ecc_valid));

endmodule
