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
    output logic                                            wburst_valid,
    input  logic                                            wburst_ready,
    output hn_dma_wburst_t                                  wburst,
    output hn_dma_write_kind_e [DMA_WRITE_SLOTS-1:0]        slot_kind,
    output hn_region_t         [DMA_WRITE_SLOTS-1:0]        slot_region,
    output logic               [DMA_WRITE_SLOTS-1:0][255:0] slot_payload,
    output logic               [DMA_WRITE_SLOTS-1:0]        slot_cancelled,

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
  logic               [Slots-1:0]                 slot_busy_q;
  hn_dma_write_kind_e [Slots-1:0]                 slot_kind_q;
  hn_seq_t            [Slots-1:0]                 slot_seq_q;
  hn_region_t         [Slots-1:0]                 slot_region_q;
  logic               [Slots-1:0][         255:0] slot_payload_q;
  logic               [Slots-1:0]                 slot_cancelled_q;
  logic               [Slots-1:0]                 slot_issued_q;
  logic               [Slots-1:0][  PendingW-1:0] slot_pending_q;
  logic               [Slots-1:0]                 slot_error_q;
  axi_resp_e          [Slots-1:0]                 slot_resp_q;
  logic               [Slots-1:0][AXI_ADDR_W-1:0] slot_address_q;

  logic                                           active_q;
  logic               [Slots-1:0]                 slot_free;
  logic               [Slots-1:0]                 slot_alloc_onehot;
  logic               [SlotW-1:0]                 slot_alloc;
  logic                                           cmd_take;
  logic                                           command_valid_q;
  logic                                           command_cancelled_q;
  logic                                           command_drop;
  // The payload size follows from the kind
  /* verilator lint_off UNUSEDSIGNAL */
  hn_dma_write_cmd_t                              command_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [Slots-1:0]                 slot_closing;
  logic               [Slots-1:0]                 slot_close_onehot;
  logic               [SlotW-1:0]                 slot_close;
  logic                                           close_valid;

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

  // Take a command when a slot is free and the walker is idle
  assign slot_free = ~slot_busy_q;
  assign slot_alloc_onehot = slot_free & (~slot_free + 1'b1);

  always_comb begin
    slot_alloc = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_alloc_onehot[slot]) begin
        slot_alloc = SlotW'(slot);
      end
    end
  end

  // Accept nothing until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Hold each command one cycle so its walk shape is computed from a register
  assign command_drop = command_valid_q & command_cancelled_q;
  assign cmd_take = command_valid_q & ~command_cancelled_q & walk_job_ready & (slot_free != '0);
  assign dma_cmd_write_ready = active_q & (~command_valid_q | cmd_take | command_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q     <= 1'b0;
      command_cancelled_q <= 1'b0;
    end else if (dma_cmd_write_ready) begin
      command_valid_q <= cmd_dma_write_valid;
      command_cancelled_q <= cmd_dma_cancel_valid && seq_cancelled(
          cmd_dma_write_cmd.seq, cmd_dma_cancel_seq
      );
    end else if (cmd_dma_cancel_valid && seq_cancelled(command_q.seq, cmd_dma_cancel_seq)) begin
      command_cancelled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_cmd_write_ready && cmd_dma_write_valid) begin
      command_q <= cmd_dma_write_cmd;
    end
  end

  // Close a slot once its last burst is issued and every response is back
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_closing[slot] = slot_busy_q[slot] && slot_issued_q[slot] && (slot_pending_q[slot] == '0);
    end
  end

  assign slot_close_onehot = slot_closing & (~slot_closing + 1'b1);
  assign close_valid = slot_closing != '0;

  always_comb begin
    slot_close = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_close_onehot[slot]) begin
        slot_close = SlotW'(slot);
      end
    end
  end

  // Update slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q      <= '0;
      slot_cancelled_q <= '0;
      slot_issued_q    <= '0;
      slot_pending_q   <= '0;
      slot_error_q     <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        logic [PendingW-1:0] pending;
        pending = slot_pending_q[slot];
        if (burst_issue && item_slot == SlotW'(slot)) begin
          pending = pending + 1'b1;
        end
        if (b_valid_q && b_slot == SlotW'(slot)) begin
          pending = pending - 1'b1;
        end
        slot_pending_q[slot] <= pending;

        if (cmd_take && slot_alloc == SlotW'(slot)) begin
          slot_busy_q[slot] <= 1'b1;
          slot_cancelled_q[slot] <= cmd_dma_cancel_valid && seq_cancelled(
              command_q.seq, cmd_dma_cancel_seq
          );
          slot_issued_q[slot] <= 1'b0;
          slot_error_q[slot] <= 1'b0;
        end else begin
          if (close_valid && slot_close == SlotW'(slot)) begin
            slot_busy_q[slot] <= 1'b0;
          end
          if (cmd_dma_cancel_valid && slot_busy_q[slot] && seq_cancelled(
                  slot_seq_q[slot], cmd_dma_cancel_seq
              )) begin
            slot_cancelled_q[slot] <= 1'b1;
          end
          if (issued_valid && issued_slot == SlotW'(slot)) begin
            slot_issued_q[slot] <= 1'b1;
          end
          if (b_error && b_slot == SlotW'(slot) && !slot_error_q[slot]) begin
            slot_error_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (cmd_take && slot_alloc == SlotW'(slot)) begin
        slot_kind_q[slot]    <= command_q.kind;
        slot_seq_q[slot]     <= command_q.seq;
        slot_region_q[slot]  <= command_q.xfer.region;
        slot_payload_q[slot] <= command_q.payload;
        slot_resp_q[slot]    <= AXI_RESP_OKAY;
        slot_address_q[slot] <= '0;
      end else if (b_error && b_slot == SlotW'(slot) && !slot_error_q[slot]) begin
        slot_resp_q[slot]    <= b_resp_q;
        slot_address_q[slot] <= {tag_address_q[b_tag_q], 4'b0000};
      end
    end
  end

  assign slot_kind = slot_kind_q;
  assign slot_region = slot_region_q;
  assign slot_payload = slot_payload_q;
  assign slot_cancelled = slot_cancelled_q;

  // Send one response per closed slot that was not cancelled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_write_done_valid <= 1'b0;
    end else begin
      dma_cmd_write_done_valid <= close_valid && !slot_cancelled_q[slot_close];
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid) begin
      dma_cmd_write_done.error <= slot_error_q[slot_close];
      dma_cmd_write_done.resp <= slot_resp_q[slot_close];
      dma_cmd_write_done.seq <= slot_seq_q[slot_close];
      dma_cmd_write_done.address <= slot_address_q[slot_close];
    end
  end

  assign write_idle = (slot_busy_q == '0) && !command_valid_q;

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
      .walk_cancel(slot_cancelled_q[walk_slot]),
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
      .split_cancel(slot_cancelled_q[split_slot]),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item_slot   (item_slot),
      .item        (item),
      .item_cancel (slot_cancelled_q[item_slot]),
      .issued_valid(issued_valid),
      .issued_slot (issued_slot)
  );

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

  hn_skid #(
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
  assign m_axi_bready = active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_tag_q  <= TagW'(m_axi_bid);
      b_resp_q <= axi_resp_e'(m_axi_bresp);
    end
  end

  assign b_slot  = tag_slot_q[b_tag_q];
  assign b_error = b_valid_q && (b_resp_q != AXI_RESP_OKAY);

endmodule
