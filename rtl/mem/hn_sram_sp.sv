// Single-port SRAM wrapper with sleep handshake

module hn_sram_sp #(
    parameter int ROWS  = 2048,
    parameter int WIDTH = 64
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    req,
    input  logic                    write,
    input  logic [$clog2(ROWS)-1:0] addr,
    input  logic [       WIDTH-1:0] wdata,
    output logic                    rdata_valid,
    output logic [       WIDTH-1:0] rdata,
    input  logic                    sleep_req,
    output logic                    sleep_ack,
    output logic                    awake
);

  localparam int MacroRows = 2048;
  localparam int MacroBits = 39;
  localparam int MacroAddrWidth = 11;
  localparam int Columns = (WIDTH + MacroBits - 1) / MacroBits;
  localparam int PaddedWidth = Columns * MacroBits;

  // Sleep handshake, with the macro's power-down and wake latency modelled here because the macro
  // has no sleep pins. Awake falls one cycle after sleep_req is first high and sleep_ack rises two
  // cycles later, so a read issued in the last awake cycle still completes. Awake rises five cycles
  // after sleep_req is first low. A started entry or wake always completes before the wrapper
  // follows a new level of sleep_req.
  localparam int EnterCycles = 2;
  localparam int WakeCycles = 4;
  localparam int TimerWidth = 3;

  if (ROWS < 2 || ROWS > MacroRows) begin : gen_rows_check
    $error("hn_sram_sp supports 2 to 2048 rows");
  end

  typedef enum logic [1:0] {
    PowerAwake,
    PowerEntering,
    PowerAsleep,
    PowerWaking
  } power_state_e;

  power_state_e power_state_q;
  power_state_e power_state_next;
  logic [TimerWidth-1:0] power_timer_q;
  logic [TimerWidth-1:0] power_timer_next;
  logic power_update;

  logic macro_enable;
  logic macro_write;
  logic [MacroAddrWidth-1:0] macro_addr;
  logic [PaddedWidth-1:0] macro_wdata;
  logic [PaddedWidth-1:0] macro_rdata;

  logic read_issued_q;
  logic rdata_valid_q;
  logic [WIDTH-1:0] rdata_q;

  // Advance the sleep and wake handshake
  always_comb begin
    power_state_next = power_state_q;
    power_timer_next = power_timer_q;
    unique case (power_state_q)
      PowerAwake: begin
        if (sleep_req) begin
          power_state_next = PowerEntering;
          power_timer_next = TimerWidth'(EnterCycles - 1);
        end
      end
      PowerEntering: begin
        if (power_timer_q == '0) begin
          power_state_next = PowerAsleep;
        end else begin
          power_timer_next = power_timer_q - 1'b1;
        end
      end
      PowerAsleep: begin
        if (!sleep_req) begin
          power_state_next = PowerWaking;
          power_timer_next = TimerWidth'(WakeCycles - 1);
        end
      end
      PowerWaking: begin
        if (power_timer_q == '0) begin
          power_state_next = PowerAwake;
        end else begin
          power_timer_next = power_timer_q - 1'b1;
        end
      end
    endcase
  end

  assign power_update = (power_state_next != power_state_q) || (power_timer_next != power_timer_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_state_q <= PowerAwake;
      power_timer_q <= '0;
    end else if (power_update) begin
      power_state_q <= power_state_next;
      power_timer_q <= power_timer_next;
    end
  end

  assign awake = (power_state_q == PowerAwake);
  assign sleep_ack = (power_state_q == PowerAsleep);

  // Block every access outside the awake state
  assign macro_enable = req & awake;
  assign macro_write = write;
  assign macro_addr = MacroAddrWidth'(addr);
  assign macro_wdata = PaddedWidth'(wdata);

  for (genvar column = 0; column < Columns; column++) begin : gen_column
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (macro_enable),
        .we_in  (macro_write),
        .addr_in(macro_addr),
        .wd_in  (macro_wdata[column*MacroBits+:MacroBits]),
        .rd_out (macro_rdata[column*MacroBits+:MacroBits])
    );
  end

  // Register the macro output before any logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
      rdata_valid_q <= 1'b0;
    end else begin
      read_issued_q <= macro_enable & ~write;
      rdata_valid_q <= read_issued_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issued_q) begin
      rdata_q <= macro_rdata[WIDTH-1:0];
    end
  end

  assign rdata_valid = rdata_valid_q;
  assign rdata = rdata_q;

endmodule
