// Descriptor tail entries

module hn_cmd_tails
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              fault_active,
    input logic [SLOT_W-1:0] restart_slot,

    // Handoff of the oldest slot into the tail entry of the same index
    input logic                       handoff,
    input logic          [SLOT_W-1:0] handoff_slot,
    input hn_cmd_tail_t               handoff_entry,
    input logic                       handoff_fault,
    input hn_cmd_fault_t              handoff_fault_info,

    // Store, semaphore write and retire of the oldest entry
    input logic              store_grant,
    input logic              signal_grant,
    input logic              store_done_event,
    input logic              signal_done_event,
    input logic [SLOT_W-1:0] write_tail,
    input logic              retire,

    // Fault sources
    input logic                             abort_apply,
    input logic            [    SLOT_W-1:0] abort_tail,
    input logic                             write_error,
    input axi_resp_e                        write_resp,
    input logic            [AXI_ADDR_W-1:0] write_address,
    input logic                             write_ecc,
    input hn_gb_location_t                  write_ecc_location,
    input logic            [     SLOTS-1:0] ecc_fault_set,
    input hn_cmd_fault_t   [     SLOTS-1:0] ecc_fault,

    // Entry state
    output logic               [SLOT_W-1:0] head_q,
    output logic               [ SLOTS-1:0] used,
    output hn_cmd_tail_state_e [ SLOTS-1:0] state_q,
    output hn_cmd_tail_t       [ SLOTS-1:0] entry_q,
    output logic               [ SLOTS-1:0] store_issued_q,
    output logic               [ SLOTS-1:0] signal_issued_q,
    output logic               [ SLOTS-1:0] fault_q,
    output hn_cmd_tail_fault_t [ SLOTS-1:0] fault_info_q
);

  function automatic hn_fault_code_e write_code(axi_resp_e resp);
    return (resp == AXI_RESP_DECERR) ? FAULT_WRITE_DECERR : FAULT_WRITE_SLVERR;
  endfunction

  function automatic hn_cmd_tail_fault_t narrow(hn_cmd_fault_t fault);
    return
    '{code: fault.code, detail: fault.detail, detail_hi: fault.detail_hi[TAIL_DETAIL_HI_W-1:0]}
    ;
  endfunction

  // Faults found this cycle, one per entry, the first one kept
  logic [SLOTS-1:0] fault_set;
  hn_cmd_tail_fault_t [SLOTS-1:0] fault_new;

  always_comb begin
    fault_set = '0;
    fault_new = '0;
    for (int tail = 0; tail < SLOTS; tail++) begin
      if (abort_apply && (abort_tail == SLOT_W'(tail))) begin
        fault_set[tail] = 1'b1;
        fault_new[tail] = '{code: FAULT_ABORT, detail: '0, detail_hi: '0};
      end
      if (ecc_fault_set[tail]) begin
        fault_set[tail] = 1'b1;
        fault_new[tail] = narrow(ecc_fault[tail]);
      end
      if (write_error && (write_tail == SLOT_W'(tail))) begin
        fault_set[tail] = 1'b1;
        if (write_ecc) begin
          fault_new[tail] = '{
              code: FAULT_GB_ECC,
              detail: gb_ecc_detail(write_ecc_location),
              detail_hi: '0
          };
        end else begin
          fault_new[tail] = '{
              code: write_code(write_resp),
              detail: write_address[31:0],
              detail_hi: write_address[AXI_ADDR_W-1:32]
          };
        end
      end
    end
  end

  for (genvar tail = 0; tail < SLOTS; tail++) begin : gen_tail
    localparam logic [SLOT_W-1:0] Tail = SLOT_W'(tail);

    logic fill;
    logic write_here;
    hn_cmd_tail_state_e first_state;
    hn_cmd_tail_state_e after_store;

    assign fill = handoff && (handoff_slot == Tail);
    assign write_here = write_tail == Tail;
    assign after_store = entry_q[tail].sem_signal ? TAIL_SIGNAL : TAIL_RETIRE;
    assign first_state = handoff_entry.store ? TAIL_STORE :
        (handoff_entry.sem_signal ? TAIL_SIGNAL : TAIL_RETIRE);
    assign used[tail] = (state_q[tail] != TAIL_FREE);

    // Phase sequence; a faulted entry waits for the fault sequence
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[tail] <= TAIL_FREE;
      end else if (clear) begin
        state_q[tail] <= TAIL_FREE;
      end else if (fill) begin
        state_q[tail] <= first_state;
      end else if (!fault_q[tail]) begin
        case (state_q[tail])
          TAIL_STORE: begin
            if (store_done_event && write_here) begin
              state_q[tail] <= after_store;
            end
          end
          TAIL_SIGNAL: begin
            if (signal_done_event && write_here) begin
              state_q[tail] <= TAIL_RETIRE;
            end
          end
          TAIL_RETIRE: begin
            if (retire && (head_q == Tail)) begin
              state_q[tail] <= TAIL_FREE;
            end
          end
          default: state_q[tail] <= TAIL_FREE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (fill) begin
        entry_q[tail] <= handoff_entry;
      end
    end

    // Writes issued
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_issued_q[tail]  <= 1'b0;
        signal_issued_q[tail] <= 1'b0;
      end else if (clear || fill) begin
        store_issued_q[tail]  <= 1'b0;
        signal_issued_q[tail] <= 1'b0;
      end else begin
        if (store_grant && (head_q == Tail)) begin
          store_issued_q[tail] <= 1'b1;
        end
        if (signal_grant && (head_q == Tail)) begin
          signal_issued_q[tail] <= 1'b1;
        end
      end
    end

    // Fault of the entry, the first one kept, including one found in the handoff cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fault_q[tail] <= 1'b0;
      end else if (clear) begin
        fault_q[tail] <= 1'b0;
      end else if (fill) begin
        fault_q[tail] <= handoff_fault;
      end else if (fault_set[tail] && !fault_q[tail] && !fault_active) begin
        fault_q[tail] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (fill) begin
        fault_info_q[tail] <= narrow(handoff_fault_info);
      end else if (fault_set[tail] && !fault_q[tail]) begin
        fault_info_q[tail] <= fault_new[tail];
      end
    end
  end

  // Oldest entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (clear) begin
      head_q <= restart_slot;
    end else if (retire) begin
      head_q <= head_q + 1'b1;
    end
  end

endmodule
