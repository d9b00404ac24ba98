// DMA write engine

module hn_dma_write
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands and responses
    input  logic              cmd_dma_write_valid,
    output logic              dma_cmd_write_ready,
    input  hn_dma_write_cmd_t cmd_dma_write_cmd,
    output logic              dma_cmd_write_done_valid,
    output hn_dma_rsp_t       dma_cmd_write_done,
    input  logic              cmd_dma_cancel_valid,
    input  hn_seq_t           cmd_dma_cancel_seq,

    // AXI4 write address and response channels
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    // Write tags use the low ID bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0] m_axi_bresp,

    // Write data engine
    output logic                                             wburst_valid,
    input  logic                                             wburst_ready,
    output hn_dma_wburst_t                                   wburst,
    output hn_dma_write_kind_e [ DMA_WRITE_SLOTS-1:0]        slot_kind,
    output hn_region_t         [ DMA_WRITE_SLOTS-1:0]        slot_region,
    output logic               [ DMA_WRITE_SLOTS-1:0][255:0] slot_payload,
    output logic               [ DMA_WRITE_SLOTS-1:0]        slot_cancelled,
    input  logic                                             ecc_valid,
    input  logic               [DMA_WRITE_SLOT_W-1:0]        ecc_slot,
    input  hn_gb_location_t                                  ecc_location,

    output logic write_idle
);

  localparam int Slots = DMA_WRITE_SLOTS;
  localparam int SlotW = DMA_WRITE_SLOT_W;
  localparam int Tags = DMA_WRITE_TAGS;
  localparam int TagW = DMA_WRITE_TAG_W;
  localparam int PendingW = TagW + 1;
  localparam int RunW = SlotW + $bits(hn_dma_run_t);
  localparam int AwW = AXI_ID_W + AXI_ADDR_W + 8;

  // Command slots
  hn_dma_write_slot_t [Slots-1:0]                 slot_info;
  // The slot table reports sequence numbers for the read engine's descriptor beats only
  /* verilator lint_off UNUSEDSIGNAL */
  hn_seq_t            [Slots-1:0]                 slot_seq_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           engine_active;
  logic                                           cmd_take;
  logic               [SlotW-1:0]                 slot_alloc;
  // The payload size follows from the kind
  /* verilator lint_off UNUSEDSIGNAL */
  hn_dma_write_cmd_t                              command_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_dma_write_slot_t                             take_info;

  // Walker and splitter
  logic                                           walk_job_ready;
  hn_dma_walk_job_t                               walk_job;
  logic               [SlotW-1:0]                 walk_slot;
  logic                                           run_valid;
  logic                                           run_ready;
  logic               [SlotW-1:0]                 run_slot;
  hn_dma_run_t                                    run;
  logic                                           split_run_valid;
  logic                                           split_run_ready;
  logic               [ RunW-1:0]                 split_run_data;
  logic               [SlotW-1:0]                 split_slot;
  logic                                           item_valid;
  logic                                           item_ready;
  logic               [SlotW-1:0]                 item_slot;
  // Stores have no padding, and the splitter reports the last item itself
  /* verilator lint_off UNUSEDSIGNAL */
  hn_dma_item_t                                   item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           issued_valid;
  logic               [SlotW-1:0]                 issued_slot;

  // Tags and channels
  logic               [ Tags-1:0]                 tag_busy_q;
  logic               [ Tags-1:0][     SlotW-1:0] tag_slot_q;
  logic               [ Tags-1:0][AXI_ADDR_W-1:4] tag_address_q;
  logic               [ Tags-1:0]                 tag_free_onehot;
  logic               [ TagW-1:0]                 tag_alloc;
  logic                                           tag_available;
  logic                                           aw_in_ready;
  logic               [  AwW-1:0]                 aw_in_data;
  logic               [  AwW-1:0]                 aw_out_data;
  logic                                           burst_issue;

  logic                                           b_valid_q;
  logic               [ TagW-1:0]                 b_tag_q;
  axi_resp_e                                      b_resp_q;
  logic               [SlotW-1:0]                 b_slot;
  logic                                           b_error;

  // Command intake and slot table
  assign take_info.kind    = command_q.kind;
  assign take_info.region  = command_q.xfer.region;
  assign take_info.payload = command_q.payload;

  hn_dma_slots #(
      .CMD_T    (hn_dma_write_cmd_t),
      .INFO_T   (hn_dma_write_slot_t),
      .SLOTS    (Slots),
      .SLOT_W   (SlotW),
      .PENDING_W(PendingW)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_dma_write_valid),
      .cmd_ready     (dma_cmd_write_ready),
      .cmd           (cmd_dma_write_cmd),
      .cancel_valid  (cmd_dma_cancel_valid),
      .cancel_seq    (cmd_dma_cancel_seq),
      .command       (command_q),
      .take_ready    (walk_job_ready),
      .take          (cmd_take),
      .take_slot     (slot_alloc),
      .take_info     (take_info),
      .count_valid   ({1'b0, burst_issue}),
      .count_slot    ({SlotW'(0), item_slot}),
      .retire_valid  ({1'b0, b_valid_q}),
      .retire_slot   ({SlotW'(0), b_slot}),
      .issued_valid  ({1'b0, issued_valid}),
      .issued_slot   ({SlotW'(0), issued_slot}),
      .error_valid   (b_error),
      .error_slot    (b_slot),
      .error_resp    (b_resp_q),
      .error_address ({tag_address_q[b_tag_q], 4'b0000}),
      .ecc_valid     (ecc_valid),
      .ecc_slot      (ecc_slot),
      .ecc_location  (ecc_location),
      .slot_info     (slot_info),
      .slot_seq      (slot_seq_unused),
      .slot_cancelled(slot_cancelled),
      .done_valid    (dma_cmd_write_done_valid),
      .done          (dma_cmd_write_done),
      .active        (engine_active),
      .idle          (write_idle)
  );

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_kind[slot]    = slot_info[slot].kind;
      slot_region[slot]  = slot_info[slot].region;
      slot_payload[slot] = slot_info[slot].payload;
    end
  end

  // Shape the walk from the command; stores have no padding
  always_comb begin
    walk_job = tile_job(command_q.xfer, 1'b0);
    case (command_q.kind)
      DMA_WRITE_TILE: walk_job = tile_job(command_q.xfer, 1'b0);
      DMA_WRITE_RECORD: walk_job.run_words = DMA_RUN_WORDS_W'(DMA_RECORD_WORDS);
      default: walk_job.run_words = DMA_RUN_WORDS_W'(1);
    endcase
    if (command_q.kind != DMA_WRITE_TILE) begin
      walk_job.merge  = 1'b0;
      walk_job.count1 = 16'd1;
      walk_job.count2 = 16'd1;
      walk_job.count3 = 16'd1;
    end
  end

  hn_dma_walk #(
      .SLOT_W(SlotW)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (cmd_take),
      .job_ready  (walk_job_ready),
      .job_slot   (slot_alloc),
      .job        (walk_job),
      .walk_slot  (walk_slot),
      .walk_cancel(slot_cancelled[walk_slot]),
      .run_valid  (run_valid),
      .run_ready  (run_ready),
      .run_slot   (run_slot),
      .run        (run)
  );

  // The run queue level has no use here
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .WIDTH(RunW),
      .DEPTH(2)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_valid),
      .in_ready (run_ready),
      .in_data  ({run_slot, run}),
      .out_valid(split_run_valid),
      .out_ready(split_run_ready),
      .out_data (split_run_data),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The held item is read only on the weight path of the read engine
  /* verilator lint_off PINCONNECTEMPTY */
  hn_dma_split #(
      .SLOT_W     (SlotW),
      .BURST_WORDS(DMA_WRITE_BURST_WORDS)
  ) u_split (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_valid   (split_run_valid),
      .run_ready   (split_run_ready),
      .run_slot    (split_run_data[RunW-1-:SlotW]),
      .run         (split_run_data[$bits(hn_dma_run_t)-1:0]),
      .split_slot  (split_slot),
      .split_cancel(slot_cancelled[split_slot]),
      .item_valid  (item_valid),
      .item_present(),
      .item_ready  (item_ready),
      .item_slot   (item_slot),
      .item        (item),
      .item_cancel (slot_cancelled[item_slot]),
      .issued_valid(issued_valid),
      .issued_slot (issued_slot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pick the lowest free tag
  assign tag_free_onehot = ~tag_busy_q & (tag_busy_q + 1'b1);
  assign tag_available   = ~&tag_busy_q;

  always_comb begin
    tag_alloc = '0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (tag_free_onehot[tag]) begin
        tag_alloc = TagW'(tag);
      end
    end
  end

  // Issue the address and queue the burst for its data together
  assign burst_issue = item_valid & tag_available & aw_in_ready & wburst_ready;
  assign item_ready = burst_issue;

  assign wburst_valid = burst_issue;
  assign wburst.slot = item_slot;
  assign wburst.offset = item.address[3:0];
  assign wburst.words = item.words;
  assign wburst.index = item.index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (burst_issue && tag_alloc == TagW'(tag)) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (b_valid_q && b_tag_q == TagW'(tag)) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
    end
  end

  for (genvar tag = 0; tag < Tags; tag++) begin : g_tag
    always_ff @(posedge clk) begin
      if (burst_issue && tag_alloc == TagW'(tag)) begin
        tag_slot_q[tag]    <= item_slot;
        tag_address_q[tag] <= item.address[AXI_ADDR_W-1:4];
      end
    end
  end

  assign aw_in_data = {
    AXI_ID_W'(tag_alloc),
    item.address[AXI_ADDR_W-1:4],
    4'b0000,
    8'(item_beats(item.address[3], item.words) - 1'b1)
  };

  hn_pointer_skid #(
      .WIDTH(AwW)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (burst_issue),
      .in_ready (aw_in_ready),
      .in_data  (aw_in_data),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out_data)
  );

  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen} = aw_out_data;

  // Register every write response; the engine always has room for it once out of reset
  assign m_axi_bready = engine_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  // Load the response whenever ready, so that the port valid reaches no enable. A response loaded
  // with the valid low is read by nothing, because every use of it is qualified by b_valid_q.
  always_ff @(posedge clk) begin
    if (m_axi_bready) begin
      b_tag_q  <= TagW'(m_axi_bid);
      b_resp_q <= axi_resp_e'(m_axi_bresp);
    end
  end

  assign b_slot  = tag_slot_q[b_tag_q];
  assign b_error = b_valid_q && (b_resp_q != AXI_RESP_OKAY);

endmodule
