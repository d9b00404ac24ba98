// Buffer ECC register checker

// A checker reads only the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module hn_regs_ecc_checker
  import hn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  inject_write,
    input logic             [   AXIL_DATA_W-1:0] inject_next,
    input logic                                  capture_clear,
    input logic                                  count_clear,
    input hn_gb_ecc_event_t                      gbuf_regs_ecc_event,
    input logic                                  gbuf_regs_inject_taken,
    input logic                                  arm_q,
    input logic             [GB_ECC_COUNT_W-1:0] count_q,
    input logic             [   AXIL_DATA_W-1:0] capture_word
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [GB_ECC_COUNT_W-1:0] CountMax = '1;

  logic arm_written;
  logic [GB_ECC_COUNT_W:0] count_expected;

  assign arm_written = inject_write && inject_next[ECC_INJECT_ARM_BIT];
  assign count_expected = {1'b0, count_q} + (GB_ECC_COUNT_W + 1)'(gbuf_regs_ecc_event.corrected);

  // Arm falls only after the buffer took the injection or a write of 0, and a write of 1 wins
  a_arm_falls :
  assert property ($fell(arm_q) |-> $past(gbuf_regs_inject_taken || inject_write))
  else $error("hn_regs: injection disarmed with no take and no write");

  a_arm_rises :
  assert property ($rose(arm_q) |-> $past(arm_written))
  else $error("hn_regs: injection armed without a write");

  a_arm_write_wins :
  assert property (arm_written |=> arm_q)
  else $error("hn_regs: write of arm lost to a take in the same cycle");

  // The count adds the corrected errors of each cycle, saturates and never wraps
  a_count_adds :
  assert property (!count_clear |=> count_q == ($past(
      count_expected[GB_ECC_COUNT_W]
  ) ? CountMax : $past(
      count_expected[GB_ECC_COUNT_W-1:0]
  )))
  else $error("hn_regs: ECC count %0d does not follow its errors", count_q);

  a_count_saturates :
  assert property (count_q == CountMax && !count_clear |=> count_q == CountMax)
  else $error("hn_regs: ECC count left its maximum without a clear");

  a_count_clear_wins :
  assert property (count_clear |=> count_q == '0)
  else $error("hn_regs: ECC count not 0 after a clear");

  // The capture holds while valid, and an error meeting a clear is captured
  a_capture_held :
  assert property (capture_word[ECC_CAPTURE_VALID_BIT] && !capture_clear |=> $stable(capture_word))
  else $error("hn_regs: ECC capture changed while valid");

  a_capture_takes :
  assert property ((!capture_word[ECC_CAPTURE_VALID_BIT] || capture_clear) &&
                   gbuf_regs_ecc_event.detected |=>
                   capture_word[ECC_CAPTURE_VALID_BIT] &&
                   (capture_word[ECC_CAPTURE_UNCORRECTABLE_BIT] == $past(
      gbuf_regs_ecc_event.capture_uncorrectable
  )) && (capture_word[ECC_CAPTURE_ROW_LSB+:GB_ROW_W] == $past(
      gbuf_regs_ecc_event.location.row
  )) && (capture_word[ECC_CAPTURE_BANK_LSB+:GB_BANK_W] == $past(
      gbuf_regs_ecc_event.location.bank
  )) && (capture_word[ECC_CAPTURE_SYNDROME_LSB+:GB_CHECK_W] == $past(
      gbuf_regs_ecc_event.syndrome
  )))
  else $error("hn_regs: ECC capture missed the first error");

  c_count_saturated :
  cover property (count_q == CountMax && gbuf_regs_ecc_event.corrected != '0);

  c_capture_held :
  cover property (capture_word[ECC_CAPTURE_VALID_BIT] && gbuf_regs_ecc_event.detected &&
                  !capture_clear);

  c_capture_clear_meets_error :
  cover property (capture_clear && gbuf_regs_ecc_event.detected);

  c_count_clear_meets_error :
  cover property (count_clear && gbuf_regs_ecc_event.corrected != '0);

  c_take_meets_write :
  cover property (inject_write && gbuf_regs_inject_taken);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
