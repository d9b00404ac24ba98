// Command processor local definitions

package hn_cmd_pkg;

  import hn_pkg::*;

  // Descriptor slots
  localparam int SLOTS = DESC_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int PURPOSE_W = 2;
  localparam int DESC_NUMBER_W = DESC_SEQ_W - PURPOSE_W;
  localparam int DESC_RAM_ROWS = SLOTS * DESC_BEATS;
  localparam int DESC_RAM_ADDR_W = $clog2(DESC_RAM_ROWS);
  localparam int MEM_RANGE_W = AXI_ADDR_W + 1;
  localparam int ROW_END_W = GB_ROW_W + 1;

  // The low bits of seq.desc name the request within one descriptor, because a
  // DMA response carries only the sequence number
  localparam logic [PURPOSE_W-1:0] READ_MAIN = 2'd0;  // descriptor, semaphore, input load
  localparam logic [PURPOSE_W-1:0] READ_WEIGHTS = 2'd1;
  localparam logic [PURPOSE_W-1:0] READ_RESIDUAL = 2'd2;
  localparam logic [PURPOSE_W-1:0] READ_PARAM = 2'd3;
  localparam logic [PURPOSE_W-1:0] WRITE_STORE = 2'd0;
  localparam logic [PURPOSE_W-1:0] WRITE_SIGNAL = 2'd1;
  localparam logic [PURPOSE_W-1:0] WRITE_COMPLETION = 2'd2;
  localparam logic [PURPOSE_W-1:0] WRITE_FAULT = 2'd3;

  // Tile transfers of a descriptor
  localparam int XFERS = 4;
  localparam int XFER_INPUT = 0;
  localparam int XFER_RESIDUAL = 1;
  localparam int XFER_PARAM = 2;
  localparam int XFER_STORE = 3;
  localparam int LOADS = 3;
  localparam int XFER_BEATS = DESC_XFER_BYTES / AXI_BEAT_BYTES;
  localparam int XFER_FIRST_BEAT = DESC_OFF_XFER_INPUT / AXI_BEAT_BYTES;

  // The store transfer outlives its slot, so its beats are kept in the reserved rows at the end
  // of the slot's area, in one of two row groups chosen by the next bit of the fetch number. The
  // descriptor fetched into the slot next uses the other group.
  localparam int STORE_BEAT_FIRST = XFER_FIRST_BEAT + XFER_STORE * XFER_BEATS;
  localparam int STORE_ROW_FIRST =
      (DESC_OFF_WEIGHT_ROUTES + MAX_CLUSTERS * DESC_ROUTE_BYTES) / AXI_BEAT_BYTES;

  // Row of a descriptor beat in the descriptor store
  function automatic logic [DESC_RAM_ADDR_W-1:0] desc_row(logic [SLOT_W-1:0] slot, logic parity,
                                                          logic [DESC_BEAT_W-1:0] beat);
    logic [DESC_BEAT_W-1:0] row;
    row = beat;
    if ((beat >= DESC_BEAT_W'(STORE_BEAT_FIRST)) &&
        (beat < DESC_BEAT_W'(STORE_BEAT_FIRST + XFER_BEATS))) begin
      row = beat - DESC_BEAT_W'(STORE_BEAT_FIRST) + DESC_BEAT_W'(STORE_ROW_FIRST) +
          (parity ? DESC_BEAT_W'(XFER_BEATS) : '0);
    end
    return {slot, row};
  endfunction

  // Scoreboard regions of one descriptor
  localparam int SB_REGIONS = 9;
  localparam int SB_LOAD_INPUT = 0;
  localparam int SB_LOAD_RESIDUAL = 1;
  localparam int SB_LOAD_PARAM = 2;
  localparam int SB_COMPUTE_INPUT = 3;
  localparam int SB_COMPUTE_RESIDUAL = 4;
  localparam int SB_COMPUTE_PARAM = 5;
  localparam int SB_COMPUTE_OUTPUT = 6;
  localparam int SB_COMPUTE_SPILL = 7;
  localparam int SB_STORE = 8;
  localparam int SB_COMPUTE_FIRST = SB_COMPUTE_INPUT;
  localparam int SB_COMPUTE_LAST = SB_COMPUTE_SPILL;
  localparam int SB_COMPUTE_REGIONS = SB_COMPUTE_LAST - SB_COMPUTE_FIRST + 1;

  typedef enum logic [1:0] {
    PHASE_LOAD = 2'd0,
    PHASE_COMPUTE = 2'd1,
    PHASE_STORE = 2'd2
  } hn_cmd_phase_e;

  // Phase and access kind of every scoreboard region
  function automatic hn_cmd_phase_e sb_region_phase(int region);
    if (region <= SB_LOAD_PARAM) begin
      return PHASE_LOAD;
    end else if (region <= SB_COMPUTE_LAST) begin
      return PHASE_COMPUTE;
    end
    return PHASE_STORE;
  endfunction

  // The spill region is both written and read back by the compute phase
  function automatic logic sb_region_writes(int region);
    return (region <= SB_LOAD_PARAM) || (region == SB_COMPUTE_OUTPUT) ||
        (region == SB_COMPUTE_SPILL);
  endfunction

  // Per-slot descriptor state
  typedef enum logic [3:0] {
    SLOT_FREE,
    SLOT_FETCH,
    SLOT_SEM_WAIT,
    SLOT_LOAD,
    SLOT_COMPUTE,
    SLOT_FEED,
    SLOT_DRAIN,
    SLOT_TAIL
  } hn_cmd_slot_state_e;

  // Tail entry state, from the slot's handoff to the retire
  typedef enum logic [1:0] {
    TAIL_FREE,
    TAIL_STORE,
    TAIL_SIGNAL,
    TAIL_RETIRE
  } hn_cmd_tail_state_e;

  // What a descriptor keeps when its slot is freed
  typedef struct packed {
    hn_seq_t seq;
    logic [RING_INDEX_W-1:0] ring_index;
    logic last;
    logic store;
    logic sem_signal;
    logic record;
    logic [AXI_ADDR_W-1:0] signal_address;
    logic [31:0] signal_value;
  } hn_cmd_tail_t;

  // Fault fields a tail keeps; the high detail word holds at most address bits 39:32
  localparam int TAIL_DETAIL_HI_W = AXI_ADDR_W - 32;

  typedef struct packed {
    hn_fault_code_e code;
    logic [31:0] detail;
    logic [TAIL_DETAIL_HI_W-1:0] detail_hi;
  } hn_cmd_tail_fault_t;

  // Scoreboard entry, with the bank set and row end worked out on insertion
  typedef struct packed {
    logic [GB_BANKS-1:0]  banks;
    logic [GB_ROW_W-1:0]  row_first;
    logic [ROW_END_W-1:0] row_end;
  } hn_cmd_sb_region_t;

  // Byte range of a transfer in memory, end exclusive
  typedef struct packed {
    logic [MEM_RANGE_W-1:0] first;
    logic [MEM_RANGE_W-1:0] last;
  } hn_cmd_mem_range_t;

  // What the phase engine needs of a validated descriptor
  typedef struct packed {
    hn_desc_flags_t flags;
    logic residual_enable;
    logic [MAX_CLUSTERS-1:0] cluster_enable;
    hn_region_t [SB_REGIONS-1:0] regions;
    hn_cmd_mem_range_t [XFERS-1:0] ranges;
    logic [AXI_ADDR_W-1:0] sem_wait_address;
    logic [31:0] sem_wait_value;
    logic [AXI_ADDR_W-1:0] sem_signal_address;
    logic [31:0] sem_signal_value;
  } hn_cmd_summary_t;

  // Record request for the completion queue
  typedef struct packed {
    hn_record_type_e kind;
    hn_fault_code_e code;
    logic [JOB_SEQ_W-1:0] job;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [31:0] detail;
    logic [31:0] detail_hi;
    logic [31:0] descriptors;
    hn_seq_t seq;
  } hn_cmd_record_req_t;

  // Fault charged to one slot
  typedef struct packed {
    hn_fault_code_e code;
    logic [31:0] detail;
    logic [31:0] detail_hi;
  } hn_cmd_fault_t;

  // Units that report uncorrectable buffer words of their layers
  localparam int ECC_SOURCES = 3;
  localparam int ECC_FEEDER = 0;
  localparam int ECC_PSUM = 1;
  localparam int ECC_POST = 2;

  // Configuration taken by a unit: the descriptor slot and the layer parity it carries
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic parity;
  } hn_cmd_take_t;

  // Slot holding a unit's layer of one parity
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
  } hn_cmd_owner_t;

  // Detail word of a buffer ECC fault
  function automatic logic [31:0] gb_ecc_detail(hn_gb_location_t location);
    logic [31:0] detail;
    detail = '0;
    detail[FAULT_GB_ROW_LSB+:GB_ROW_W] = location.row;
    detail[FAULT_GB_BANK_LSB+:GB_BANK_W] = location.bank;
    return detail;
  endfunction

  // Work out a region's bank set and row range
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hn_cmd_sb_region_t sb_region_of(hn_region_t region);
    hn_cmd_sb_region_t entry;
    logic [GB_BANKS-1:0] span;
    case (region.bank_log2)
      2'd0: span = 8'b0000_0001;
      2'd1: span = 8'b0000_0011;
      2'd2: span = 8'b0000_1111;
      default: span = 8'b1111_1111;
    endcase
    entry.banks = span << region.first_bank;
    entry.row_first = region.base_row;
    entry.row_end = ROW_END_W'(region.base_row) + ROW_END_W'(region.row_count);
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Two regions overlap when bank sets and row ranges both intersect
  function automatic logic sb_overlap(hn_cmd_sb_region_t a, hn_cmd_sb_region_t b);
    return ((a.banks & b.banks) != '0) && (ROW_END_W'(a.row_first) < b.row_end) &&
        (ROW_END_W'(b.row_first) < a.row_end);
  endfunction

  // A region is legal when aligned, not empty and inside the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic region_legal(hn_region_t region);
    logic aligned;
    case (region.bank_log2)
      2'd0: aligned = 1'b1;
      2'd1: aligned = (region.first_bank[0] == 1'b0);
      2'd2: aligned = (region.first_bank[1:0] == 2'b00);
      default: aligned = (region.first_bank == 3'b000);
    endcase
    return aligned && (region.row_count != '0) && (region.reserved == '0) &&
        ((ROW_END_W + 1)'(region.base_row) + (ROW_END_W + 1)'(region.row_count) <=
         (ROW_END_W + 1)'(GB_ROWS));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturating word counts, capped at 2^16 words, which exceeds every region. A product is
  // taken in two cycles: the byte products of the low halves first, then their sum and the cap.
  // The bits of an operand at 2^16 and above only decide the cap, and so does the product of the
  // two high bytes, which is nonzero only past the cap.
  localparam int SAT_WORDS_W = 16;
  localparam int SAT_OPERAND_W = 18;
  localparam int SAT_BYTE_W = 8;
  localparam int SAT_SUM_W = SAT_WORDS_W + 2;
  localparam logic [SAT_WORDS_W:0] SAT_WORDS_CAP = (SAT_WORDS_W + 1)'(1) << SAT_WORDS_W;

  typedef struct packed {
    logic over;
    logic [SAT_WORDS_W-1:0] high_low;
    logic [SAT_WORDS_W-1:0] low_high;
    logic [SAT_WORDS_W-1:0] low_low;
  } hn_cmd_sat_partials_t;

  function automatic hn_cmd_sat_partials_t sat_partials(logic [SAT_OPERAND_W-1:0] left,
                                                        logic [SAT_OPERAND_W-1:0] right);
    hn_cmd_sat_partials_t partials;
    logic [SAT_BYTE_W-1:0] left_high;
    logic [SAT_BYTE_W-1:0] left_low;
    logic [SAT_BYTE_W-1:0] right_high;
    logic [SAT_BYTE_W-1:0] right_low;
    left_high = left[SAT_WORDS_W-1:SAT_BYTE_W];
    left_low = left[SAT_BYTE_W-1:0];
    right_high = right[SAT_WORDS_W-1:SAT_BYTE_W];
    right_low = right[SAT_BYTE_W-1:0];
    partials.over = ((left[SAT_OPERAND_W-1:SAT_WORDS_W] != '0) && (right != '0)) ||
        ((right[SAT_OPERAND_W-1:SAT_WORDS_W] != '0) && (left != '0)) ||
        ((left_high != '0) && (right_high != '0));
    partials.high_low = SAT_WORDS_W'(left_high) * SAT_WORDS_W'(right_low);
    partials.low_high = SAT_WORDS_W'(left_low) * SAT_WORDS_W'(right_high);
    partials.low_low = SAT_WORDS_W'(left_low) * SAT_WORDS_W'(right_low);
    return partials;
  endfunction

  // Each cross product reaches the cap alone once its high byte is set
  function automatic logic [SAT_WORDS_W:0] sat_total(hn_cmd_sat_partials_t partials);
    logic [SAT_SUM_W-1:0] sum;
    logic capped;
    sum = (SAT_SUM_W'(partials.high_low[SAT_BYTE_W-1:0]) << SAT_BYTE_W) +
        (SAT_SUM_W'(partials.low_high[SAT_BYTE_W-1:0]) << SAT_BYTE_W) +
        SAT_SUM_W'(partials.low_low);
    capped = partials.over || (partials.high_low[SAT_WORDS_W-1:SAT_BYTE_W] != '0) ||
        (partials.low_high[SAT_WORDS_W-1:SAT_BYTE_W] != '0) ||
        (sum[SAT_SUM_W-1:SAT_WORDS_W] != '0);
    return capped ? SAT_WORDS_CAP : (SAT_WORDS_W + 1)'(sum[SAT_WORDS_W-1:0]);
  endfunction

endpackage
