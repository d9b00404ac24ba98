// Global buffer

module hn_gbuf
  import hn_pkg::*;
#(
    parameter int PORTS = 22
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic       [   PORTS-1:0]             port_req_valid,
    output logic       [   PORTS-1:0]             port_req_ready,
    input  hn_gb_req_t [   PORTS-1:0]             port_req,
    output logic       [   PORTS-1:0]             port_rsp_valid,
    output logic       [   PORTS-1:0][WORD_W-1:0] port_rsp_data,
    input  logic       [GB_BANKS-1:0]             power_gbuf_sleep_req,
    output logic       [GB_BANKS-1:0]             gbuf_power_awake,
    output logic       [GB_BANKS-1:0]             gbuf_power_bank_demand,
    output logic       [ GB_BANK_W:0]             gbuf_regs_access_count
);

  // Bank side of the request pipeline
  typedef struct packed {
    logic write;
    logic [GB_ROW_W-1:0] base_row;
    logic [GB_ROW_W-1:0] offset;
    logic [WORD_W-1:0] wdata;
  } bank_req_t;

  hn_region_t      [   PORTS-1:0]               port_region;
  hn_gb_location_t [   PORTS-1:0]               port_location;
  logic            [GB_BANKS-1:0][   PORTS-1:0] bank_port_request;
  logic            [GB_BANKS-1:0][   PORTS-1:0] bank_port_grant;
  logic                                         active_q;
  logic            [GB_BANKS-1:0]               bank_open;
  logic            [GB_BANKS-1:0]               bank_granted;
  logic            [GB_BANKS-1:0][   PORTS-1:0] bank_read_select;

  bank_req_t       [   PORTS-1:0]               port_capture;
  bank_req_t       [   PORTS-1:0]               port_req_q1;
  logic            [GB_BANKS-1:0][   PORTS-1:0] bank_grant_q1;
  logic            [GB_BANKS-1:0]               bank_req_valid_q1;
  bank_req_t       [GB_BANKS-1:0]               bank_req_q1;
  logic            [GB_BANKS-1:0][GB_ROW_W-1:0] bank_row_q1;
  logic            [GB_BANKS-1:0][   PORTS-1:0] bank_select_q1;
  logic            [GB_BANKS-1:0][   PORTS-1:0] bank_select_q2;
  logic            [GB_BANKS-1:0][   PORTS-1:0] bank_select_q3;

  logic            [GB_BANKS-1:0]               bank_rdata_valid;
  logic            [GB_BANKS-1:0][  WORD_W-1:0] bank_rdata;
  // The acknowledge is only watched by the checker, because awake alone gates access
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [GB_BANKS-1:0]               bank_sleep_ack;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [GB_BANKS-1:0]               bank_awake;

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

  // Grant nothing until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Grant only banks that stay awake through the next cycle, so no access meets a sleeping macro
  assign bank_open = active_q ? bank_awake & ~power_gbuf_sleep_req : '0;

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
      bank_req_valid_q1 <= '0;
    end else begin
      bank_req_valid_q1 <= bank_granted;
    end
  end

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

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank_grant
    always_ff @(posedge clk) begin
      if (bank_granted[bank]) begin
        bank_grant_q1[bank] <= bank_port_grant[bank];
      end
    end
  end

  // Select the granted request per bank with a one-hot AND-OR
  always_comb begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      bank_req_q1[bank] = '0;
      for (int port = 0; port < PORTS; port++) begin
        bank_req_q1[bank].write |= bank_grant_q1[bank][port] & port_req_q1[port].write;
        bank_req_q1[bank].base_row |= port_req_q1[port].base_row
            & {GB_ROW_W{bank_grant_q1[bank][port]}};
        bank_req_q1[bank].offset |= port_req_q1[port].offset & {GB_ROW_W{bank_grant_q1[bank][port]}};
        bank_req_q1[bank].wdata |= port_req_q1[port].wdata & {WORD_W{bank_grant_q1[bank][port]}};
      end
    end
  end

  // Form the bank row
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank_row
    assign bank_row_q1[bank] = bank_req_q1[bank].base_row + bank_req_q1[bank].offset;
  end

  // Carry the reading port alongside the macro latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_select_q1 <= '0;
      bank_select_q2 <= '0;
      bank_select_q3 <= '0;
    end else begin
      bank_select_q1 <= bank_read_select;
      bank_select_q2 <= bank_select_q1;
      bank_select_q3 <= bank_select_q2;
    end
  end

  // Banks
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank
    hn_sram_sp #(
        .ROWS (GB_ROWS),
        .WIDTH(WORD_W)
    ) u_sram (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (bank_req_valid_q1[bank]),
        .write      (bank_req_q1[bank].write),
        .addr       (bank_row_q1[bank]),
        .wdata      (bank_req_q1[bank].wdata),
        .rdata_valid(bank_rdata_valid[bank]),
        .rdata      (bank_rdata[bank]),
        .sleep_req  (power_gbuf_sleep_req[bank]),
        .sleep_ack  (bank_sleep_ack[bank]),
        .awake      (bank_awake[bank])
    );
  end

  // Return read data to its port
  always_comb begin
    port_rsp_valid = '0;
    port_rsp_data  = '0;
    for (int port = 0; port < PORTS; port++) begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        port_rsp_valid[port] |= bank_select_q3[bank][port] & bank_rdata_valid[bank];
        port_rsp_data[port] |= bank_rdata[bank] & {WORD_W{bank_select_q3[bank][port]}};
      end
    end
  end

  // Report power and activity
  assign gbuf_power_awake = bank_awake;

  // Register demand and activity, which only feed the power manager and the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbuf_power_bank_demand <= '0;
    end else begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        gbuf_power_bank_demand[bank] <= |bank_port_request[bank];
      end
    end
  end

  always_comb begin
    gbuf_regs_access_count = '0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      gbuf_regs_access_count += (GB_BANK_W + 1)'(bank_req_valid_q1[bank]);
    end
  end

endmodule
