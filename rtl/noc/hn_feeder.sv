// Activation feeder

module hn_feeder
  import hn_pkg::*;
#(
    parameter int FIFO_DEPTH = 8,
    parameter int ROW_WORDS  = 128
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic                          stop,
    input  logic                          start,
    input  hn_feeder_prog_t               start_program,
    input  logic             [      15:0] start_window_words,
    input  logic                          start_plane_small,
    input  logic             [      15:0] start_plane_words,
    input  logic                          layer_parity,
    input  logic             [      15:0] in_width,
    input  logic             [      15:0] in_height,
    input  hn_region_t                    input_region,
    output logic                          busy,
    output logic                          gbuf_valid,
    input  logic                          gbuf_ready,
    output hn_gb_req_t                    gbuf_req,
    input  logic                          rsp_valid,
    input  logic             [WORD_W-1:0] rsp_data,
    input  logic                          rsp_error,
    input  hn_gb_location_t               rsp_location,
    output logic                          ecc_valid,
    output hn_gb_ecc_fault_t              ecc_fault,
    output logic                          mesh_valid,
    input  logic                          mesh_ready,
    output hn_flit_t                      mesh_flit
);

  localparam int Latency = GB_READ_LATENCY;
  localparam int CreditWidth = $clog2(FIFO_DEPTH + 1);
  localparam logic [CreditWidth-1:0] CreditFull = CreditWidth'(FIFO_DEPTH);
  localparam int RowPointerWidth = $clog2(ROW_WORDS);
  localparam int RowCountWidth = $clog2(ROW_WORDS + 1);
  localparam logic [RowCountWidth-1:0] RowFull = RowCountWidth'(ROW_WORDS);
  localparam int RowReadLatency = 2;
  localparam int RowReadStage = Latency - RowReadLatency - 1;
  localparam int ReuseWidth = 2;

  if (RowReadStage < 0) begin : gen_latency_check
    $error("hn_feeder needs a buffer read latency of at least %0d", RowReadLatency + 1);
  end

  // A credit leaves at issue and returns the cycle after its flit leaves the output queue, so
  // reading one word a cycle takes the read latency plus two credits
  if (FIFO_DEPTH < Latency + 2) begin : gen_depth_check
    $error("hn_feeder needs an output queue of at least %0d words", Latency + 2);
  end

  typedef struct packed {
    logic reuse;
    logic keep;
    logic pad;
    hn_tag_t tag;
  } feed_entry_t;

  typedef struct packed {
    feed_entry_t entry;
    logic [GB_INDEX_W-1:0] index;
  } issue_entry_t;

  // Program held for the layer
  logic [3:0][15:0] count_last_q;
  logic [3:0][15:0] address_stride_q;
  logic [15:0] x_pass_step_q;
  logic [15:0] y_pass_step_q;
  logic [3:0] tag_row_select_q;
  logic [3:0] tag_col_select_q;
  logic row_all_q;
  logic col_all_q;

  // Walker state
  logic walk_valid_q;
  logic [3:0][15:0] loop_index_q;
  logic [3:0] loop_end;
  logic walk_last;
  logic [1:0] walk_level;
  logic walk_fire;
  logic walk_step;
  logic program_runs;

  logic [15:0] address_value;
  logic [15:0] x_value;
  logic [15:0] y_value;
  logic [TAG_ID_W-1:0] tag_row_value;
  logic [TAG_ID_W-1:0] tag_col_value;
  logic [3:0][15:0] x_stride;
  logic [3:0][15:0] y_stride;
  logic [3:0][TAG_ID_W-1:0] tag_row_stride;
  logic [3:0][TAG_ID_W-1:0] tag_col_stride;
  logic position_inside;

  // Issue queue
  issue_entry_t issue_in;
  logic issue_in_ready;
  logic issue_valid;
  issue_entry_t issue_head;
  logic [1:0] issue_level_unused;
  logic issue_fire;
  logic credit_ok;
  logic [CreditWidth-1:0] credit_q;

  // Read latency line
  logic [Latency-1:0] delay_valid_q;
  feed_entry_t [Latency-1:0] delay_entry_q;
  feed_entry_t delay_out;
  logic delay_push;
  hn_flit_t fifo_in_flit;
  logic fifo_in_ready;
  logic fifo_pop;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_level_unused;
  logic [20:0] program_unused;
  logic [3:0] checked_unused;

  // Row buffer
  logic [ReuseWidth-1:0] reuse_rows;
  logic [ReuseWidth-1:0] reuse_rows_q;
  logic [15:0] reuse_gap;
  logic [3:1] reuse_match;
  logic [3:1] reuse_fits;
  logic reuse_allowed;
  logic [15:0] rows_after;
  logic entry_reuse;
  logic entry_keep;
  logic head_reads;
  logic row_ok;
  logic [RowCountWidth-1:0] row_landed_q;
  logic [RowCountWidth-1:0] row_free_q;
  logic [RowPointerWidth-1:0] row_write_pointer_q;
  logic [RowPointerWidth-1:0] row_read_pointer_q;
  logic row_claim;
  logic row_reserve;
  logic row_land;
  logic row_write;
  logic row_read;
  logic row_rd_valid;
  logic [WORD_W-1:0] row_rd_data;

  assign program_runs = start_program.enable & (start_program.count0 != '0) & (start_program.count1 != '0)
      & (start_program.count2 != '0) & (start_program.count3 != '0);
  assign program_unused = {
    start_program.reserved,
    start_program.reserved_flags,
    start_program.tag_row_select[7:4],
    start_program.tag_col_select[7:4]
  };

  // Hold the program
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_last_q <= '0;
      address_stride_q <= '0;
      x_pass_step_q <= '0;
      y_pass_step_q <= '0;
      tag_row_select_q <= '0;
      tag_col_select_q <= '0;
      row_all_q <= 1'b0;
      col_all_q <= 1'b0;
    end else if (start) begin
      count_last_q <= {
        start_program.count3 - 16'd1,
        start_program.count2 - 16'd1,
        start_program.count1 - 16'd1,
        start_program.count0 - 16'd1
      };
      address_stride_q <= {
        start_program.stride3, start_program.stride2, start_program.stride1, start_program.stride0
      };
      x_pass_step_q <= start_program.x_pass_step;
      y_pass_step_q <= start_program.y_pass_step;
      tag_row_select_q <= start_program.tag_row_select[3:0];
      tag_col_select_q <= start_program.tag_col_select[3:0];
      row_all_q <= start_program.row_all;
      col_all_q <= start_program.col_all;
    end
  end

  // Find how many leading window rows each pass takes from the previous one. The program reuses R
  // rows when stride3 = (count0 - R) * stride0, so count0 * stride0 - stride3 = R * stride0.
  assign reuse_gap = start_window_words - start_program.stride3;
  assign reuse_match[1] = (reuse_gap == start_program.stride0);
  assign reuse_match[2] = (reuse_gap == {start_program.stride0[14:0], 1'b0});
  assign reuse_match[3] = (reuse_gap == start_program.stride0 + {start_program.stride0[14:0], 1'b0});
  assign reuse_fits[1] = start_plane_small & (start_plane_words <= 16'(ROW_WORDS));
  assign reuse_fits[2] = start_plane_small & (start_plane_words <= 16'(ROW_WORDS / 2));
  assign reuse_fits[3] = start_plane_small & (start_plane_words <= 16'(ROW_WORDS / 3));
  assign reuse_allowed = (start_program.count3 > 16'd1) & (start_program.x_pass_step == '0)
      & (start_program.y_pass_step == '0);

  always_comb begin
    reuse_rows = '0;
    for (int rows = 1; rows <= 3; rows++) begin
      if (reuse_allowed && reuse_match[rows] && reuse_fits[rows]
          && (start_program.count0 > 16'(rows))) begin
        reuse_rows = ReuseWidth'(rows);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_rows_q <= '0;
    end else if (start) begin
      reuse_rows_q <= reuse_rows;
    end
  end

  // Find the innermost loop that still has iterations
  always_comb begin
    for (int level = 0; level < 4; level++) begin
      loop_end[level] = (loop_index_q[level] == count_last_q[level]);
    end
    walk_last = &loop_end;
    casez (loop_end)
      4'b???0: walk_level = 2'd0;
      4'b??01: walk_level = 2'd1;
      4'b?011: walk_level = 2'd2;
      default: walk_level = 2'd3;
    endcase
  end

  assign walk_fire = walk_valid_q & issue_in_ready & ~stop & ~flush;
  assign walk_step = walk_fire & ~walk_last;

  // Walk the loop nest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
    end else if (flush || start || walk_fire) begin
      walk_valid_q <= ~flush & (start ? program_runs : ~walk_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_index_q <= '0;
    end else if (start || walk_step) begin
      for (int level = 0; level < 4; level++) begin
        if (start || (level < 32'(walk_level))) begin
          loop_index_q[level] <= '0;
        end else if (level == 32'(walk_level)) begin
          loop_index_q[level] <= loop_index_q[level] + 16'd1;
        end
      end
    end
  end

  // Running sums for address, position and tags
  assign x_stride = {x_pass_step_q, 16'd0, 16'd1, 16'd0};
  assign y_stride = {y_pass_step_q, 16'd1, 16'd0, 16'd0};

  always_comb begin
    for (int level = 0; level < 4; level++) begin
      tag_row_stride[level] = TAG_ID_W'(tag_row_select_q[level]);
      tag_col_stride[level] = TAG_ID_W'(tag_col_select_q[level]);
    end
  end

  hn_feeder_sum #(
      .WIDTH(16)
  ) u_address_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (start),
      .load_value   (start_program.base),
      .stride       (address_stride_q),
      .advance      (walk_step),
      .advance_level(walk_level),
      .value        (address_value)
  );

  hn_feeder_sum #(
      .WIDTH(16)
  ) u_x_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (start),
      .load_value   (start_program.x_start),
      .stride       (x_stride),
      .advance      (walk_step),
      .advance_level(walk_level),
      .value        (x_value)
  );

  hn_feeder_sum #(
      .WIDTH(16)
  ) u_y_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (start),
      .load_value   (start_program.y_start),
      .stride       (y_stride),
      .advance      (walk_step),
      .advance_level(walk_level),
      .value        (y_value)
  );

  hn_feeder_sum #(
      .WIDTH(TAG_ID_W)
  ) u_tag_row_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (start),
      .load_value   (start_program.tag_row_base),
      .stride       (tag_row_stride),
      .advance      (walk_step),
      .advance_level(walk_level),
      .value        (tag_row_value)
  );

  hn_feeder_sum #(
      .WIDTH(TAG_ID_W)
  ) u_tag_col_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (start),
      .load_value   (start_program.tag_col_base),
      .stride       (tag_col_stride),
      .advance      (walk_step),
      .advance_level(walk_level),
      .value        (tag_col_value)
  );

  // Positions outside the tile become zero words
  assign position_inside = ~x_value[15] & (x_value < in_width) & ~y_value[15] & (y_value < in_height);

  // Mark the leading rows of later passes as reused and the trailing rows of earlier ones as kept
  assign rows_after = count_last_q[0] - loop_index_q[0];
  assign entry_reuse = (reuse_rows_q != '0) & (loop_index_q[3] != '0)
      & (loop_index_q[0][15:ReuseWidth] == '0) & (loop_index_q[0][ReuseWidth-1:0] < reuse_rows_q);
  assign entry_keep = (reuse_rows_q != '0) & ~loop_end[3] & (rows_after[15:ReuseWidth] == '0)
      & (rows_after[ReuseWidth-1:0] < reuse_rows_q);

  // Issue queue, which keeps the buffer's ready away from the walker
  assign issue_in.entry.reuse = entry_reuse;
  assign issue_in.entry.keep = entry_keep;
  assign issue_in.entry.pad = ~position_inside;
  assign issue_in.entry.tag.layer_parity = layer_parity;
  assign issue_in.entry.tag.pass_parity = loop_index_q[3][0];
  assign issue_in.entry.tag.last = walk_last;
  assign issue_in.entry.tag.row_all = row_all_q;
  assign issue_in.entry.tag.col_all = col_all_q;
  assign issue_in.entry.tag.row = tag_row_value;
  assign issue_in.entry.tag.col = tag_col_value;
  assign issue_in.index = address_value[GB_INDEX_W-1:0];

  hn_noc_fifo #(
      .WIDTH($bits(issue_entry_t)),
      .DEPTH(2)
  ) u_issue_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (walk_fire),
      .in_ready (issue_in_ready),
      .in_data  (issue_in),
      .out_valid(issue_valid),
      .out_ready(issue_fire),
      .out_data (issue_head),
      .level    (issue_level_unused)
  );

  // A reused word waits until it has landed, and a kept word until it has a slot. A word that is
  // both frees the slot it reads, which its own write takes a read latency later.
  assign credit_ok = (credit_q != '0);
  assign head_reads = ~issue_head.entry.pad & ~issue_head.entry.reuse;
  assign row_ok = (~issue_head.entry.reuse | (row_landed_q != '0))
      & (~issue_head.entry.keep | issue_head.entry.reuse | (row_free_q != '0));
  assign issue_fire = issue_valid & credit_ok & row_ok & (~head_reads | gbuf_ready) & ~flush;

  assign gbuf_valid = issue_valid & head_reads & credit_ok & row_ok;
  assign gbuf_req.write = 1'b0;
  assign gbuf_req.region = input_region;
  assign gbuf_req.index = issue_head.index;
  assign gbuf_req.wdata = '0;

  // Count free output slots, including entries still in the latency line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditFull;
    end else if (flush || (issue_fire != fifo_pop)) begin
      if (flush) begin
        credit_q <= CreditFull;
      end else begin
        credit_q <= issue_fire ? credit_q - 1'b1 : credit_q + 1'b1;
      end
    end
  end

  // Latency line matching the buffer read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= flush ? '0 : {delay_valid_q[Latency-2:0], issue_fire};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      delay_entry_q[0] <= issue_head.entry;
    end
    for (int stage = 1; stage < Latency; stage++) begin
      if (delay_valid_q[stage-1]) begin
        delay_entry_q[stage] <= delay_entry_q[stage-1];
      end
    end
  end

  assign delay_out = delay_entry_q[Latency-1];
  assign delay_push = delay_valid_q[Latency-1] & ~flush;
  assign fifo_in_flit.tag = delay_out.tag;

  always_comb begin
    if (delay_out.reuse) begin
      fifo_in_flit.data = row_rd_data;
    end else if (delay_out.pad) begin
      fifo_in_flit.data = '0;
    end else begin
      fifo_in_flit.data = rsp_data;
    end
  end

  // Flag an uncorrectable word as it leaves the latency line, where a flush has not dropped it
  assign ecc_valid = delay_push & ~delay_out.pad & ~delay_out.reuse & rsp_valid & rsp_error;
  assign ecc_fault.layer_parity = delay_out.tag.layer_parity;
  assign ecc_fault.location = rsp_location;

  // Row buffer occupancy, claimed at issue and filled as kept words leave the latency line
  assign row_claim = issue_fire & issue_head.entry.reuse;
  assign row_reserve = issue_fire & issue_head.entry.keep;
  assign row_land = delay_push & delay_out.keep;
  assign row_read = delay_valid_q[RowReadStage] & delay_entry_q[RowReadStage].reuse & ~flush;
  assign row_write = row_land;

  // Keep the counts across layer starts: a finished layer leaves them at empty, and clearing them
  // at a start could strand words of the previous layer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_landed_q <= '0;
      row_free_q   <= RowFull;
    end else if (flush || row_claim || row_reserve || row_land) begin
      if (flush) begin
        row_landed_q <= '0;
        row_free_q   <= RowFull;
      end else begin
        row_landed_q <= row_landed_q + RowCountWidth'(row_land) - RowCountWidth'(row_claim);
        row_free_q   <= row_free_q + RowCountWidth'(row_claim) - RowCountWidth'(row_reserve);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_write_pointer_q <= '0;
    end else if (flush || row_write) begin
      row_write_pointer_q <= flush ? '0 : row_write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_read_pointer_q <= '0;
    end else if (flush || row_read) begin
      row_read_pointer_q <= flush ? '0 : row_read_pointer_q + 1'b1;
    end
  end

  hn_rf_1r1w #(
      .ROWS (ROW_WORDS),
      .WIDTH(WORD_W)
  ) u_row_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (row_write),
      .wr_addr (row_write_pointer_q),
      .wr_data (fifo_in_flit.data),
      .rd_en   (row_read),
      .rd_addr (row_read_pointer_q),
      .rd_valid(row_rd_valid),
      .rd_data (row_rd_data)
  );

  // Output queue toward the mesh
  hn_noc_fifo #(
      .WIDTH($bits(hn_flit_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (delay_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_flit),
      .out_valid(mesh_valid),
      .out_ready(mesh_ready),
      .out_data (mesh_flit),
      .level    (fifo_level_unused)
  );

  // Read data timing and queue room are guaranteed by construction and checked by assertions
  assign checked_unused = {fifo_in_ready, row_rd_valid, address_value[15:GB_INDEX_W]};

  assign fifo_pop = mesh_valid & mesh_ready & ~flush;

  // Busy from start until the last entry is queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (flush || start || (delay_push && delay_out.tag.last)) begin
      busy <= ~flush & start & program_runs;
    end
  end

endmodule
