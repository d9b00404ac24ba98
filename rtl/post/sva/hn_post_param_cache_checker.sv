// Post-processing parameter cache checker

module hn_post_param_cache_checker
  import hn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   fill_start,
    input logic                   fill_active,
    input logic                   fill_cancel_q,
    input logic                   fill_parity_q,
    input logic                   receive_last,
    input logic             [1:0] layer_release,
    input logic                   rsp_valid,
    input logic                   rsp_error,
    input hn_gb_location_t        rsp_location,
    input logic                   ecc_valid,
    input hn_gb_ecc_fault_t       ecc_fault
);

  // Follow the flagged words of the fill in progress
  logic flagged_q;
  hn_gb_location_t first_location_q;
  logic fill_end;
  logic fill_end_live;
  logic fill_flagged;
  hn_gb_location_t fill_location;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_q <= 1'b0;
      first_location_q <= '0;
    end else if (flush || fill_start) begin
      flagged_q <= 1'b0;
    end else if (fill_active && rsp_valid && rsp_error && !flagged_q) begin
      flagged_q <= 1'b1;
      first_location_q <= rsp_location;
    end
  end

  assign fill_end = fill_active && rsp_valid && receive_last;
  assign fill_end_live = fill_end && !fill_cancel_q && !layer_release[fill_parity_q] && !flush;
  assign fill_flagged = flagged_q || (rsp_valid && rsp_error);
  assign fill_location = flagged_q ? first_location_q : rsp_location;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check a fill reports exactly when it ends for a live layer with a flagged word, and names the
  // first flagged word and the fill's layer
  a_ecc_fill_live :
  assert property (ecc_valid == (fill_end_live && fill_flagged))
  else
    $error(
        "hn_post_param_cache: error report %0d at a fill end whose report is due %0d",
        ecc_valid,
        fill_end_live && fill_flagged
    );

  a_ecc_fault :
  assert property (ecc_valid |-> ecc_fault.location == fill_location
      && ecc_fault.layer_parity == fill_parity_q)
  else $error("hn_post_param_cache: error report does not name the fill's first flagged word");

  c_ecc_fill_live :
  cover property (ecc_valid);

  c_ecc_fill_cancelled :
  cover property (fill_active && fill_cancel_q && rsp_valid && rsp_error);

  c_ecc_cancelled_at_end :
  cover property (fill_end && fill_cancel_q && fill_flagged);

endmodule
