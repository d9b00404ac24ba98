// Global buffer

module hn_gbuf
  import hn_pkg::*;
#(
    parameter int PORTS = 22
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic             [   PORTS-1:0]             port_req_valid,
    output logic             [   PORTS-1:0]             port_req_ready,
    input  hn_gb_req_t       [   PORTS-1:0]             port_req,
    output logic             [   PORTS-1:0]             port_rsp_valid,
    output logic             [   PORTS-1:0][WORD_W-1:0] port_rsp_data,
    output logic             [   PORTS-1:0]             port_rsp_error,
    output hn_gb_location_t  [   PORTS-1:0]             port_rsp_location,
    input  logic             [GB_BANKS-1:0]             power_gbuf_sleep_req,
    output logic             [GB_BANKS-1:0]             gbuf_power_awake,
    output logic             [GB_BANKS-1:0]             gbuf_power_bank_demand,
    output logic             [ GB_BANK_W:0]             gbuf_regs_access_count,
    input  logic                                        regs_gbuf_ecc_enable,
    input  logic                                        regs_gbuf_inject_valid,
    input  hn_gb_inject_t                               regs_gbuf_inject,
    output logic                                        gbuf_regs_inject_taken,
    output hn_gb_ecc_event_t                            gbuf_regs_ecc_event,
    output logic                                        gbuf_regs_clearing
);

  localparam logic [GB_ROW_W-1:0] ClearLast = GB_ROW_W'(GB_CLEAR_CYCLES - 1);

  // Bank side of the request pipeline
  typedef struct packed {
    logic write;
    logic [GB_ROW_W-1:0] base_row;
    logic [GB_ROW_W-1:0] offset;
    logic [WORD_W-1:0] wdata;
  } bank_req_t;

  hn_region_t       [    PORTS-1:0]                 port_region;
  hn_gb_location_t  [    PORTS-1:0]                 port_location;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_port_request;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_port_grant;
  logic             [ GB_BANKS-1:0]                 bank_open;
  logic             [ GB_BANKS-1:0]                 bank_granted;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_read_select;

  logic                                             clearing_q;
  logic             [ GB_ROW_W-1:0]                 clear_row_q;
  logic                                             clear_write;

  bank_req_t        [    PORTS-1:0]                 port_capture;
  bank_req_t        [    PORTS-1:0]                 port_req_q1;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_grant_q1;
  logic             [ GB_BANKS-1:0]                 bank_port_valid_q1;
  logic             [ GB_BANKS-1:0]                 bank_req_valid_q1;
  bank_req_t        [ GB_BANKS-1:0]                 bank_req_q1;
  logic             [ GB_BANKS-1:0]                 bank_write_q1;
  logic             [ GB_BANKS-1:0]                 bank_port_write_q1;
  logic             [ GB_BANKS-1:0]                 bank_read_q1;
  logic             [ GB_BANKS-1:0][  GB_ROW_W-1:0] bank_row_q1;
  logic             [ GB_BANKS-1:0][GB_CHECK_W-1:0] bank_check_q1;
  logic             [ GB_BANKS-1:0][ GB_CODE_W-1:0] bank_code_q1;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_select_q1;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_select_q2;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_select_q3;
  logic             [ GB_BANKS-1:0][     PORTS-1:0] bank_select_q4;
  logic             [ GB_BANKS-1:0]                 bank_read_q2;
  logic             [ GB_BANKS-1:0][  GB_ROW_W-1:0] bank_row_q2;
  logic             [ GB_BANKS-1:0][  GB_ROW_W-1:0] bank_row_q3;

  logic                                             ecc_enable_q;
  logic                                             inject_armed_q;
  logic                                             inject_spent_q;
  hn_gb_inject_t                                    inject_q;
  logic             [GB_CODE_W-1:0]                 inject_mask;
  logic             [ GB_BANKS-1:0]                 inject_take;

  logic             [ GB_BANKS-1:0]                 bank_rdata_valid;
  logic             [ GB_BANKS-1:0][ GB_CODE_W-1:0] bank_rdata;
  logic             [ GB_BANKS-1:0][    WORD_W-1:0] bank_decoded;
  logic             [ GB_BANKS-1:0][GB_CHECK_W-1:0] bank_syndrome;
  logic             [ GB_BANKS-1:0]                 bank_corrected;
  logic             [ GB_BANKS-1:0]                 bank_uncorrectable;
  logic             [ GB_BANKS-1:0]                 bank_valid_q4;
  logic             [ GB_BANKS-1:0][    WORD_W-1:0] bank_data_q4;
  logic             [ GB_BANKS-1:0]                 bank_corrected_q4;
  logic             [ GB_BANKS-1:0]                 bank_uncorrectable_q4;
  logic             [ GB_BANKS-1:0][GB_CHECK_W-1:0] bank_syndrome_q4;
  logic             [ GB_BANKS-1:0][  GB_ROW_W-1:0] bank_row_q4;
  logic             [ GB_BANKS-1:0]                 bank_error_q4;
  hn_gb_ecc_event_t                                 ecc_event;

  // The acknowledge is only watched by the checker, because awake alone gates access
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [ GB_BANKS-1:0]                 bank_sleep_ack;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [ GB_BANKS-1:0]                 bank_awake;

  // Locate every port request relative to its base row, which is added after the bank register
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_region[port] = port_req[port].region;
      port_region[port].base_row = '0;
      port_location[port] = region_locate(port_region[port], port_req[port].index);
    end
  end

  // Gather requests per bank
  always_comb begin
    bank_port_request = '0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int port = 0; port < PORTS; port++) begin
        bank_port_request[bank][port] = port_req_valid[port]
            && (port_location[port].bank == GB_BANK_W'(bank));
      end
    end
  end

  // Clear every row of every bank after reset, writing in the cycle of the decision. The wrapper
  // leaves its awake state only a cycle after a sleep request, so a row written while every bank is
  // awake never meets a sleeping macro. With the demand held high below, the power manager asks no
  // bank to sleep and the clear takes GB_CLEAR_CYCLES.
  assign clear_write = clearing_q & (&bank_awake);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
    end else if (clear_write) begin
      clearing_q  <= (clear_row_q != ClearLast);
      clear_row_q <= clear_row_q + 1'b1;
    end
  end

  assign gbuf_regs_clearing = clearing_q;

  // Grant only banks that stay awake through the next cycle, so no access meets a sleeping macro
  assign bank_open = clearing_q ? '0 : bank_awake & ~power_gbuf_sleep_req;

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_arb
    logic [PORTS-1:0] arb_req;

    assign arb_req = bank_open[bank] ? bank_port_request[bank] : '0;

    hn_rr_arb #(
        .N(PORTS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (arb_req),
        .advance(1'b1),
        .grant  (bank_port_grant[bank])
    );

    // Take the enable from the requests, because a grant follows any request
    assign bank_granted[bank] = |arb_req;
  end

  // Accept granted ports
  always_comb begin
    port_req_ready = '0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      port_req_ready |= bank_port_grant[bank];
    end
  end

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_read_select
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign bank_read_select[bank][port] = bank_port_grant[bank][port] & ~port_req[port].write;
    end
  end

  // Register the bank requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_port_valid_q1 <= '0;
    end else begin
      bank_port_valid_q1 <= bank_granted;
    end
  end

  assign bank_req_valid_q1 = bank_port_valid_q1 | {GB_BANKS{clear_write}};

  // Capture every valid request and each bank's grant, and select a cycle later. The grant then
  // reaches only flop enables in its own cycle, never the wide data select.
  for (genvar port = 0; port < PORTS; port++) begin : g_port_req
    assign port_capture[port].write = port_req[port].write;
    assign port_capture[port].base_row = port_req[port].region.base_row;
    assign port_capture[port].offset = port_location[port].row;
    assign port_capture[port].wdata = port_req[port].wdata;

    always_ff @(posedge clk) begin
      if (port_req_valid[port]) begin
        port_req_q1[port] <= port_capture[port];
      end
    end
  end

  // Hold the grant empty from reset to the end of the clear, so the select below gives a zero word
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank_grant
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_grant_q1[bank] <= '0;
      end else if (bank_granted[bank] || clearing_q) begin
        bank_grant_q1[bank] <= bank_port_grant[bank];
      end
    end
  end

  // Select the granted request per bank with a one-hot AND-OR, the clear row entering as one more term
  always_comb begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      bank_req_q1[bank] = '0;
      bank_req_q1[bank].offset = clear_row_q & {GB_ROW_W{clear_write}};
      for (int port = 0; port < PORTS; port++) begin
        bank_req_q1[bank].write |= bank_grant_q1[bank][port] & port_req_q1[port].write;
        bank_req_q1[bank].base_row |= port_req_q1[port].base_row
            & {GB_ROW_W{bank_grant_q1[bank][port]}};
        bank_req_q1[bank].offset |= port_req_q1[port].offset & {GB_ROW_W{bank_grant_q1[bank][port]}};
        bank_req_q1[bank].wdata |= port_req_q1[port].wdata & {WORD_W{bank_grant_q1[bank][port]}};
      end
    end
  end

  // Form the bank row and the kind of access
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank_row
    assign bank_row_q1[bank] = bank_req_q1[bank].base_row + bank_req_q1[bank].offset;
    assign bank_write_q1[bank] = bank_req_q1[bank].write | clear_write;
    assign bank_port_write_q1[bank] = bank_port_valid_q1[bank] & bank_req_q1[bank].write;
    assign bank_read_q1[bank] = bank_port_valid_q1[bank] & ~bank_req_q1[bank].write;
  end

  // Hold the injection registers locally, so that the register file drives only flops here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_enable_q   <= 1'b1;
      inject_armed_q <= 1'b0;
      inject_q       <= '0;
    end else begin
      ecc_enable_q   <= regs_gbuf_ecc_enable;
      inject_armed_q <= regs_gbuf_inject_valid;
      inject_q       <= regs_gbuf_inject;
    end
  end

  // Decode the injected positions; one above the last stored bit flips nothing
  always_comb begin
    for (int position = 0; position < GB_CODE_W; position++) begin
      inject_mask[position] = (inject_q.bit0 == GB_CODE_BIT_W'(position))
          ^ (inject_q.second && (inject_q.bit1 == GB_CODE_BIT_W'(position)));
    end
  end

  // Take the armed injection at the first port write to its bank. The register file drops the arm
  // a cycle or two after the taken pulse, so a spent arming is held off until the arm reads low.
  always_comb begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      inject_take[bank] = inject_armed_q && !inject_spent_q && bank_port_write_q1[bank]
          && (inject_q.bank == GB_BANK_W'(bank));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_spent_q <= 1'b0;
      gbuf_regs_inject_taken <= 1'b0;
    end else begin
      if (inject_take != '0) begin
        inject_spent_q <= 1'b1;
      end else if (!inject_armed_q) begin
        inject_spent_q <= 1'b0;
      end
      gbuf_regs_inject_taken <= (inject_take != '0);
    end
  end

  // Encode at the bank write port, in the cycle of the macro write
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_encode
    hn_gbuf_ecc_encode u_encode (
        .data (bank_req_q1[bank].wdata),
        .check(bank_check_q1[bank])
    );

    assign bank_code_q1[bank] = {bank_check_q1[bank], bank_req_q1[bank].wdata}
        ^ (inject_mask & {GB_CODE_W{inject_take[bank]}});
  end

  // Carry the reading port and the row alongside the macro and decode latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_select_q1 <= '0;
      bank_select_q2 <= '0;
      bank_select_q3 <= '0;
      bank_select_q4 <= '0;
      bank_read_q2   <= '0;
    end else begin
      bank_select_q1 <= bank_read_select;
      bank_select_q2 <= bank_select_q1;
      bank_select_q3 <= bank_select_q2;
      bank_select_q4 <= bank_select_q3;
      bank_read_q2   <= bank_read_q1;
    end
  end

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_read_row
    always_ff @(posedge clk) begin
      if (bank_read_q1[bank]) begin
        bank_row_q2[bank] <= bank_row_q1[bank];
      end
      if (bank_read_q2[bank]) begin
        bank_row_q3[bank] <= bank_row_q2[bank];
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank
    hn_sram_sp #(
        .ROWS (GB_ROWS),
        .WIDTH(GB_CODE_W)
    ) u_sram (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (bank_req_valid_q1[bank]),
        .write      (bank_write_q1[bank]),
        .addr       (bank_row_q1[bank]),
        .wdata      (bank_code_q1[bank]),
        .rdata_valid(bank_rdata_valid[bank]),
        .rdata      (bank_rdata[bank]),
        .sleep_req  (power_gbuf_sleep_req[bank]),
        .sleep_ack  (bank_sleep_ack[bank]),
        .awake      (bank_awake[bank])
    );
  end

  // Decode each word read in a stage of its own
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_decode
    hn_gbuf_ecc_decode u_decode (
        .code         (bank_rdata[bank]),
        .data         (bank_decoded[bank]),
        .syndrome     (bank_syndrome[bank]),
        .corrected    (bank_corrected[bank]),
        .uncorrectable(bank_uncorrectable[bank])
    );

    always_ff @(posedge clk) begin
      if (bank_rdata_valid[bank]) begin
        bank_data_q4[bank] <= ecc_enable_q ? bank_decoded[bank] : bank_rdata[bank][WORD_W-1:0];
        bank_corrected_q4[bank] <= ecc_enable_q & bank_corrected[bank];
        bank_uncorrectable_q4[bank] <= ecc_enable_q & bank_uncorrectable[bank];
        bank_syndrome_q4[bank] <= bank_syndrome[bank];
        bank_row_q4[bank] <= bank_row_q3[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q4 <= '0;
    end else begin
      bank_valid_q4 <= bank_rdata_valid;
    end
  end

  // Return read data to its port
  always_comb begin
    port_rsp_valid = '0;
    port_rsp_data = '0;
    port_rsp_error = '0;
    port_rsp_location = '0;
    for (int port = 0; port < PORTS; port++) begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        port_rsp_valid[port] |= bank_select_q4[bank][port] & bank_valid_q4[bank];
        port_rsp_data[port] |= bank_data_q4[bank] & {WORD_W{bank_select_q4[bank][port]}};
        port_rsp_error[port] |= bank_select_q4[bank][port] & bank_uncorrectable_q4[bank];
        port_rsp_location[port].bank |= GB_BANK_W'(bank) & {GB_BANK_W{bank_select_q4[bank][port]}};
        port_rsp_location[port].row |= bank_row_q4[bank] & {GB_ROW_W{bank_select_q4[bank][port]}};
      end
    end
  end

  // Count the errors of the cycle and capture the lowest bank with one
  always_comb begin
    bank_error_q4 = bank_valid_q4 & (bank_corrected_q4 | bank_uncorrectable_q4);
    ecc_event = '0;
    ecc_event.detected = |bank_error_q4;
    for (int bank = GB_BANKS - 1; bank >= 0; bank--) begin
      ecc_event.corrected += (GB_BANK_W + 1)'(bank_valid_q4[bank] & bank_corrected_q4[bank]);
      ecc_event.any_uncorrectable |= bank_valid_q4[bank] & bank_uncorrectable_q4[bank];
      if (bank_error_q4[bank]) begin
        ecc_event.capture_uncorrectable = bank_uncorrectable_q4[bank];
        ecc_event.location.bank = GB_BANK_W'(bank);
        ecc_event.location.row = bank_row_q4[bank];
        ecc_event.syndrome = bank_syndrome_q4[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbuf_regs_ecc_event <= '0;
    end else begin
      gbuf_regs_ecc_event <= ecc_event;
    end
  end

  // Report power and activity
  assign gbuf_power_awake = bank_awake;

  // Register demand and activity, which only feed the power manager and the counters. Every bank is
  // in demand while the clear runs, so the power manager sleeps none of them until it ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbuf_power_bank_demand <= '1;
    end else begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        gbuf_power_bank_demand[bank] <= clearing_q | (|bank_port_request[bank]);
      end
    end
  end

  always_comb begin
    gbuf_regs_access_count = '0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      gbuf_regs_access_count += (GB_BANK_W + 1)'(bank_port_valid_q1[bank]);
    end
  end

endmodule
