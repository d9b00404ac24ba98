// Psum spill writer of one cluster row

module hn_psum_spill
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int ROW = 0
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          flush,
    input  logic           [ ENTRIES-1:0]                                 entry_load,
    // The layer parity is only watched by the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  hn_psum_layer_t [ ENTRIES-1:0]                                 layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ ENTRIES-1:0][MESH_DIM-1:0]                   stream_enable,
    input  logic           [MESH_DIM-1:0]                                 stream_valid,
    output logic           [MESH_DIM-1:0]                                 stream_ready,
    input  hn_psum_pair_t  [MESH_DIM-1:0]                                 stream_pair,
    output logic                                                          gbuf_valid,
    input  logic                                                          gbuf_ready,
    output hn_gb_req_t                                                    gbuf_req,
    output logic           [MESH_DIM-1:0][ ENTRIES-1:0][PSUM_COUNT_W-1:0] written_count,
    output logic           [ ENTRIES-1:0]                                 drained
);

  localparam int QUEUE_DEPTH = 2;

  logic [MESH_DIM-1:0] head_valid;
  hn_psum_spill_entry_t [MESH_DIM-1:0] head;
  logic [MESH_DIM-1:0] walk_active;
  logic [MESH_DIM-1:0][GB_INDEX_W-1:0] walk_index;
  logic [MESH_DIM-1:0] candidate;
  logic [MESH_DIM-1:0] grant;
  logic [MESH_DIM-1:0] step;
  logic [MESH_DIM-1:0] start;
  logic [MESH_DIM-1:0] current_entry;
  logic [MESH_DIM-1:0][ENTRIES-1:0] stream_drained;
  // The parity of each stream's layer is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MESH_DIM-1:0] stream_parity;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_region_t [MESH_DIM-1:0] stream_region;

  // Write on its way to the buffer with the stream it came from
  typedef struct packed {
    logic [MESH_DIM-1:0] stream;
    logic entry;
    hn_gb_req_t req;
  } spill_write_t;

  logic req_free;
  logic req_load;
  logic req_accept;
  logic req_valid;
  spill_write_t req_next;
  spill_write_t req_out;

  logic [MESH_DIM-1:0][ENTRIES-1:0][PSUM_COUNT_W-1:0] written_q;
  logic accepted_q;
  logic [MESH_DIM-1:0] accepted_stream_q;
  logic accepted_entry_q;

  for (genvar stream = 0; stream < MESH_DIM; stream++) begin : gen_stream
    localparam int MapIndex = ROW * MAX_MESH_DIM + stream;

    hn_psum_spill_entry_t queue_q[QUEUE_DEPTH];
    logic queue_write_q;
    logic queue_read_q;
    logic [1:0] queue_count_q;
    logic push;
    logic pop;
    logic [GB_INDEX_W-1:0] base;
    logic next_entry;
    // A stream reads only some fields of the layer it walks and the layer it starts next
    /* verilator lint_off UNUSEDSIGNAL */
    hn_psum_layer_t current_layer;
    hn_psum_layer_t next_layer;
    /* verilator lint_on UNUSEDSIGNAL */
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

    // Switch to the next layer once this stream's walk has ended
    hn_psum_stream u_stream (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush),
        .entry_load   (entry_load),
        .walk_active  (walk_active[stream]),
        .start        (start[stream]),
        .next_entry   (next_entry),
        .current_entry(current_entry[stream]),
        .drained      (stream_drained[stream])
    );

    assign current_layer = layer[current_entry[stream]];
    assign next_layer = layer[next_entry];
    assign stream_parity[stream] = current_layer.layer_parity;
    assign stream_region[stream] = current_layer.region;

    // Place cluster i's words from i times the spill words onward
    assign base = GB_INDEX_W'(next_layer.words * GB_INDEX_W'(MapIndex));

    hn_psum_walk u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (flush),
        .start         (start[stream]),
        .enable        (stream_enable[next_entry][stream] & next_layer.usable),
        .last_word     (current_layer.word_last),
        .last_pass     (current_layer.spill_pass_last),
        .channel_passes(current_layer.channel_passes),
        .passes        (next_layer.passes),
        .base          (base),
        .step          (step[stream]),
        .active        (walk_active[stream]),
        .index         (walk_index[stream]),
        .last          (walk_last)
    );

    assign candidate[stream] = head_valid[stream] & walk_active[stream];
    assign step[stream] = grant[stream] & req_load;

    // Count the words the buffer has accepted per layer, from the load of its entry
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_count
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q[stream][entry] <= '0;
        end else if (flush || entry_load[entry]) begin
          written_q[stream][entry] <= '0;
        end else if (accepted_q && accepted_stream_q[stream] && (accepted_entry_q == 1'(entry))) begin
          written_q[stream][entry] <= written_q[stream][entry] + 1'b1;
        end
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
    for (int stream = 0; stream < MESH_DIM; stream++) begin
      req_next.entry |= current_entry[stream] & grant[stream];
      req_next.req.region |= stream_region[stream] & {$bits(hn_region_t) {grant[stream]}};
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

  // Register each accept before it reaches the word counts. The buffer's ready arrives late in
  // the cycle, and every count taking it directly missed the clock. A reload read of the word then
  // waits one cycle more.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
    end else if (flush) begin
      accepted_q <= 1'b0;
    end else begin
      accepted_q <= req_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_stream_q <= '0;
      accepted_entry_q  <= 1'b0;
    end else if (req_valid) begin
      accepted_stream_q <= req_out.stream;
      accepted_entry_q  <= req_out.entry;
    end
  end

  // Count the writes of each entry in the skid and find the drained entries
  hn_psum_outstanding #(
      .MESH_DIM(MESH_DIM)
  ) u_outstanding (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .load          (req_load),
      .load_entry    (req_next.entry),
      .accept        (req_accept),
      .accept_entry  (req_out.entry),
      .stream_drained(stream_drained),
      .drained       (drained)
  );

  assign gbuf_valid = req_valid;
  assign gbuf_req = req_out.req;
  assign written_count = written_q;

endmodule
