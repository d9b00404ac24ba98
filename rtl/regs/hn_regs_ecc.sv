// Buffer ECC registers

module hn_regs_ecc
  import hn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes, accepted this cycle
    input logic                   ctrl_write,
    input logic                   clear_write,
    input logic                   inject_write,
    input logic [AXIL_DATA_W-1:0] write_data,
    input logic [AXIL_DATA_W-1:0] write_mask,

    // Global buffer
    input  hn_gb_ecc_event_t gbuf_regs_ecc_event,
    input  logic             gbuf_regs_inject_taken,
    output logic             regs_gbuf_ecc_enable,
    output logic             regs_gbuf_inject_valid,
    output hn_gb_inject_t    regs_gbuf_inject,

    // Read values and interrupt causes
    output logic [AXIL_DATA_W-1:0] ctrl_word,
    output logic [AXIL_DATA_W-1:0] capture_word,
    output logic [AXIL_DATA_W-1:0] count_word,
    output logic [AXIL_DATA_W-1:0] inject_word,
    output logic                   irq_corrected,
    output logic                   irq_uncorrectable
);

  localparam int DataWidth = AXIL_DATA_W;
  localparam logic [GB_ECC_COUNT_W-1:0] CountMax = '1;

  typedef struct packed {
    logic valid;
    logic uncorrectable;
    hn_gb_location_t location;
    logic [GB_CHECK_W-1:0] syndrome;
  } capture_t;

  logic enable_q;
  capture_t capture_q;
  logic [GB_ECC_COUNT_W-1:0] count_q;
  logic arm_q;
  hn_gb_inject_t inject_q;

  logic capture_clear;
  logic count_clear;
  logic capture_take;
  logic [GB_ECC_COUNT_W:0] count_sum;
  logic [DataWidth-1:0] ctrl_next;
  logic [DataWidth-1:0] inject_next;
  logic [DataWidth-1:0] write_data_masked;

  // Merge writes under the byte strobes
  assign write_data_masked = write_data & write_mask;
  assign ctrl_next = (ctrl_word & ~write_mask) | write_data_masked;
  assign inject_next = (inject_word & ~write_mask) | write_data_masked;

  // Enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else if (ctrl_write) begin
      enable_q <= ctrl_next[ECC_CTRL_ENABLE_BIT];
    end
  end

  // Capture the first error: a new error wins over a clear in the same cycle
  assign capture_clear = clear_write && write_data_masked[ECC_CLEAR_CAPTURE_BIT];
  assign capture_take  = gbuf_regs_ecc_event.detected && (!capture_q.valid || capture_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
    end else if (capture_take) begin
      capture_q <= '{
          valid: 1'b1,
          uncorrectable: gbuf_regs_ecc_event.capture_uncorrectable,
          location: gbuf_regs_ecc_event.location,
          syndrome: gbuf_regs_ecc_event.syndrome
      };
    end else if (capture_clear) begin
      capture_q <= '0;
    end
  end

  // Count corrected errors, saturating: a clear wins over the errors of its cycle
  assign count_clear = clear_write && write_data_masked[ECC_CLEAR_COUNT_BIT];
  assign count_sum   = {1'b0, count_q} + (GB_ECC_COUNT_W + 1)'(gbuf_regs_ecc_event.corrected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_clear) begin
      count_q <= '0;
    end else if (gbuf_regs_ecc_event.corrected != '0) begin
      count_q <= count_sum[GB_ECC_COUNT_W] ? CountMax : count_sum[GB_ECC_COUNT_W-1:0];
    end
  end

  // Injection: a write wins over the buffer taking the previous arming in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
    end else if (inject_write) begin
      arm_q <= inject_next[ECC_INJECT_ARM_BIT];
    end else if (gbuf_regs_inject_taken) begin
      arm_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q <= '0;
    end else if (inject_write) begin
      inject_q <= '{
          bank: inject_next[ECC_INJECT_BANK_LSB+:GB_BANK_W],
          bit0: inject_next[ECC_INJECT_BIT0_LSB+:GB_CODE_BIT_W],
          second: inject_next[ECC_INJECT_SECOND_BIT],
          bit1: inject_next[ECC_INJECT_BIT1_LSB+:GB_CODE_BIT_W]
      };
    end
  end

  // Buffer controls and interrupt causes
  assign regs_gbuf_ecc_enable = enable_q;
  assign regs_gbuf_inject_valid = arm_q;
  assign regs_gbuf_inject = inject_q;
  assign irq_corrected = (gbuf_regs_ecc_event.corrected != '0);
  assign irq_uncorrectable = gbuf_regs_ecc_event.any_uncorrectable;

  // Read values
  always_comb begin
    ctrl_word = '0;
    ctrl_word[ECC_CTRL_ENABLE_BIT] = enable_q;
    capture_word = '0;
    capture_word[ECC_CAPTURE_VALID_BIT] = capture_q.valid;
    capture_word[ECC_CAPTURE_UNCORRECTABLE_BIT] = capture_q.uncorrectable;
    capture_word[ECC_CAPTURE_BANK_LSB+:GB_BANK_W] = capture_q.location.bank;
    capture_word[ECC_CAPTURE_ROW_LSB+:GB_ROW_W] = capture_q.location.row;
    capture_word[ECC_CAPTURE_SYNDROME_LSB+:GB_CHECK_W] = capture_q.syndrome;
    count_word = DataWidth'(count_q);
    inject_word = '0;
    inject_word[ECC_INJECT_ARM_BIT] = arm_q;
    inject_word[ECC_INJECT_BANK_LSB+:GB_BANK_W] = inject_q.bank;
    inject_word[ECC_INJECT_BIT0_LSB+:GB_CODE_BIT_W] = inject_q.bit0;
    inject_word[ECC_INJECT_SECOND_BIT] = inject_q.second;
    inject_word[ECC_INJECT_BIT1_LSB+:GB_CODE_BIT_W] = inject_q.bit1;
  end

  // Bits outside the fields ignore writes
  logic unused_bits;
  assign unused_bits = ^{
    ctrl_next[DataWidth-1:ECC_CTRL_ENABLE_BIT+1],
    inject_next[ECC_INJECT_BANK_LSB-1:ECC_INJECT_ARM_BIT+1],
    inject_next[ECC_INJECT_BIT0_LSB-1:ECC_INJECT_BANK_LSB+GB_BANK_W],
    inject_next[DataWidth-1:ECC_INJECT_BIT1_LSB+GB_CODE_BIT_W],
    write_data_masked[DataWidth-1:ECC_CLEAR_COUNT_BIT+1]
  };

endmodule
