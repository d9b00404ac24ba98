// Post-processing lane pair

module hn_post_pair
  import hn_pkg::*;
  import hn_post_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  hn_post_layer_t   [       1:0] layer,
    input  logic             [       1:0] layer_valid,
    input  logic             [       1:0] layer_member,
    input  logic             [       1:0] layer_release,
    // cluster input
    input  logic                          cluster_valid,
    output logic                          cluster_ready,
    input  hn_psum_pair_t                 cluster_psum,
    // parameter reads
    output logic                          param_read_valid,
    input  logic                          param_read_ready,
    output hn_gb_req_t                    param_read_req,
    output logic                          param_read_parity,
    input  logic                          param_rsp_valid,
    output logic                          param_ecc_valid,
    output hn_gb_ecc_fault_t              param_ecc_fault,
    // residual reads
    output logic                          residual_read_valid,
    input  logic                          residual_read_ready,
    output hn_gb_req_t                    residual_read_req,
    output logic                          residual_read_parity,
    input  logic                          residual_rsp_valid,
    input  logic             [WORD_W-1:0] rsp_data,
    input  logic                          rsp_error,
    input  hn_gb_location_t               rsp_location,
    // output words
    output logic                          word_valid,
    input  logic                          word_ready,
    output hn_post_word_t                 word,
    input  logic                          word_accepted,
    input  logic                          word_accepted_parity,
    // layer progress
    output logic             [       1:0] layer_done
);

  localparam int RESULT_CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam int RESIDUAL_CREDIT_W = $clog2(RESIDUAL_DEPTH + 1);
  localparam logic [RESULT_CREDIT_W-1:0] ResultCredits = RESULT_CREDIT_W'(RESULT_DEPTH);
  localparam logic [RESIDUAL_CREDIT_W-1:0] ResidualCredits = RESIDUAL_CREDIT_W'(RESIDUAL_DEPTH);
  localparam int ResidualStages = 3;

  // A residual read passes the request queue, the group's read slot, the buffer and the residual
  // word queue. It must be back by the time the pair's result leaves the lanes, so that the
  // residual credits turn over at the rate of the lanes and not of the buffer.
  if (GB_READ_LATENCY + ResidualStages > LANE_LATENCY + 1) begin : gen_latency_check
    $error("hn_post_pair: a residual read takes longer than the lanes");
  end

  typedef struct packed {
    logic parity;
    logic [GB_INDEX_W-1:0] index;
  } residual_request_t;

  // Front end
  logic head_valid;
  logic head_ready;
  hn_post_head_t head;
  logic [1:0] ended;

  hn_post_front u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .layer        (layer),
      .layer_valid  (layer_valid),
      .layer_member (layer_member),
      .layer_release(layer_release),
      .cluster_valid(cluster_valid),
      .cluster_ready(cluster_ready),
      .cluster_psum (cluster_psum),
      .head_valid   (head_valid),
      .head_ready   (head_ready),
      .head         (head),
      .ended        (ended)
  );

  // Parameter cache
  logic marker_only;
  logic params_hit;
  logic admit;
  logic [1:0][3:0] lookup_channel;
  hn_post_param_t [1:0] head_param;

  assign marker_only = (head.lane_valid == 2'b00);
  assign lookup_channel[0] = head.channel[3:0];
  assign lookup_channel[1] = head.channel[3:0] + 4'd1;

  hn_post_param_cache u_params (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .layer         (layer),
      .layer_valid   (layer_valid),
      .layer_ended   (ended),
      .layer_release (layer_release),
      .lookup_valid  (head_valid & ~marker_only),
      .lookup_parity (head.parity),
      .lookup_block  (head.block),
      .lookup_channel(lookup_channel),
      .lookup_take   (admit & ~marker_only),
      .lookup_hit    (params_hit),
      .lookup_param  (head_param),
      .read_valid    (param_read_valid),
      .read_ready    (param_read_ready),
      .read_req      (param_read_req),
      .read_parity   (param_read_parity),
      .rsp_valid     (param_rsp_valid),
      .rsp_data      (rsp_data),
      .rsp_error     (rsp_error),
      .rsp_location  (rsp_location),
      .ecc_valid     (param_ecc_valid),
      .ecc_fault     (param_ecc_fault)
  );

  // Decide residual reuse for the head
  logic need_residual;
  logic residual_reuse;
  logic need_read;
  logic residual_last_valid_q;
  logic residual_last_parity_q;
  logic [GB_INDEX_W-1:0] residual_last_index_q;

  assign need_residual = layer[head.parity].residual_enable & ~marker_only;
  assign residual_reuse = need_residual & residual_last_valid_q
      & (residual_last_parity_q == head.parity)
      & (residual_last_index_q == head.residual_index);
  assign need_read = need_residual & ~residual_reuse;

  // Admit when parameters, result space and residual space are all there
  logic [RESULT_CREDIT_W-1:0] result_credit_q;
  logic [RESIDUAL_CREDIT_W-1:0] residual_credit_q;
  logic request_ready;
  logic result_pop;
  logic residual_pop;

  assign admit = head_valid & ~flush & (marker_only | params_hit) & (result_credit_q != '0)
      & (~need_read | ((residual_credit_q != '0) & request_ready));
  assign head_ready = admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_credit_q <= ResultCredits;
    end else if (flush) begin
      result_credit_q <= ResultCredits;
    end else if (admit != result_pop) begin
      result_credit_q <= admit ? result_credit_q - 1'b1 : result_credit_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_credit_q <= ResidualCredits;
    end else if (flush) begin
      residual_credit_q <= ResidualCredits;
    end else if ((admit && need_read) != residual_pop) begin
      residual_credit_q <= residual_pop ? residual_credit_q + 1'b1 : residual_credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_last_valid_q  <= 1'b0;
      residual_last_parity_q <= 1'b0;
      residual_last_index_q  <= '0;
    end else if (flush) begin
      residual_last_valid_q <= 1'b0;
    end else if (admit && need_read) begin
      residual_last_valid_q  <= 1'b1;
      residual_last_parity_q <= head.parity;
      residual_last_index_q  <= head.residual_index;
    end else if (layer_release[residual_last_parity_q]) begin
      residual_last_valid_q <= 1'b0;
    end
  end

  // Residual read requests
  logic request_valid;
  logic [1:0] request_level_unused;
  logic residual_ready_unused;
  logic [$clog2(RESIDUAL_DEPTH+1)-1:0] residual_level_unused;
  logic result_ready_unused;
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_level_unused;
  residual_request_t request_in;
  residual_request_t request_out;

  assign request_in.parity = head.parity;
  assign request_in.index  = head.residual_index;

  hn_fifo #(
      .WIDTH($bits(residual_request_t)),
      .DEPTH(2)
  ) u_residual_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admit & need_read),
      .in_ready (request_ready),
      .in_data  (request_in),
      .out_valid(request_valid),
      .out_ready(residual_read_ready | flush),
      .out_data (request_out),
      .level    (request_level_unused)
  );

  assign residual_read_valid = request_valid & ~flush;

  always_comb begin
    residual_read_req = '0;
    residual_read_req.write = 1'b0;
    residual_read_req.region = layer[request_out.parity].residual_region;
    residual_read_req.index = request_out.index;
  end

  assign residual_read_parity = request_out.parity;

  // Residual words, with room reserved at admission
  logic residual_valid;
  logic [WORD_W-1:0] residual_word;

  hn_post_ring_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(RESIDUAL_DEPTH)
  ) u_residual_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (residual_rsp_valid & ~flush),
      .in_ready (residual_ready_unused),
      .in_data  (rsp_data),
      .out_valid(residual_valid),
      .out_ready(residual_pop | flush),
      .out_data (residual_word),
      .level    (residual_level_unused)
  );

  // Lanes
  logic [1:0] lane_out_valid_unused;
  logic [1:0][LANE_CLAMP_W-1:0] lane_out_value;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    hn_post_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (admit & head.lane_valid[lane]),
        .in_psum  (head.value[lane]),
        .in_param (head_param[lane]),
        .out_valid(lane_out_valid_unused[lane]),
        .out_value(lane_out_value[lane])
    );
  end

  // Bookkeeping beside the lanes
  hn_post_meta_t meta_in;
  logic [LANE_LATENCY-1:0] meta_valid_q;
  hn_post_meta_t meta_q[LANE_LATENCY];

  always_comb begin
    meta_in.parity = head.parity;
    meta_in.end_marker = head.end_marker;
    meta_in.lane_valid = head.lane_valid;
    meta_in.position = head.channel[2:0];
    meta_in.index = head.index;
    meta_in.need_mask = head.need_mask;
    meta_in.pooled = layer[head.parity].pooled;
    meta_in.average = layer[head.parity].average;
    meta_in.need_residual = need_residual;
    meta_in.residual_new = need_read;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else if (flush) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[LANE_LATENCY-2:0], admit};
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      meta_q[0] <= meta_in;
    end
  end

  for (genvar stage = 1; stage < LANE_LATENCY; stage++) begin : gen_meta
    always_ff @(posedge clk) begin
      if (meta_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Results wait here for their residual
  hn_post_result_t result_in;
  hn_post_result_t result;
  logic result_valid;

  assign result_in.meta  = meta_q[LANE_LATENCY-1];
  assign result_in.value = lane_out_value;

  hn_post_head_fifo #(
      .WIDTH($bits(hn_post_result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_valid_q[LANE_LATENCY-1] & ~flush),
      .in_ready (result_ready_unused),
      .in_data  (result_in),
      .out_valid(result_valid),
      .out_ready(result_pop | flush),
      .out_data (result),
      .level    (result_level_unused)
  );

  // Add the residual, saturate and apply the activation
  hn_act_mode_e result_act_mode;
  logic signed [ACT_W-1:0] result_act_max;
  logic residual_ok;
  logic activation_valid_q;
  logic activation_ready;
  logic residual_hold_load;
  logic [WORD_W-1:0] residual_hold_q;
  hn_post_byte_pair_t activation_next;
  hn_post_byte_pair_t activation_q;

  assign result_act_mode = layer[result.meta.parity].act_mode;
  assign result_act_max = layer[result.meta.parity].act_max;
  assign residual_ok = ~result.meta.residual_new | residual_valid;
  assign result_pop = result_valid & residual_ok & activation_ready & ~flush;
  assign residual_pop = result_pop & result.meta.residual_new;

  // Copy a new residual word while it waits at the head, not when it is popped, so that the copy
  // stays off the late ready from the gather. Only the pairs after it that reuse the word read it.
  assign residual_hold_load = result_valid & result.meta.residual_new & residual_valid;

  always_ff @(posedge clk) begin
    if (residual_hold_load) begin
      residual_hold_q <= residual_word;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : gen_finish
    logic [2:0] position;
    logic [ACT_W-1:0] word_byte;
    logic [ACT_W-1:0] hold_byte;
    logic signed [ACT_W-1:0] residual_byte;
    logic signed [LANE_CLAMP_W:0] sum;
    logic signed [ACT_W-1:0] saturated;
    logic signed [ACT_W-1:0] rectified;

    assign position  = result.meta.position + 3'(lane);

    // Pick the lane's byte from both words before choosing between them, so that the choice
    // drives one byte per lane rather than the whole word
    assign word_byte = residual_word[8*position+:8];
    assign hold_byte = residual_hold_q[8*position+:8];

    always_comb begin
      if (!result.meta.need_residual) begin
        residual_byte = '0;
      end else if (result.meta.residual_new) begin
        residual_byte = word_byte;
      end else begin
        residual_byte = hold_byte;
      end
    end

    assign sum = (LANE_CLAMP_W + 1)'($signed(
        result.value[lane]
    )) + (LANE_CLAMP_W + 1)'(residual_byte);

    always_comb begin
      if (sum > (LANE_CLAMP_W + 1)'(127)) begin
        saturated = 8'sd127;
      end else if (sum < -(LANE_CLAMP_W + 1)'(128)) begin
        saturated = -8'sd128;
      end else begin
        saturated = sum[ACT_W-1:0];
      end
    end

    always_comb begin
      rectified = (saturated < 0) ? '0 : saturated;
      case (result_act_mode)
        ACT_RELU: activation_next.value[lane] = rectified;
        ACT_RELU6:
        activation_next.value[lane] = (rectified > result_act_max) ? result_act_max : rectified;
        default: activation_next.value[lane] = saturated;
      endcase
    end
  end

  logic pool_ready;

  assign activation_next.meta = result.meta;
  assign activation_ready = ~activation_valid_q | pool_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activation_valid_q <= 1'b0;
    end else if (flush) begin
      activation_valid_q <= 1'b0;
    end else if (activation_ready) begin
      activation_valid_q <= result_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (result_pop) begin
      activation_q <= activation_next;
    end
  end

  // Register the finished bytes ahead of the gather, which also pools
  logic pool_valid_q;
  logic gather_ready;
  hn_post_byte_pair_t pool_q;

  assign pool_ready = ~pool_valid_q | gather_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_valid_q <= 1'b0;
    end else if (flush) begin
      pool_valid_q <= 1'b0;
    end else if (pool_ready) begin
      pool_valid_q <= activation_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (activation_valid_q && pool_ready) begin
      pool_q <= activation_q;
    end
  end

  // Packer
  hn_post_gather u_gather (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .layer_release       (layer_release),
      .in_valid            (pool_valid_q),
      .in_ready            (gather_ready),
      .in_pair             (pool_q),
      .out_valid           (word_valid),
      .out_ready           (word_ready),
      .out_word            (word),
      .word_accepted       (word_accepted),
      .word_accepted_parity(word_accepted_parity),
      .layer_done          (layer_done)
  );

endmodule
