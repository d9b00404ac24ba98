// Register block

module hn_regs
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Command processor
    output hn_ring_cfg_t                      regs_cmd_ring_cfg,
    output logic                              regs_cmd_doorbell_valid,
    output logic           [RING_INDEX_W-1:0] regs_cmd_doorbell_tail,
    output logic                              regs_cmd_abort,
    output logic                              regs_cmd_clear_overflow,
    output logic                              regs_cmd_clear_record_error,
    input  hn_cmd_status_t                    cmd_regs_status,
    input  logic           [  IRQ_CAUSES-1:0] cmd_regs_irq_event,
    input  logic                              cmd_regs_layer_active,
    input  logic                              cmd_regs_flush,

    // Counters
    input logic [MESH_DIM*MESH_DIM-1:0][MAC_COUNT_W-1:0] cluster_regs_mac_lanes,
    input logic [          GB_BANK_W:0]                  gbuf_regs_access_count,
    input logic [     MAX_CLUSTERS-1:0]                  power_regs_cluster_on,
    input logic [         GB_BANKS-1:0]                  power_regs_bank_awake,

    // Global buffer ECC
    input  hn_gb_ecc_event_t gbuf_regs_ecc_event,
    input  logic             gbuf_regs_clearing,
    input  logic             gbuf_regs_inject_taken,
    output logic             regs_gbuf_ecc_enable,
    output logic             regs_gbuf_inject_valid,
    output hn_gb_inject_t    regs_gbuf_inject,

    output logic irq
);

  localparam int Clusters = MESH_DIM * MESH_DIM;
  localparam int DataWidth = AXIL_DATA_W;
  localparam int CounterCount = 4;
  localparam int CounterCycles = 0;
  localparam int CounterMac = 1;
  localparam int CounterStall = 2;
  localparam int CounterAccess = 3;
  localparam int MacSumWidth = $clog2(LANES_PER_PE * PES_PER_CLUSTER * MAX_CLUSTERS + 1);
  localparam int MacGroups = (Clusters + 3) / 4;
  localparam int CqBaseAlign = 5;
  localparam int RingBaseAlign = 10;

  localparam int WordAddrWidth = AXIL_ADDR_W - 2;
  localparam int StrobeWidth = DataWidth / 8;

  typedef struct packed {
    logic                     write_address_valid;
    logic [WordAddrWidth-1:0] write_address;
    logic                     write_data_valid;
    logic [DataWidth-1:0]     write_data;
    logic [StrobeWidth-1:0]   write_strobes;
    logic                     read_address_valid;
    logic [WordAddrWidth-1:0] read_address;
  } bus_request_t;

  bus_request_t bus_request;
  bus_request_t bus_request_q;
  logic write_response_q;
  logic read_response_q;
  logic bus_idle;
  logic write_offered;

  logic write_accept;
  logic read_accept;
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [DataWidth-1:0] write_data;
  logic [DataWidth-1:0] write_mask;
  logic [DataWidth-1:0] write_data_masked;
  logic write_decoded;
  logic read_decoded;
  logic [DataWidth-1:0] read_value;

  logic [1:0] bresp_q;
  logic [1:0] rresp_q;
  logic [DataWidth-1:0] rdata_q;

  // Sample the requests in flops with no logic in front, because the port paths carry the hold
  // buffers of the late internal clock. A manager holds a request until its handshake, so the
  // sample equals the port in the cycle in which a ready is raised.
  always_comb begin
    bus_request = '{
        write_address_valid: s_axil_awvalid,
        write_address: s_axil_awaddr[AXIL_ADDR_W-1:2],
        write_data_valid: s_axil_wvalid,
        write_data: s_axil_wdata,
        write_strobes: s_axil_wstrb,
        read_address_valid: s_axil_arvalid,
        read_address: s_axil_araddr[AXIL_ADDR_W-1:2]
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_request_q <= '0;
    end else begin
      bus_request_q <= bus_request;
    end
  end

  // Accept a write, or a read when no write is offered
  assign bus_idle = !write_response_q && !read_response_q;
  assign write_offered = bus_request_q.write_address_valid && bus_request_q.write_data_valid;
  assign write_accept = bus_idle && write_offered;
  assign read_accept = bus_idle && bus_request_q.read_address_valid && !write_offered;
  assign s_axil_awready = write_accept;
  assign s_axil_wready = write_accept;
  assign s_axil_arready = read_accept;
  assign s_axil_bvalid = write_response_q;
  assign s_axil_rvalid = read_response_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  // Hold each response until it is taken. A response lasts at least the cycle after its
  // handshake, in which the sampled valid still belongs to the access just taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_response_q <= 1'b0;
    end else if (write_accept || s_axil_bready) begin
      write_response_q <= write_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_response_q <= 1'b0;
    end else if (read_accept || s_axil_rready) begin
      read_response_q <= read_accept;
    end
  end

  // Take the write from the sample
  assign write_addr = {bus_request_q.write_address, 2'b00};
  assign write_data = bus_request_q.write_data;

  // Expand the byte strobes
  always_comb begin
    for (int lane = 0; lane < StrobeWidth; lane++) begin
      write_mask[lane*8+:8] = {8{bus_request_q.write_strobes[lane]}};
    end
  end

  assign write_data_masked = write_data & write_mask;

  // Writable registers
  logic ctrl_enable_q;
  logic [IRQ_CAUSES-1:0] irq_status_q;
  logic [IRQ_CAUSES-1:0] irq_enable_q;
  logic [AXI_ADDR_W-1:0] ring_base_q;
  logic [RING_INDEX_W-1:0] ring_size_q;
  logic [AXI_ADDR_W-1:0] cq_base_q;
  logic [RING_INDEX_W-1:0] cq_size_q;
  logic [RING_INDEX_W-1:0] cq_head_q;
  logic counter_freeze_q;

  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_doorbell;
  logic write_error_clear;
  logic write_ring_base_lo;
  logic write_ring_base_hi;
  logic write_ring_size;
  logic write_cq_base_lo;
  logic write_cq_base_hi;
  logic write_cq_size;
  logic write_cq_head;
  logic write_abort;
  logic write_counter_ctrl;
  logic write_ecc_ctrl;
  logic write_ecc_clear;
  logic write_ecc_inject;
  logic write_read_only;

  // Decode the write address
  always_comb begin
    write_ctrl = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_doorbell = 1'b0;
    write_error_clear = 1'b0;
    write_ring_base_lo = 1'b0;
    write_ring_base_hi = 1'b0;
    write_ring_size = 1'b0;
    write_cq_base_lo = 1'b0;
    write_cq_base_hi = 1'b0;
    write_cq_size = 1'b0;
    write_cq_head = 1'b0;
    write_abort = 1'b0;
    write_counter_ctrl = 1'b0;
    write_ecc_ctrl = 1'b0;
    write_ecc_clear = 1'b0;
    write_ecc_inject = 1'b0;
    write_read_only = 1'b0;
    case (write_addr)
      REG_CTRL: write_ctrl = 1'b1;
      REG_IRQ_STATUS: write_irq_status = 1'b1;
      REG_IRQ_ENABLE: write_irq_enable = 1'b1;
      REG_DOORBELL: write_doorbell = 1'b1;
      REG_ERROR_CLEAR: write_error_clear = 1'b1;
      REG_RING_BASE_LO: write_ring_base_lo = 1'b1;
      REG_RING_BASE_HI: write_ring_base_hi = 1'b1;
      REG_RING_SIZE: write_ring_size = 1'b1;
      REG_CQ_BASE_LO: write_cq_base_lo = 1'b1;
      REG_CQ_BASE_HI: write_cq_base_hi = 1'b1;
      REG_CQ_SIZE: write_cq_size = 1'b1;
      REG_CQ_HEAD: write_cq_head = 1'b1;
      REG_ABORT: write_abort = 1'b1;
      REG_COUNTER_CTRL: write_counter_ctrl = 1'b1;
      REG_ECC_CTRL: write_ecc_ctrl = 1'b1;
      REG_ECC_CLEAR: write_ecc_clear = 1'b1;
      REG_ECC_INJECT: write_ecc_inject = 1'b1;
      REG_ID, REG_VERSION, REG_STATUS, REG_RING_HEAD, REG_RING_TAIL, REG_CQ_TAIL,
      REG_CYCLES_LO, REG_CYCLES_HI, REG_MAC_ACTIVE_LO, REG_MAC_ACTIVE_HI,
      REG_STALL_LO, REG_STALL_HI, REG_GB_ACCESS_LO, REG_GB_ACCESS_HI,
      REG_POWER_STATUS, REG_ECC_CAPTURE, REG_ECC_COUNT:
      write_read_only = 1'b1;
      default: ;
    endcase
  end

  assign write_decoded = write_ctrl | write_irq_status | write_irq_enable | write_doorbell |
      write_error_clear | write_ring_base_lo | write_ring_base_hi | write_ring_size |
      write_cq_base_lo | write_cq_base_hi | write_cq_size | write_cq_head | write_abort |
      write_counter_ctrl | write_ecc_ctrl | write_ecc_clear | write_ecc_inject | write_read_only;

  // Merge a write into a register under the byte strobes
  function automatic logic [DataWidth-1:0] merge(
      logic [DataWidth-1:0] old_value, logic [DataWidth-1:0] new_value, logic [DataWidth-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic [DataWidth-1:0] ring_base_lo_next;
  logic [DataWidth-1:0] ring_base_hi_next;
  logic [DataWidth-1:0] cq_base_lo_next;
  logic [DataWidth-1:0] cq_base_hi_next;
  logic [DataWidth-1:0] ring_size_next;
  logic [DataWidth-1:0] cq_size_next;
  logic [DataWidth-1:0] cq_head_next;
  logic [DataWidth-1:0] irq_enable_next;
  logic [DataWidth-1:0] ctrl_next;
  logic [DataWidth-1:0] counter_ctrl_next;

  assign ring_base_lo_next = merge(ring_base_q[31:0], write_data, write_mask);
  assign ring_base_hi_next = merge(
      {
        {(DataWidth - (AXI_ADDR_W - 32)) {1'b0}}, ring_base_q[AXI_ADDR_W-1:32]
      },
      write_data,
      write_mask
  );
  assign cq_base_lo_next = merge(cq_base_q[31:0], write_data, write_mask);
  assign cq_base_hi_next = merge(
      {{(DataWidth - (AXI_ADDR_W - 32)) {1'b0}}, cq_base_q[AXI_ADDR_W-1:32]}, write_data, write_mask
  );
  assign ring_size_next = merge(
      {{(DataWidth - RING_INDEX_W) {1'b0}}, ring_size_q}, write_data, write_mask
  );
  assign cq_size_next = merge(
      {{(DataWidth - RING_INDEX_W) {1'b0}}, cq_size_q}, write_data, write_mask
  );
  assign cq_head_next = merge(
      {{(DataWidth - RING_INDEX_W) {1'b0}}, cq_head_q}, write_data, write_mask
  );
  assign irq_enable_next = merge(
      {{(DataWidth - IRQ_CAUSES) {1'b0}}, irq_enable_q}, write_data, write_mask
  );
  assign ctrl_next = merge({{(DataWidth - 1) {1'b0}}, ctrl_enable_q}, write_data, write_mask);
  assign counter_ctrl_next = merge(
      {{(DataWidth - 2) {1'b0}}, counter_freeze_q, 1'b0}, write_data, write_mask
  );

  // Control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
    end else if (write_accept && write_ctrl) begin
      ctrl_enable_q <= ctrl_next[CTRL_ENABLE_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_accept && write_irq_enable) begin
      irq_enable_q <= irq_enable_next[IRQ_CAUSES-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q <= '0;
    end else if (write_accept && write_ring_base_lo) begin
      ring_base_q[31:0] <= {ring_base_lo_next[31:RingBaseAlign], {RingBaseAlign{1'b0}}};
    end else if (write_accept && write_ring_base_hi) begin
      ring_base_q[AXI_ADDR_W-1:32] <= ring_base_hi_next[AXI_ADDR_W-33:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_size_q <= RING_INDEX_W'(1);
    end else if (write_accept && write_ring_size) begin
      ring_size_q <= ring_size_next[RING_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_base_q <= '0;
    end else if (write_accept && write_cq_base_lo) begin
      cq_base_q[31:0] <= {cq_base_lo_next[31:CqBaseAlign], {CqBaseAlign{1'b0}}};
    end else if (write_accept && write_cq_base_hi) begin
      cq_base_q[AXI_ADDR_W-1:32] <= cq_base_hi_next[AXI_ADDR_W-33:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_size_q <= RING_INDEX_W'(1);
    end else if (write_accept && write_cq_size) begin
      cq_size_q <= cq_size_next[RING_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_head_q <= '0;
    end else if (write_accept && write_cq_head) begin
      cq_head_q <= cq_head_next[RING_INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_freeze_q <= 1'b0;
    end else if (write_accept && write_counter_ctrl) begin
      counter_freeze_q <= counter_ctrl_next[COUNTER_FREEZE_BIT];
    end
  end

  // Buffer ECC registers
  logic [DataWidth-1:0] ecc_ctrl_word;
  logic [DataWidth-1:0] ecc_capture_word;
  logic [DataWidth-1:0] ecc_count_word;
  logic [DataWidth-1:0] ecc_inject_word;
  logic ecc_irq_corrected;
  logic ecc_irq_uncorrectable;

  hn_regs_ecc u_ecc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_write            (write_accept && write_ecc_ctrl),
      .clear_write           (write_accept && write_ecc_clear),
      .inject_write          (write_accept && write_ecc_inject),
      .write_data            (write_data),
      .write_mask            (write_mask),
      .gbuf_regs_ecc_event   (gbuf_regs_ecc_event),
      .gbuf_regs_inject_taken(gbuf_regs_inject_taken),
      .regs_gbuf_ecc_enable  (regs_gbuf_ecc_enable),
      .regs_gbuf_inject_valid(regs_gbuf_inject_valid),
      .regs_gbuf_inject      (regs_gbuf_inject),
      .ctrl_word             (ecc_ctrl_word),
      .capture_word          (ecc_capture_word),
      .count_word            (ecc_count_word),
      .inject_word           (ecc_inject_word),
      .irq_corrected         (ecc_irq_corrected),
      .irq_uncorrectable     (ecc_irq_uncorrectable)
  );

  // Interrupt status: a new event wins over a clear in the same cycle. The command processor
  // raises the first four causes and the buffer ECC the last two.
  logic [IRQ_CAUSES-1:0] irq_event;
  logic [IRQ_CAUSES-1:0] irq_clear;
  logic irq_q;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_RECORD_ERROR_BIT:IRQ_COMPLETION_BIT] =
        cmd_regs_irq_event[IRQ_RECORD_ERROR_BIT:IRQ_COMPLETION_BIT];
    irq_event[IRQ_ECC_CORRECTED_BIT] = ecc_irq_corrected;
    irq_event[IRQ_ECC_UNCORRECTABLE_BIT] = ecc_irq_uncorrectable;
  end

  assign irq_clear = (write_accept && write_irq_status) ? write_data_masked[IRQ_CAUSES-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_clear != '0) || (irq_event != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Command processor pulses
  logic doorbell_valid_q;
  logic [RING_INDEX_W-1:0] doorbell_tail_q;
  logic abort_q;
  logic clear_overflow_q;
  logic clear_record_error_q;
  logic counter_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_valid_q <= 1'b0;
      abort_q <= 1'b0;
      clear_overflow_q <= 1'b0;
      clear_record_error_q <= 1'b0;
      counter_clear_q <= 1'b0;
    end else begin
      doorbell_valid_q <= write_accept & write_doorbell;
      abort_q <= write_accept & write_abort & write_data_masked[0];
      clear_overflow_q <= write_accept & write_error_clear &
          write_data_masked[ERROR_CLEAR_OVERFLOW_BIT];
      clear_record_error_q <= write_accept & write_error_clear &
          write_data_masked[ERROR_CLEAR_RECORD_BIT];
      counter_clear_q <= write_accept & write_counter_ctrl & write_data_masked[COUNTER_CLEAR_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_tail_q <= '0;
    end else if (write_accept && write_doorbell) begin
      doorbell_tail_q <= write_data_masked[RING_INDEX_W-1:0];
    end
  end

  assign regs_cmd_doorbell_valid = doorbell_valid_q;
  assign regs_cmd_doorbell_tail = doorbell_tail_q;
  assign regs_cmd_abort = abort_q;
  assign regs_cmd_clear_overflow = clear_overflow_q;
  assign regs_cmd_clear_record_error = clear_record_error_q;

  always_comb begin
    regs_cmd_ring_cfg = '0;
    regs_cmd_ring_cfg.ring_base = ring_base_q;
    regs_cmd_ring_cfg.ring_size = ring_size_q;
    regs_cmd_ring_cfg.cq_base = cq_base_q;
    regs_cmd_ring_cfg.cq_size = cq_size_q;
    regs_cmd_ring_cfg.cq_head = cq_head_q;
    regs_cmd_ring_cfg.enable = ctrl_enable_q;
  end

  // Register the counter inputs
  logic [Clusters-1:0][MAC_COUNT_W-1:0] mac_lanes_q;
  logic [GB_BANK_W:0] access_count_q;
  logic layer_active_q;
  logic flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_lanes_q <= '0;
      access_count_q <= '0;
      layer_active_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      mac_lanes_q <= cluster_regs_mac_lanes;
      access_count_q <= gbuf_regs_access_count;
      layer_active_q <= cmd_regs_layer_active;
      flush_q <= cmd_regs_flush;
    end
  end

  // Stop counting stall cycles from the first flush cycle until the aborted layers have left
  logic draining;
  logic draining_q;
  logic stall_phase;

  assign draining = flush_q | (draining_q & layer_active_q);
  assign stall_phase = layer_active_q & ~draining;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
    end else begin
      draining_q <= draining;
    end
  end

  // Delay the phase by the two lane-sum stages of the cluster, so that the phase of a cycle meets
  // the lanes that the PEs issued in that cycle. Without it a layer counts two stalls too many
  // before its first lane, which a finished layer gives back after its last lane and an aborted
  // layer never does.
  logic stall_phase_lane1_q;
  logic stall_phase_lane2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_phase_lane1_q <= 1'b0;
      stall_phase_lane2_q <= 1'b0;
    end else begin
      stall_phase_lane1_q <= stall_phase;
      stall_phase_lane2_q <= stall_phase_lane1_q;
    end
  end

  // Sum the lanes in two stages of four-input adds
  logic [MacGroups-1:0][MacSumWidth-1:0] mac_group_sum_q;
  logic [MacSumWidth-1:0] mac_sum_q;
  logic stall_phase_sum1_q;
  logic stall_phase_sum2_q;
  logic [GB_BANK_W:0] access_count_sum1_q;
  logic [GB_BANK_W:0] access_count_sum2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_group_sum_q <= '0;
    end else begin
      for (int group = 0; group < MacGroups; group++) begin
        logic [MacSumWidth-1:0] group_sum;
        group_sum = '0;
        for (int member = 0; member < 4; member++) begin
          group_sum = group_sum + MacSumWidth'(mac_lanes_q[group*4+member]);
        end
        mac_group_sum_q[group] <= group_sum;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_sum_q <= '0;
    end else begin
      logic [MacSumWidth-1:0] total;
      total = '0;
      for (int group = 0; group < MacGroups; group++) begin
        total = total + mac_group_sum_q[group];
      end
      mac_sum_q <= total;
    end
  end

  // Delay the other counter inputs to line up with the lane sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_phase_sum1_q  <= 1'b0;
      stall_phase_sum2_q  <= 1'b0;
      access_count_sum1_q <= '0;
      access_count_sum2_q <= '0;
    end else begin
      stall_phase_sum1_q  <= stall_phase_lane2_q;
      stall_phase_sum2_q  <= stall_phase_sum1_q;
      access_count_sum1_q <= access_count_q;
      access_count_sum2_q <= access_count_sum1_q;
    end
  end

  // Counters
  logic [CounterCount-1:0][DataWidth-1:0] counter_increment;
  logic [CounterCount-1:0][DataWidth-1:0] counter_lo;
  logic [CounterCount-1:0] counter_read_lo;
  logic [CounterCount-1:0][DataWidth-1:0] counter_hi_latched;

  assign counter_increment[CounterCycles] = DataWidth'(1);
  assign counter_increment[CounterMac] = DataWidth'(mac_sum_q);
  assign counter_increment[CounterStall] = DataWidth'(stall_phase_sum2_q && (mac_sum_q == '0));
  assign counter_increment[CounterAccess] = DataWidth'(access_count_sum2_q);

  for (genvar counter = 0; counter < CounterCount; counter++) begin : gen_counter
    hn_regs_counter u_counter (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (counter_clear_q),
        .freeze    (counter_freeze_q),
        .increment (counter_increment[counter]),
        .read_lo   (counter_read_lo[counter]),
        .value_lo  (counter_lo[counter]),
        .hi_latched(counter_hi_latched[counter])
    );
  end

  // Decode the read address
  logic [AXIL_ADDR_W-1:0] read_addr;
  logic [  DataWidth-1:0] status_word;
  logic [  DataWidth-1:0] power_word;

  assign read_addr = {bus_request_q.read_address, 2'b00};

  always_comb begin
    status_word = '0;
    status_word[STATUS_IDLE_BIT] = cmd_regs_status.idle;
    status_word[STATUS_OVERFLOW_BIT] = cmd_regs_status.overflow_error;
    status_word[STATUS_RECORD_ERROR_BIT] = cmd_regs_status.record_error;
    status_word[STATUS_GB_CLEAR_BIT] = gbuf_regs_clearing;
    status_word[STATUS_JOBS_LSB+:STATUS_JOBS_W] = cmd_regs_status.jobs_queued;
    power_word = '0;
    power_word[MAX_CLUSTERS-1:0] = power_regs_cluster_on;
    power_word[MAX_CLUSTERS+:GB_BANKS] = power_regs_bank_awake;
  end

  always_comb begin
    read_value = '0;
    read_decoded = 1'b1;
    counter_read_lo = '0;
    case (read_addr)
      REG_ID: read_value = HN_ID_VALUE;
      REG_VERSION: read_value = HN_VERSION_VALUE;
      REG_CTRL: read_value = DataWidth'(ctrl_enable_q);
      REG_STATUS: read_value = status_word;
      REG_IRQ_STATUS: read_value = DataWidth'(irq_status_q);
      REG_IRQ_ENABLE: read_value = DataWidth'(irq_enable_q);
      REG_DOORBELL, REG_ERROR_CLEAR, REG_ABORT, REG_ECC_CLEAR: read_value = '0;
      REG_RING_BASE_LO: read_value = ring_base_q[31:0];
      REG_RING_BASE_HI: read_value = DataWidth'(ring_base_q[AXI_ADDR_W-1:32]);
      REG_RING_SIZE: read_value = DataWidth'(ring_size_q);
      REG_RING_HEAD: read_value = DataWidth'(cmd_regs_status.ring_head);
      REG_RING_TAIL: read_value = DataWidth'(cmd_regs_status.ring_tail);
      REG_CQ_BASE_LO: read_value = cq_base_q[31:0];
      REG_CQ_BASE_HI: read_value = DataWidth'(cq_base_q[AXI_ADDR_W-1:32]);
      REG_CQ_SIZE: read_value = DataWidth'(cq_size_q);
      REG_CQ_HEAD: read_value = DataWidth'(cq_head_q);
      REG_CQ_TAIL: read_value = DataWidth'(cmd_regs_status.cq_tail);
      REG_COUNTER_CTRL: read_value = DataWidth'({counter_freeze_q, 1'b0});
      REG_CYCLES_LO: begin
        read_value = counter_lo[CounterCycles];
        counter_read_lo[CounterCycles] = read_accept;
      end
      REG_CYCLES_HI: read_value = counter_hi_latched[CounterCycles];
      REG_MAC_ACTIVE_LO: begin
        read_value = counter_lo[CounterMac];
        counter_read_lo[CounterMac] = read_accept;
      end
      REG_MAC_ACTIVE_HI: read_value = counter_hi_latched[CounterMac];
      REG_STALL_LO: begin
        read_value = counter_lo[CounterStall];
        counter_read_lo[CounterStall] = read_accept;
      end
      REG_STALL_HI: read_value = counter_hi_latched[CounterStall];
      REG_GB_ACCESS_LO: begin
        read_value = counter_lo[CounterAccess];
        counter_read_lo[CounterAccess] = read_accept;
      end
      REG_GB_ACCESS_HI: read_value = counter_hi_latched[CounterAccess];
      REG_POWER_STATUS: read_value = power_word;
      REG_ECC_CTRL: read_value = ecc_ctrl_word;
      REG_ECC_CAPTURE: read_value = ecc_capture_word;
      REG_ECC_COUNT: read_value = ecc_count_word;
      REG_ECC_INJECT: read_value = ecc_inject_word;
      default: read_decoded = 1'b0;
    endcase
  end

  // Responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_q <= AXI_RESP_OKAY;
    end else if (write_accept) begin
      bresp_q <= write_decoded ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rresp_q <= AXI_RESP_OKAY;
      rdata_q <= '0;
    end else if (read_accept) begin
      rresp_q <= read_decoded ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      rdata_q <= read_value;
    end
  end

  // Protection, bits outside the fields and the ECC causes, which the command processor holds at
  // 0, are not used by this block
  logic unused_inputs;
  assign unused_inputs = ^{
    s_axil_awprot,
    s_axil_arprot,
    s_axil_awaddr[1:0],
    s_axil_araddr[1:0],
    ring_base_lo_next[RingBaseAlign-1:0],
    ring_base_hi_next[DataWidth-1:AXI_ADDR_W-32],
    cq_base_lo_next[CqBaseAlign-1:0],
    cq_base_hi_next[DataWidth-1:AXI_ADDR_W-32],
    ring_size_next[DataWidth-1:RING_INDEX_W],
    cq_size_next[DataWidth-1:RING_INDEX_W],
    cq_head_next[DataWidth-1:RING_INDEX_W],
    irq_enable_next[DataWidth-1:IRQ_CAUSES],
    ctrl_next[DataWidth-1:1],
    counter_ctrl_next[DataWidth-1:2],
    counter_ctrl_next[0],
    write_data_masked[DataWidth-1:RING_INDEX_W],
    cmd_regs_irq_event[IRQ_CAUSES-1:IRQ_RECORD_ERROR_BIT+1]
  };

endmodule
