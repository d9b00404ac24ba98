// Psum spill writer of one cluster row

module hn_psum_spill
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int ROW = 0
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            flush,
    input  logic                                            layer_start,
    // The layer parity is only watched by the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  hn_psum_layer_t                                  layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [MESH_DIM-1:0]                   stream_enable,
    input  logic           [MESH_DIM-1:0]                   stream_valid,
    output logic           [MESH_DIM-1:0]                   stream_ready,
    input  hn_psum_pair_t  [MESH_DIM-1:0]                   stream_pair,
    output logic                                            gbuf_valid,
    input  logic                                            gbuf_ready,
    output hn_gb_req_t                                      gbuf_req,
    output logic           [MESH_DIM-1:0][PSUM_COUNT_W-1:0] written_count,
    output logic                                            idle
);

  localparam int QUEUE_DEPTH = 2;

  logic [MESH_DIM-1:0] head_valid;
  hn_psum_spill_entry_t [MESH_DIM-1:0] head;
  logic [MESH_DIM-1:0] walk_active;
  logic [MESH_DIM-1:0][GB_INDEX_W-1:0] walk_index;
  logic [MESH_DIM-1:0] candidate;
  logic [MESH_DIM-1:0] grant;
  logic [MESH_DIM-1:0] step;

  // Write on its way to the buffer with the stream it came from
  typedef struct packed {
    logic [MESH_DIM-1:0] stream;
    hn_gb_req_t req;
  } spill_write_t;

  logic req_free;
  logic req_load;
  logic req_accept;
  logic req_valid;
  spill_write_t req_next;
  spill_write_t req_out;

  logic [MESH_DIM-1:0][PSUM_COUNT_W-1:0] written_q;

  for (genvar stream = 0; stream < MESH_DIM; stream++) begin : gen_stream
    localparam int MapIndex = ROW * MAX_MESH_DIM + stream;

    hn_psum_spill_entry_t queue_q[QUEUE_DEPTH];
    logic queue_write_q;
    logic queue_read_q;
    logic [1:0] queue_count_q;
    logic push;
    logic pop;
    logic [GB_INDEX_W-1:0] base;
    // The walk's last flag is only needed by the reload side
    /* verilator lint_off UNUSEDSIGNAL */
    logic walk_last;
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue the cluster's pairs in two slots, so ready never waits on the buffer
    assign stream_ready[stream] = (queue_count_q != 2'd2);
    assign push = stream_valid[stream] & stream_ready[stream];
    assign pop = step[stream];
    assign head_valid[stream] = (queue_count_q != 2'd0);
    assign head[stream] = queue_q[queue_read_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_write_q <= 1'b0;
        queue_read_q  <= 1'b0;
        queue_count_q <= '0;
      end else if (flush) begin
        queue_write_q <= 1'b0;
        queue_read_q  <= 1'b0;
        queue_count_q <= '0;
      end else if (push || pop) begin
        queue_write_q <= queue_write_q ^ push;
        queue_read_q  <= queue_read_q ^ pop;
        queue_count_q <= queue_count_q + {1'b0, push} - {1'b0, pop};
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        queue_q[queue_write_q].layer_parity <= stream_pair[stream].layer_parity;
        queue_q[queue_write_q].word <= {stream_pair[stream].value[1], stream_pair[stream].value[0]};
      end
    end

    // Place cluster i's words from i times the spill words onward
    assign base = GB_INDEX_W'(layer.words * GB_INDEX_W'(MapIndex));

    hn_psum_walk u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (flush),
        .start         (layer_start),
        .enable        (stream_enable[stream] & layer.usable),
        .last_word     (layer.word_last),
        .last_pass     (layer.spill_pass_last),
        .channel_passes(layer.channel_passes),
        .passes        (layer.passes),
        .base          (base),
        .step          (step[stream]),
        .active        (walk_active[stream]),
        .index         (walk_index[stream]),
        .last          (walk_last)
    );

    assign candidate[stream] = head_valid[stream] & walk_active[stream];
    assign step[stream] = grant[stream] & req_load;

    // Count the words the buffer has accepted in this layer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q[stream] <= '0;
      end else if (flush || layer_start) begin
        written_q[stream] <= '0;
      end else if (req_accept && req_out.stream[stream]) begin
        written_q[stream] <= written_q[stream] + 1'b1;
      end
    end
  end

  // Pick one stream a cycle
  hn_rr_arb #(
      .N(MESH_DIM)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (candidate),
      .advance(req_free),
      .grant  (grant)
  );

  assign req_load   = req_free & (candidate != '0);
  assign req_accept = req_valid & gbuf_ready;

  // Build the write from the granted stream with an AND-OR mux
  always_comb begin
    req_next = '0;
    req_next.stream = grant;
    req_next.req.write = 1'b1;
    req_next.req.region = layer.region;
    for (int stream = 0; stream < MESH_DIM; stream++) begin
      req_next.req.index |= walk_index[stream] & {GB_INDEX_W{grant[stream]}};
      req_next.req.wdata |= head[stream].word & {WORD_W{grant[stream]}};
    end
  end

  // Queue writes in two slots whose room is known from the start of the cycle, because the
  // buffer's ready arrives late and may only move the read pointer
  hn_pointer_skid #(
      .WIDTH($bits(spill_write_t))
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (req_load),
      .in_ready (req_free),
      .in_data  (req_next),
      .out_valid(req_valid),
      .out_ready(gbuf_ready),
      .out_data (req_out)
  );

  assign gbuf_valid = req_valid;
  assign gbuf_req = req_out.req;
  assign written_count = written_q;
  assign idle = (walk_active == '0) & ~req_valid;

endmodule
