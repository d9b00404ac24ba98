// One-read one-write register file wrapper

module hn_rf_1r1w #(
    parameter int ROWS  = 512,
    parameter int WIDTH = 128
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    wr_en,
    input  logic [$clog2(ROWS)-1:0] wr_addr,
    input  logic [       WIDTH-1:0] wr_data,
    input  logic                    rd_en,
    input  logic [$clog2(ROWS)-1:0] rd_addr,
    output logic                    rd_valid,
    output logic [       WIDTH-1:0] rd_data
);

  localparam int MacroRows = 128;
  localparam int MacroBits = 64;
  localparam int MacroAddrWidth = 7;
  localparam int AddrWidth = $clog2(ROWS);
  localparam int Banks = (ROWS + MacroRows - 1) / MacroRows;
  localparam int BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int Columns = (WIDTH + MacroBits - 1) / MacroBits;
  localparam int PaddedWidth = Columns * MacroBits;

  if (ROWS < 2) begin : gen_rows_check
    $error("hn_rf_1r1w needs at least 2 rows");
  end

  logic [BankWidth-1:0] wr_bank;
  logic [BankWidth-1:0] rd_bank;
  logic [MacroAddrWidth-1:0] macro_waddr;
  logic [MacroAddrWidth-1:0] macro_raddr;
  logic [PaddedWidth-1:0] macro_wdata;
  logic [Banks-1:0][PaddedWidth-1:0] macro_rdata;

  logic read_issued_q;
  logic [BankWidth-1:0] read_bank_q;
  logic rd_valid_q;
  logic [Banks-1:0][WIDTH-1:0] bank_data_q;

  // A read of the row written in the same cycle returns the old row; the bound checker flags it
  // because no reader may depend on that outcome.

  // Split the row address into bank and macro row
  if (Banks > 1) begin : gen_bank_select
    assign wr_bank = wr_addr[AddrWidth-1:MacroAddrWidth];
    assign rd_bank = rd_addr[AddrWidth-1:MacroAddrWidth];
  end else begin : gen_single_bank
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  assign macro_waddr = MacroAddrWidth'(wr_addr);
  assign macro_raddr = MacroAddrWidth'(rd_addr);
  assign macro_wdata = PaddedWidth'(wr_data);

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    localparam logic [BankWidth-1:0] BankIndex = BankWidth'(bank);

    logic bank_write;
    logic bank_read;

    assign bank_write = wr_en & (wr_bank == BankIndex);
    assign bank_read  = rd_en & (rd_bank == BankIndex);

    for (genvar column = 0; column < Columns; column++) begin : gen_column
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (bank_write),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata[column*MacroBits+:MacroBits]),
          .wmask_in ('1),
          .rclk     (clk),
          .ren_in   (bank_read),
          .raddr_in (macro_raddr),
          .rdata_out(macro_rdata[bank][column*MacroBits+:MacroBits])
      );
    end

    // Register each bank's output before the bank select
    always_ff @(posedge clk) begin
      if (read_issued_q && (read_bank_q == BankIndex)) begin
        bank_data_q[bank] <= macro_rdata[bank][WIDTH-1:0];
      end
    end
  end

  // Track the read through the macro and the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
      rd_valid_q <= 1'b0;
    end else begin
      read_issued_q <= rd_en;
      rd_valid_q <= read_issued_q;
    end
  end

  assign rd_valid = rd_valid_q;

  // Carry the bank of the read to the output mux; a single bank needs no index
  if (Banks > 1) begin : gen_read_select
    logic [BankWidth-1:0] rd_bank_q;

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_bank_q <= rd_bank;
      end
    end

    always_ff @(posedge clk) begin
      if (read_issued_q) begin
        rd_bank_q <= read_bank_q;
      end
    end

    assign rd_data = bank_data_q[rd_bank_q];
  end else begin : gen_read_single
    assign read_bank_q = '0;
    assign rd_data = bank_data_q[0];
  end

endmodule
