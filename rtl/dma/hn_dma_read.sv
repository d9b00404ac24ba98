// DMA read engine

module hn_dma_read
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands and responses
    input  logic                    cmd_dma_read_valid,
    output logic                    dma_cmd_read_ready,
    input  hn_dma_read_cmd_t        cmd_dma_read_cmd,
    output logic                    dma_cmd_read_done_valid,
    output hn_dma_rsp_t             dma_cmd_read_done,
    output logic                    dma_cmd_desc_valid,
    output hn_desc_beat_t           dma_cmd_desc_beat,
    output logic                    dma_cmd_sem_valid,
    output logic             [31:0] dma_cmd_sem_value,
    input  logic                    cmd_dma_cancel_valid,
    input  hn_seq_t                 cmd_dma_cancel_seq,

    // AXI4 read channels
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Landing
    output logic                                  land_beat_valid,
    output logic                                  land_beat_pending,
    input  logic                                  land_beat_ready,
    output hn_dma_land_op_t                       land_beat_op,
    output logic                                  land_pad_valid,
    input  logic                                  land_pad_ready,
    output hn_dma_land_op_t                       land_pad_op,
    output hn_region_t      [ DMA_READ_SLOTS-1:0] slot_region,
    output logic            [ DMA_READ_SLOTS-1:0] slot_cancelled,
    input  logic                                  land_retire_valid,
    input  logic            [DMA_READ_SLOT_W-1:0] land_retire_slot,

    // Weight ring
    output logic                    dma_wpath_reserve_valid,
    input  logic                    wpath_dma_reserve_ready,
    output logic [             4:0] dma_wpath_reserve_beats,
    input  logic [WRING_SLOT_W-1:0] wpath_dma_reserve_slot,
    output logic                    dma_wpath_write_valid,
    output logic [WRING_SLOT_W-1:0] dma_wpath_write_slot,
    output logic [  AXI_DATA_W-1:0] dma_wpath_write_data,

    output logic read_idle
);

  localparam int Slots = DMA_READ_SLOTS;
  localparam int SlotW = DMA_READ_SLOT_W;
  localparam int Tags = DMA_READ_TAGS;
  localparam int TagW = DMA_READ_TAG_W;
  localparam int RunW = SlotW + $bits(hn_dma_run_t);
  localparam int WeightW = SlotW + AXI_ADDR_W + DMA_RUN_WORDS_W;
  localparam int ArW = AXI_ID_W + AXI_ADDR_W + 8;

  // ---------------------------------------------------------------------------
  // Command slots
  // ---------------------------------------------------------------------------

  hn_dma_read_slot_t [           Slots-1:0]                 slot_info;
  hn_seq_t           [           Slots-1:0]                 slot_seq;
  logic                                                     engine_active;
  logic                                                     cmd_take;
  logic              [           SlotW-1:0]                 slot_alloc;
  // The slot table reads the sequence number
  /* verilator lint_off UNUSEDSIGNAL */
  hn_dma_read_cmd_t                                         command_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_dma_read_slot_t                                        take_info;

  // Events from the pipeline
  logic              [                 1:0]                 count_valid;
  logic              [                 1:0][     SlotW-1:0] count_slot;
  logic                                                     direct_retire_valid;
  logic              [           SlotW-1:0]                 direct_retire_slot;
  logic              [                 1:0]                 issued_valid;
  logic              [                 1:0][     SlotW-1:0] issued_slot;
  logic                                                     error_valid;
  logic              [           SlotW-1:0]                 error_slot;
  axi_resp_e                                                error_resp;
  logic              [      AXI_ADDR_W-1:0]                 error_address;

  // Walker and splitter
  logic                                                     take_weights;
  logic                                                     take_ready;
  logic                                                     walk_job_valid;
  logic                                                     walk_job_ready;
  hn_dma_walk_job_t                                         walk_job;
  logic              [           SlotW-1:0]                 walk_slot;
  logic                                                     run_valid;
  logic                                                     run_ready;
  logic              [           SlotW-1:0]                 run_slot;
  hn_dma_run_t                                              run;
  logic                                                     split_run_valid;
  logic                                                     split_run_ready;
  logic              [            RunW-1:0]                 split_run_data;
  logic                                                     queue_in_valid;
  logic                                                     queue_in_ready;
  logic                                                     queue_out_valid;
  logic              [            RunW-1:0]                 queue_out_data;
  logic                                                     run_bypass;
  logic              [           SlotW-1:0]                 split_slot;
  logic                                                     item_valid;
  logic                                                     item_ready;
  logic              [           SlotW-1:0]                 item_slot;
  // The splitter reports the last item itself
  /* verilator lint_off UNUSEDSIGNAL */
  hn_dma_item_t                                             item;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_dma_dest_e                                             item_dest;
  logic                                                     item_burst;

  // Weight lane
  logic                                                     weight_in_valid;
  logic                                                     weight_in_ready;
  logic              [         WeightW-1:0]                 weight_in_data;
  logic                                                     weight_run_valid;
  logic                                                     weight_run_ready;
  logic              [         WeightW-1:0]                 weight_run_data;
  hn_dma_run_t                                              weight_run;
  logic              [           SlotW-1:0]                 weight_split_slot;
  logic                                                     weight_item_valid;
  logic              [           SlotW-1:0]                 weight_item_slot;
  // The splitter reports the last item itself, and weight runs have no padding
  /* verilator lint_off UNUSEDSIGNAL */
  hn_dma_item_t                                             weight_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                     weight_issue;
  logic                                                     weight_claim;
  logic                                                     weight_item_present;
  logic              [           SlotW-1:0]                 issue_slot;
  logic              [      AXI_ADDR_W-1:2]                 issue_address;
  logic              [DMA_ITEM_WORDS_W-1:0]                 issue_words;
  hn_dma_dest_e                                             issue_dest;

  // Tags
  logic              [            Tags-1:0]                 tag_busy_q;
  hn_dma_read_tag_t  [            Tags-1:0]                 tag_entry_q;
  logic              [            Tags-1:0][AXI_ADDR_W-1:4] tag_address_q;
  logic              [            Tags-1:0][           3:0] tag_beat_q;
  logic              [            Tags-1:0]                 tag_free_onehot;
  logic              [            TagW-1:0]                 tag_alloc;
  logic                                                     tag_available;
  hn_dma_read_tag_t                                         tag_new;

  // Read address
  logic                                                     ar_in_valid;
  logic                                                     ar_in_ready;
  logic              [             ArW-1:0]                 ar_in_data;
  logic              [             ArW-1:0]                 ar_out_data;
  logic                                                     burst_ready;
  logic                                                     burst_issue;
  logic                                                     reserved_q;
  logic              [    WRING_SLOT_W-1:0]                 reserved_slot_q;

  // Read data
  logic                                                     r_valid_q;
  logic              [            TagW-1:0]                 r_tag_q;
  logic              [      AXI_DATA_W-1:0]                 r_data_q;
  axi_resp_e                                                r_resp_q;
  logic                                                     r_last_q;
  logic                                                     r_take;
  logic                                                     r_advance;
  hn_dma_read_tag_t                                         r_entry;
  logic              [                 3:0]                 r_beat;
  logic                                                     r_cancelled;
  logic                                                     r_error;
  logic              [                 5:0]                 r_half;
  logic                                                     r_low_valid;
  logic                                                     r_high_valid;

  // Command intake and slot table
  assign take_info.kind   = command_q.kind;
  assign take_info.region = command_q.xfer.region;

  hn_dma_slots #(
      .CMD_T    (hn_dma_read_cmd_t),
      .INFO_T   (hn_dma_read_slot_t),
      .SLOTS    (Slots),
      .SLOT_W   (SlotW),
      .PENDING_W(DMA_PENDING_W)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_dma_read_valid),
      .cmd_ready     (dma_cmd_read_ready),
      .cmd           (cmd_dma_read_cmd),
      .cancel_valid  (cmd_dma_cancel_valid),
      .cancel_seq    (cmd_dma_cancel_seq),
      .command       (command_q),
      .take_ready    (take_ready),
      .take          (cmd_take),
      .take_slot     (slot_alloc),
      .take_info     (take_info),
      .count_valid   (count_valid),
      .count_slot    (count_slot),
      .retire_valid  ({direct_retire_valid, land_retire_valid}),
      .retire_slot   ({direct_retire_slot, land_retire_slot}),
      .issued_valid  (issued_valid),
      .issued_slot   (issued_slot),
      .error_valid   (error_valid),
      .error_slot    (error_slot),
      .error_resp    (error_resp),
      .error_address (error_address),
      .ecc_valid     (1'b0),
      .ecc_slot      ('0),
      .ecc_location  ('0),
      .slot_info     (slot_info),
      .slot_seq      (slot_seq),
      .slot_cancelled(slot_cancelled),
      .done_valid    (dma_cmd_read_done_valid),
      .done          (dma_cmd_read_done),
      .active        (engine_active),
      .idle          (read_idle)
  );

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_region[slot] = slot_info[slot].region;
    end
  end

  // ---------------------------------------------------------------------------
  // Address generation
  // ---------------------------------------------------------------------------

  // Send weight reads to their own lane, so that one waiting for ring space holds back no other read
  assign take_weights = (command_q.kind == DMA_READ_WEIGHTS);
  assign take_ready = take_weights ? weight_in_ready : walk_job_ready;
  assign walk_job_valid = cmd_take & ~take_weights;
  assign weight_in_valid = cmd_take & take_weights;
  assign weight_in_data = {
    slot_alloc, command_q.xfer.address[AXI_ADDR_W-1:0], command_q.bytes[31:3]
  };

  // Shape the walk from the command
  always_comb begin
    walk_job = tile_job(command_q.xfer, 1'b1);
    case (command_q.kind)
      DMA_READ_TILE: walk_job = tile_job(command_q.xfer, 1'b1);
      DMA_READ_DESC: walk_job.run_words = DMA_RUN_WORDS_W'(DMA_DESC_WORDS);
      default: walk_job.run_words = DMA_RUN_WORDS_W'(1);
    endcase
    if (command_q.kind != DMA_READ_TILE) begin
      walk_job.merge       = 1'b0;
      walk_job.count1      = 16'd1;
      walk_job.count2      = 16'd1;
      walk_job.count3      = 16'd1;
      walk_job.pad_before1 = '0;
      walk_job.pad_after1  = '0;
      walk_job.pad_before2 = '0;
      walk_job.pad_after2  = '0;
    end
  end

  hn_dma_walk #(
      .SLOT_W(SlotW)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (walk_job_valid),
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

  // Queue runs while the splitter is busy. An empty queue hands the run straight to the splitter,
  // which saves a cycle on every descriptor and weight read. The splitter ready then reaches the
  // walker step enables, but it is a short chain of control gates from registers.
  assign run_bypass = ~queue_out_valid & split_run_ready;
  assign queue_in_valid = run_valid & ~run_bypass;
  assign run_ready = run_bypass | queue_in_ready;
  assign split_run_valid = queue_out_valid | run_valid;
  assign split_run_data = queue_out_valid ? queue_out_data : {run_slot, run};

  // The run queue level has no use here
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .WIDTH(RunW),
      .DEPTH(2)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_in_valid),
      .in_ready (queue_in_ready),
      .in_data  ({run_slot, run}),
      .out_valid(queue_out_valid),
      .out_ready(split_run_ready),
      .out_data (queue_out_data),
      .level    ()
  );

  // The held item is read only on the weight path
  hn_dma_split #(
      .SLOT_W     (SlotW),
      .BURST_WORDS(DMA_READ_BURST_WORDS)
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
      .issued_valid(issued_valid[0]),
      .issued_slot (issued_slot[0])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Queue weight reads in command order behind the one being split
  // The queue level has no use here
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .WIDTH(WeightW),
      .DEPTH(DMA_WEIGHT_QUEUE)
  ) u_weight_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (weight_in_valid),
      .in_ready (weight_in_ready),
      .in_data  (weight_in_data),
      .out_valid(weight_run_valid),
      .out_ready(weight_run_ready),
      .out_data (weight_run_data),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign weight_run.pad     = 1'b0;
  assign weight_run.last    = 1'b1;
  assign weight_run.address = weight_run_data[DMA_RUN_WORDS_W+:AXI_ADDR_W];
  assign weight_run.words   = weight_run_data[DMA_RUN_WORDS_W-1:0];
  assign weight_run.index   = '0;

  hn_dma_split #(
      .SLOT_W     (SlotW),
      .BURST_WORDS(DMA_READ_BURST_WORDS)
  ) u_weight_split (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_valid   (weight_run_valid),
      .run_ready   (weight_run_ready),
      .run_slot    (weight_run_data[WeightW-1-:SlotW]),
      .run         (weight_run),
      .split_slot  (weight_split_slot),
      .split_cancel(slot_cancelled[weight_split_slot]),
      .item_valid  (weight_item_valid),
      .item_present(weight_item_present),
      .item_ready  (weight_issue),
      .item_slot   (weight_item_slot),
      .item        (weight_item),
      .item_cancel (slot_cancelled[weight_item_slot]),
      .issued_valid(issued_valid[1]),
      .issued_slot (issued_slot[1])
  );

  // ---------------------------------------------------------------------------
  // Burst issue
  // ---------------------------------------------------------------------------

  always_comb begin
    case (slot_info[item_slot].kind)
      DMA_READ_DESC: item_dest = DMA_DEST_DESC;
      DMA_READ_SEM: item_dest = DMA_DEST_SEM;
      default: item_dest = DMA_DEST_TILE;
    endcase
  end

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

  // Reserve ring slots for a weight burst one cycle ahead of its address, so the ring handshake stays off the issue path
  assign burst_ready = tag_available & ar_in_ready;
  assign dma_wpath_reserve_valid = weight_item_valid & ~reserved_q;
  assign dma_wpath_reserve_beats = 5'(item_beats(weight_item.address[3], weight_item.words));

  // Give a reserved weight burst the address channel first; it cannot take two cycles in a row
  assign weight_issue = weight_item_valid & reserved_q & burst_ready;

  // Hold the other item back whenever a reserved weight item is held, cancelled or not. The cancel
  // lookup then stays off the path into the splitter, and a cancel costs at most one idle cycle.
  assign weight_claim = weight_item_present & reserved_q;
  assign item_burst = item_valid & ~item.pad & burst_ready & ~weight_claim;
  assign burst_issue = weight_issue | item_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= 1'b0;
    end else if (weight_issue || !weight_item_valid) begin
      reserved_q <= 1'b0;
    end else if (dma_wpath_reserve_valid && wpath_dma_reserve_ready) begin
      reserved_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_wpath_reserve_valid && wpath_dma_reserve_ready) begin
      reserved_slot_q <= wpath_dma_reserve_slot;
    end
  end

  // Padding goes straight to the landing queue
  assign land_pad_valid = item_valid & item.pad;
  assign land_pad_op.slot = item_slot;
  assign land_pad_op.item_last = 1'b1;
  assign land_pad_op.low_valid = 1'b1;
  assign land_pad_op.high_valid = item.words > DMA_ITEM_WORDS_W'(1);
  assign land_pad_op.index = item.index;
  assign land_pad_op.data = '0;

  assign item_ready = item.pad ? land_pad_ready : item_burst;

  // Count every issued item against its slot
  assign count_valid = {weight_issue, item_valid & item_ready};
  assign count_slot = {weight_item_slot, item_slot};

  // Select the burst to issue
  assign issue_slot = weight_issue ? weight_item_slot : item_slot;
  assign issue_address = weight_issue ? weight_item.address[AXI_ADDR_W-1:2]
                                      : item.address[AXI_ADDR_W-1:2];
  assign issue_words = weight_issue ? weight_item.words : item.words;
  assign issue_dest = weight_issue ? DMA_DEST_WEIGHTS : item_dest;

  // Fill the tag entry
  always_comb begin
    tag_new.slot       = issue_slot;
    tag_new.dest       = issue_dest;
    tag_new.first_half = issue_address[3];
    tag_new.words      = 6'(issue_words);
    case (issue_dest)
      DMA_DEST_DESC: tag_new.base = GB_INDEX_W'(issue_address[DESC_BEAT_W+3:4]);
      DMA_DEST_WEIGHTS: tag_new.base = GB_INDEX_W'(reserved_slot_q);
      DMA_DEST_SEM: tag_new.base = GB_INDEX_W'(issue_address[3:2]);
      default: tag_new.base = item.index;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (burst_issue && tag_alloc == TagW'(tag)) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (r_take && r_last_q && r_tag_q == TagW'(tag)) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
    end
  end

  for (genvar tag = 0; tag < Tags; tag++) begin : g_tag
    always_ff @(posedge clk) begin
      if (burst_issue && tag_alloc == TagW'(tag)) begin
        tag_entry_q[tag]   <= tag_new;
        tag_address_q[tag] <= issue_address[AXI_ADDR_W-1:4];
      end
    end

    always_ff @(posedge clk) begin
      if (burst_issue && tag_alloc == TagW'(tag)) begin
        tag_beat_q[tag] <= '0;
      end else if (r_take && r_tag_q == TagW'(tag)) begin
        tag_beat_q[tag] <= tag_beat_q[tag] + 1'b1;
      end
    end
  end

  // Send the address through a skid buffer
  assign ar_in_valid = burst_issue;
  assign ar_in_data = {
    AXI_ID_W'(tag_alloc),
    issue_address[AXI_ADDR_W-1:4],
    4'b0000,
    8'(item_beats(issue_address[3], issue_words) - 1'b1)
  };

  hn_pointer_skid #(
      .WIDTH(ArW)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ar_in_valid),
      .in_ready (ar_in_ready),
      .in_data  (ar_in_data),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out_data)
  );

  assign {m_axi_arid, m_axi_araddr, m_axi_arlen} = ar_out_data;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Register each beat before the tag lookup
  assign m_axi_rready = engine_active & (~r_valid_q | r_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (m_axi_rready) begin
      r_valid_q <= m_axi_rvalid;
    end
  end

  // Load the beat whenever ready, so that the port valid reaches no enable. A word loaded with the
  // valid low is read by nothing, because every use of it is qualified by r_valid_q.
  always_ff @(posedge clk) begin
    if (m_axi_rready) begin
      r_tag_q  <= TagW'(m_axi_rid);
      r_data_q <= m_axi_rdata;
      r_resp_q <= axi_resp_e'(m_axi_rresp);
      r_last_q <= m_axi_rlast;
    end
  end

  // Look up the destination
  assign r_entry = tag_entry_q[r_tag_q];
  assign r_beat = tag_beat_q[r_tag_q];
  assign r_cancelled = slot_cancelled[r_entry.slot];
  assign r_error = (r_resp_q != AXI_RESP_OKAY);
  assign r_advance = (r_entry.dest != DMA_DEST_TILE) | land_beat_ready;
  assign r_take = r_valid_q & r_advance;

  // Place the two words of a tile beat; an error beat or a cancelled slot writes nothing
  assign r_half = {1'b0, r_beat, 1'b0} - 6'(r_entry.first_half);
  assign r_low_valid = !(r_beat == '0 && r_entry.first_half) && (r_half < r_entry.words);
  assign r_high_valid = (r_half + 1'b1) < r_entry.words;

  assign land_beat_valid = r_valid_q & (r_entry.dest == DMA_DEST_TILE);
  assign land_beat_pending = r_valid_q;
  assign land_beat_op.slot = r_entry.slot;
  assign land_beat_op.item_last = r_last_q;
  assign land_beat_op.low_valid = r_low_valid & ~r_error & ~r_cancelled;
  assign land_beat_op.high_valid = r_high_valid & ~r_error & ~r_cancelled;
  assign land_beat_op.index = r_entry.base + GB_INDEX_W'({r_beat, 1'b0}) - GB_INDEX_W'(r_entry.first_half);
  assign land_beat_op.data = r_data_q;

  // Retire direct destinations at their last beat
  assign direct_retire_valid = r_take & r_last_q & (r_entry.dest != DMA_DEST_TILE);
  assign direct_retire_slot = r_entry.slot;

  // Record errors
  assign error_valid = r_take & r_error;
  assign error_slot = r_entry.slot;
  assign error_resp = r_resp_q;
  assign error_address = {tag_address_q[r_tag_q], 4'b0000};

  // Register the direct outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_desc_valid    <= 1'b0;
      dma_cmd_sem_valid     <= 1'b0;
      dma_wpath_write_valid <= 1'b0;
    end else begin
      dma_cmd_desc_valid    <= r_take && !r_cancelled && (r_entry.dest == DMA_DEST_DESC);
      dma_cmd_sem_valid     <= r_take && !r_cancelled && (r_entry.dest == DMA_DEST_SEM);
      dma_wpath_write_valid <= r_take && !r_cancelled && (r_entry.dest == DMA_DEST_WEIGHTS);
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      dma_cmd_desc_beat.seq  <= slot_seq[r_entry.slot];
      dma_cmd_desc_beat.beat <= r_entry.base[DESC_BEAT_W-1:0] + DESC_BEAT_W'(r_beat);
      dma_cmd_desc_beat.data <= r_data_q;
      dma_cmd_sem_value      <= r_data_q[32*r_entry.base[1:0]+:32];
      dma_wpath_write_slot   <= r_entry.base[WRING_SLOT_W-1:0] + WRING_SLOT_W'(r_beat);
      dma_wpath_write_data   <= r_data_q;
    end
  end

endmodule
