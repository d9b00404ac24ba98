// Precise fault sequence

module hn_cmd_fault
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Oldest unretired descriptor has a fault
    input logic               fault_ready,
    input hn_cmd_record_req_t fault_record,

    // Drain conditions
    input logic issue_busy,
    input logic records_writing,
    input logic dma_cmd_idle,

    // Sequence outputs
    output logic               active,
    output logic               sources_stop,
    output logic               flush,
    output logic               flush_next,
    output logic               cancel_valid,
    output hn_seq_t            cancel_seq,
    output logic               clear,
    output logic               record_valid,
    input  logic               record_ready,
    output hn_cmd_record_req_t record,
    output logic               job_skip
);

  localparam int FlushW = $clog2(FLUSH_CYCLES + 1);
  localparam int SettleCycles = 3;

  typedef enum logic [2:0] {
    FAULT_IDLE,
    FAULT_STOP,
    FAULT_FLUSH,
    FAULT_QUIET,
    FAULT_CANCEL,
    FAULT_DRAIN,
    FAULT_CLEAR,
    FAULT_RECORD
  } fault_state_e;

  fault_state_e state_q;
  logic [FlushW-1:0] count_q;
  hn_cmd_record_req_t record_q;

  // Step through stop, flush, cancel, drain, clear and record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FAULT_IDLE;
      count_q <= '0;
    end else begin
      case (state_q)
        FAULT_IDLE: begin
          if (fault_ready) begin
            state_q <= FAULT_STOP;
            count_q <= '0;
          end
        end
        FAULT_STOP: begin
          count_q <= count_q + 1'b1;
          if (count_q == FlushW'(SettleCycles - 1)) begin
            state_q <= FAULT_FLUSH;
            count_q <= '0;
          end
        end
        FAULT_FLUSH: begin
          count_q <= count_q + 1'b1;
          if (count_q == FlushW'(FLUSH_CYCLES - 1)) begin
            state_q <= FAULT_QUIET;
            count_q <= '0;
          end
        end
        FAULT_QUIET: begin
          if (!issue_busy && !records_writing) begin
            state_q <= FAULT_CANCEL;
          end
        end
        FAULT_CANCEL: begin
          state_q <= FAULT_DRAIN;
          count_q <= '0;
        end
        FAULT_DRAIN: begin
          if (count_q != FlushW'(SettleCycles)) begin
            count_q <= count_q + 1'b1;
          end else if (dma_cmd_idle) begin
            state_q <= FAULT_CLEAR;
          end
        end
        FAULT_CLEAR: begin
          state_q <= FAULT_RECORD;
        end
        FAULT_RECORD: begin
          if (record_ready) begin
            state_q <= FAULT_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == FAULT_IDLE) && fault_ready) begin
      record_q <= fault_record;
    end
  end

  assign active = (state_q != FAULT_IDLE);
  // Keep the sources stopped until the cancel, because the weight path must grant no ring slots
  // to a weight read of the faulted descriptors between the flush and the cancel
  assign sources_stop = (state_q == FAULT_STOP) || (state_q == FAULT_FLUSH) || (state_q == FAULT_QUIET)
      || (state_q == FAULT_CANCEL);
  assign flush = (state_q == FAULT_FLUSH);
  // Lead the flush by one cycle for the units that hold their own copy of it. STOP and FLUSH run
  // for fixed counts whatever the inputs do, so the state and count alone give the next cycle.
  assign flush_next = ((state_q == FAULT_STOP) && (count_q == FlushW'(SettleCycles - 1)))
      || ((state_q == FAULT_FLUSH) && (count_q != FlushW'(FLUSH_CYCLES - 1)));
  assign cancel_valid = (state_q == FAULT_CANCEL);
  assign cancel_seq = '{
          job: record_q.seq.job,
          desc: {record_q.seq.desc[DESC_SEQ_W-1:PURPOSE_W], 2'b00}
      };
  assign clear = (state_q == FAULT_CLEAR);
  assign record_valid = (state_q == FAULT_RECORD);
  assign record = record_q;
  assign job_skip = (state_q == FAULT_RECORD) && record_ready;

endmodule
