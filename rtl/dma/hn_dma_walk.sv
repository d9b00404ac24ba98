// DMA tile address walker

module hn_dma_walk
  import hn_pkg::*;
  import hn_dma_pkg::*;
#(
    parameter int SLOT_W = 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          job_valid,
    output logic                          job_ready,
    input  logic             [SLOT_W-1:0] job_slot,
    input  hn_dma_walk_job_t              job,
    output logic             [SLOT_W-1:0] walk_slot,
    input  logic                          walk_cancel,
    output logic                          run_valid,
    input  logic                          run_ready,
    output logic             [SLOT_W-1:0] run_slot,
    output hn_dma_run_t                   run
);

  localparam int PosW = 17;

  // A merged row never exceeds a region, so its products are sized to the largest region
  localparam int MergeW = GB_INDEX_W + 1;

  logic                       busy_q;
  logic                       setup_q;
  logic [       GB_INDEX_W:0] merge_columns_q;
  logic [         MergeW-1:0] merged_words;
  logic [         MergeW-1:0] lead_words;
  logic [         MergeW-1:0] trail_words;
  logic [                7:0] lead_columns_q;
  logic [                7:0] trail_columns_q;
  logic [         SLOT_W-1:0] slot_q;
  logic [DMA_RUN_WORDS_W-1:0] run_words_q;
  logic [DMA_RUN_WORDS_W-1:0] before_words_q;
  logic [DMA_RUN_WORDS_W-1:0] after_words_q;
  logic [DMA_RUN_WORDS_W-1:0] current_words;
  logic [               31:0] stride1_q;
  logic [               31:0] stride2_q;
  logic [               31:0] stride3_q;
  logic [           PosW-1:0] low1_q;
  logic [           PosW-1:0] high1_q;
  logic [           PosW-1:0] end1_q;
  logic [           PosW-1:0] low2_q;
  logic [           PosW-1:0] high2_q;
  logic [           PosW-1:0] end2_q;
  logic [               15:0] end3_q;
  logic [           PosW-1:0] pos1_q;
  logic [           PosW-1:0] pos2_q;
  logic [               15:0] pos3_q;
  logic [     AXI_ADDR_W-1:0] column_address_q;
  logic [     AXI_ADDR_W-1:0] row_address_q;
  logic [     AXI_ADDR_W-1:0] plane_address_q;
  logic [     GB_INDEX_W-1:0] index_q;

  logic                       job_take;
  logic                       run_take;
  logic                       step;
  logic                       inside1;
  logic                       inside2;
  logic [           PosW-1:0] pos1_next;
  logic [           PosW-1:0] pos2_next;
  logic [               15:0] pos3_next;
  logic                       wrap1;
  logic                       wrap2;
  logic                       wrap3;
  logic [     AXI_ADDR_W-1:0] column_step;
  logic [     AXI_ADDR_W-1:0] row_step;
  logic [     AXI_ADDR_W-1:0] plane_step;
  logic [     AXI_ADDR_W-1:0] row_start;

  // Accept a job when idle
  assign job_ready = ~busy_q;
  assign job_take = job_valid & job_ready;
  assign run_take = run_valid & run_ready;
  assign step = run_take & ~walk_cancel;

  // Classify the current position
  assign inside1 = (pos1_q >= low1_q) && (pos1_q < high1_q);
  assign inside2 = (pos2_q >= low2_q) && (pos2_q < high2_q);
  assign pos1_next = pos1_q + 1'b1;
  assign pos2_next = pos2_q + 1'b1;
  assign pos3_next = pos3_q + 1'b1;
  assign wrap1 = (pos1_next == end1_q);

  // Size the run; padding columns of a merged row carry their own length
  always_comb begin
    if (inside1) begin
      current_words = run_words_q;
    end else if (pos1_q < low1_q) begin
      current_words = before_words_q;
    end else begin
      current_words = after_words_q;
    end
  end
  assign wrap2 = (pos2_next == end2_q);
  assign wrap3 = (pos3_next == end3_q);

  // Step addresses; each register loads from one adder or a neighbour register
  assign column_step = address_add(column_address_q, stride1_q);
  assign row_step = address_add(row_address_q, stride2_q);
  assign plane_step = address_add(plane_address_q, stride3_q);
  assign row_start = (pos2_next == low2_q) ? plane_address_q : row_step;

  // Present the current run; a cancelled job ends with an empty last run
  assign walk_slot = slot_q;
  assign run_valid = busy_q & ~setup_q;
  assign run_slot = slot_q;
  assign run.pad = ~(inside1 & inside2);
  assign run.last = walk_cancel | (wrap1 & wrap2 & wrap3);
  assign run.address = column_address_q;
  assign run.words = walk_cancel ? '0 : current_words;
  assign run.index = index_q;

  // Size merged runs in their own width; a cast alone would widen the multiplier to the run width
  assign merged_words = MergeW'(merge_columns_q) * MergeW'(run_words_q[12:0]);
  assign lead_words = MergeW'(lead_columns_q) * MergeW'(run_words_q[12:0]);
  assign trail_words = MergeW'(trail_columns_q) * MergeW'(run_words_q[12:0]);

  // Spend one cycle after a merged job is taken sizing its runs, so the products start from
  // registers. Other jobs present their first run in the cycle after they are taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else if (job_take || setup_q) begin
      setup_q <= job_take & job.merge;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      merge_columns_q <= job.merge_columns;
      lead_columns_q  <= job.lead_columns;
      trail_columns_q <= job.trail_columns;
    end
  end

  // Track activity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (job_take || (run_take && run.last)) begin
      busy_q <= job_take;
    end
  end

  // Capture the job shape
  always_ff @(posedge clk) begin
    if (job_take) begin
      slot_q         <= job_slot;
      run_words_q    <= job.run_words;
      stride1_q      <= job.stride1;
      stride2_q      <= job.stride2;
      stride3_q      <= job.stride3;
      low1_q         <= PosW'(job.pad_before1);
      high1_q        <= PosW'(job.pad_before1) + PosW'(job.count1);
      end1_q         <= PosW'(job.pad_before1) + PosW'(job.count1) + PosW'(job.pad_after1);
      low2_q         <= PosW'(job.pad_before2);
      high2_q        <= PosW'(job.pad_before2) + PosW'(job.count2);
      end2_q         <= PosW'(job.pad_before2) + PosW'(job.count2) + PosW'(job.pad_after2);
      end3_q         <= job.count3;
      before_words_q <= job.run_words;
      after_words_q  <= job.run_words;
    end
    if (setup_q) begin
      run_words_q    <= DMA_RUN_WORDS_W'(merged_words);
      before_words_q <= DMA_RUN_WORDS_W'(lead_words);
      after_words_q  <= DMA_RUN_WORDS_W'(trail_words);
    end
  end

  // Walk the loops
  always_ff @(posedge clk) begin
    if (job_take) begin
      pos1_q           <= '0;
      pos2_q           <= '0;
      pos3_q           <= '0;
      column_address_q <= job.address;
      row_address_q    <= job.address;
      plane_address_q  <= job.address;
      index_q          <= '0;
    end else if (step) begin
      index_q <= index_q + GB_INDEX_W'(current_words);
      if (!wrap1) begin
        pos1_q <= pos1_next;
        column_address_q <= (pos1_next == low1_q) ? row_address_q : column_step;
      end else if (!wrap2) begin
        pos1_q           <= '0;
        pos2_q           <= pos2_next;
        row_address_q    <= row_start;
        column_address_q <= row_start;
      end else begin
        pos1_q           <= '0;
        pos2_q           <= '0;
        pos3_q           <= pos3_next;
        plane_address_q  <= plane_step;
        row_address_q    <= plane_step;
        column_address_q <= plane_step;
      end
    end
  end

endmodule
