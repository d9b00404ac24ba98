// Psum reload reader of one cluster row

module hn_psum_reload
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [ENTRIES-1:0] entry_load,
    input hn_psum_layer_t [ENTRIES-1:0] layer,
    input logic [ENTRIES-1:0][MESH_DIM-1:0] stream_enable,
    input logic [ENTRIES-1:0][MESH_DIM-1:0][$clog2(MAX_CLUSTERS)-1:0] stream_source,
    input logic [MAX_CLUSTERS-1:0][ENTRIES-1:0][PSUM_COUNT_W-1:0] written_count,
    output logic [MESH_DIM-1:0] stream_valid,
    input logic [MESH_DIM-1:0] stream_ready,
    output hn_psum_pair_t [MESH_DIM-1:0] stream_pair,
    output logic gbuf_valid,
    input logic gbuf_ready,
    output hn_gb_req_t gbuf_req,
    input logic gbuf_rsp_valid,
    input logic [WORD_W-1:0] gbuf_rsp_data,
    input logic gbuf_rsp_error,
    input hn_gb_location_t gbuf_rsp_location,
    output logic ecc_valid,
    output hn_gb_ecc_fault_t ecc_fault,
    output logic [ENTRIES-1:0] drained
);

  localparam int SOURCE_W = $clog2(MAX_CLUSTERS);
  localparam int STREAM_W = (MESH_DIM > 1) ? $clog2(MESH_DIM) : 1;

  // Read in flight, matched to its data by the fixed read latency
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic entry;
    logic layer_parity;
    logic end_marker;
  } read_tag_t;

  logic [MESH_DIM-1:0] walk_active;
  logic [MESH_DIM-1:0][GB_INDEX_W-1:0] walk_index;
  logic [MESH_DIM-1:0] walk_last;
  logic [MESH_DIM-1:0] candidate;
  logic [MESH_DIM-1:0] grant;
  logic [MESH_DIM-1:0] step;
  logic [MESH_DIM-1:0] stored;
  logic [MESH_DIM-1:0] start;
  logic [MESH_DIM-1:0] current_entry;
  logic [MESH_DIM-1:0][ENTRIES-1:0] stream_drained;
  logic [MESH_DIM-1:0] stream_parity;
  hn_region_t [MESH_DIM-1:0] stream_region;
  // Levels and counts gathered for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MESH_DIM-1:0][RELOAD_LEVEL_W-1:0] credit_level;
  logic [MESH_DIM-1:0][RELOAD_LEVEL_W-1:0] stored_level;
  logic [MESH_DIM-1:0][PSUM_COUNT_W-1:0] requested_count;
  logic [MESH_DIM-1:0][PSUM_COUNT_W-1:0] source_count;
  logic [MESH_DIM-1:0][PSUM_COUNT_W-1:0] stream_words;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read on its way to the buffer with its tag
  typedef struct packed {
    read_tag_t  tag;
    hn_gb_req_t req;
  } reload_read_t;

  logic req_free;
  logic req_load;
  logic req_accept;
  logic req_valid;
  hn_gb_req_t req_next;
  read_tag_t tag_next;
  reload_read_t req_out;

  logic [GB_READ_LATENCY:1] tag_valid_q;
  read_tag_t tag_q[1:GB_READ_LATENCY];

  for (genvar stream = 0; stream < MESH_DIM; stream++) begin : gen_stream
    hn_psum_reload_entry_t slot_q[RELOAD_DEPTH];
    logic [RELOAD_PTR_W-1:0] write_q;
    logic [RELOAD_PTR_W-1:0] read_q;
    logic [RELOAD_LEVEL_W-1:0] count_q;
    logic [RELOAD_LEVEL_W-1:0] credit_q;
    logic [SOURCE_W-1:0] source_q;
    logic [PSUM_COUNT_W-1:0] requested_q;
    logic [PSUM_COUNT_W-1:0] written_q;
    logic [SOURCE_W-1:0] count_source;
    logic count_entry;
    logic [GB_INDEX_W-1:0] base;
    logic next_entry;
    // A stream reads only some fields of the layer it walks and the layer it starts next
    /* verilator lint_off UNUSEDSIGNAL */
    hn_psum_layer_t current_layer;
    hn_psum_layer_t next_layer;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SOURCE_W-1:0] next_source;
    logic fill;
    logic take;
    logic has_credit;
    logic written;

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
    assign next_source = stream_source[next_entry][stream];
    assign stream_parity[stream] = current_layer.layer_parity;
    assign stream_region[stream] = current_layer.region;
    assign stream_words[stream] = current_layer.words;

    // Start at the spilling cluster's first word
    assign base = GB_INDEX_W'(next_layer.words * GB_INDEX_W'(next_source));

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
        .last          (walk_last[stream])
    );

    // Request a word only once its spill write is counted. The writer is never more than one
    // pass of words ahead of this stream, so equal 16-bit counts mean the word is not written.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        source_q <= '0;
        requested_q <= '0;
      end else if (flush) begin
        requested_q <= '0;
      end else if (start[stream]) begin
        source_q <= next_source;
        requested_q <= '0;
      end else if (step[stream]) begin
        requested_q <= requested_q + 1'b1;
      end
    end

    // Register the source's count, selected with the layer that the stream walks from the next
    // cycle on, so that the wide select ends at a flop and not in the arbiter. The count is then
    // a cycle old, which only delays a read.
    assign count_source = start[stream] ? next_source : source_q;
    assign count_entry  = start[stream] ? next_entry : current_entry[stream];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q <= '0;
      end else if (flush) begin
        written_q <= '0;
      end else begin
        written_q <= written_count[count_source][count_entry];
      end
    end

    assign written = (written_q != requested_q);
    assign requested_count[stream] = requested_q;
    assign source_count[stream] = written_count[source_q][current_entry[stream]];

    // Reserve a slot for every read, so returning data always has room
    assign has_credit = (credit_q != RELOAD_LEVEL_W'(RELOAD_DEPTH));
    assign candidate[stream] = walk_active[stream] & has_credit & written;
    assign step[stream] = grant[stream] & req_load;

    assign fill = gbuf_rsp_valid & tag_valid_q[GB_READ_LATENCY]
        & (tag_q[GB_READ_LATENCY].stream == STREAM_W'(stream));
    assign take = stream_valid[stream] & stream_ready[stream];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q <= '0;
      end else if (flush) begin
        credit_q <= '0;
      end else if (step[stream] || take) begin
        credit_q <= credit_q + {{(RELOAD_LEVEL_W - 1) {1'b0}}, step[stream]}
            - {{(RELOAD_LEVEL_W - 1) {1'b0}}, take};
      end
    end

    // Hold returned words in arrival order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= '0;
        read_q  <= '0;
        count_q <= '0;
      end else if (flush) begin
        write_q <= '0;
        read_q  <= '0;
        count_q <= '0;
      end else if (fill || take) begin
        write_q <= write_q + {{(RELOAD_PTR_W - 1) {1'b0}}, fill};
        read_q <= read_q + {{(RELOAD_PTR_W - 1) {1'b0}}, take};
        count_q <= count_q + {{(RELOAD_LEVEL_W - 1) {1'b0}}, fill}
            - {{(RELOAD_LEVEL_W - 1) {1'b0}}, take};
      end
    end

    always_ff @(posedge clk) begin
      if (fill) begin
        slot_q[write_q].layer_parity <= tag_q[GB_READ_LATENCY].layer_parity;
        slot_q[write_q].end_marker <= tag_q[GB_READ_LATENCY].end_marker;
        slot_q[write_q].word <= gbuf_rsp_data;
      end
    end

    // Offer the oldest word with the layer's parity; the cluster keeps its own coordinates
    assign stored[stream] = (count_q != '0);
    assign credit_level[stream] = credit_q;
    assign stored_level[stream] = count_q;
    assign stream_valid[stream] = stored[stream];

    always_comb begin
      stream_pair[stream] = '0;
      stream_pair[stream].layer_parity = slot_q[read_q].layer_parity;
      stream_pair[stream].end_marker = slot_q[read_q].end_marker;
      stream_pair[stream].lane_valid = 2'b11;
      stream_pair[stream].value[0] = slot_q[read_q].word[PSUM_W-1:0];
      stream_pair[stream].value[1] = slot_q[read_q].word[WORD_W-1:PSUM_W];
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

  // Build the read and its tag from the granted stream
  always_comb begin
    req_next = '0;
    tag_next = '0;
    for (int stream = 0; stream < MESH_DIM; stream++) begin
      req_next.region |= stream_region[stream] & {$bits(hn_region_t) {grant[stream]}};
      req_next.index |= walk_index[stream] & {GB_INDEX_W{grant[stream]}};
      tag_next.entry |= current_entry[stream] & grant[stream];
      tag_next.layer_parity |= stream_parity[stream] & grant[stream];
      tag_next.stream |= STREAM_W'(stream) & {STREAM_W{grant[stream]}};
      tag_next.end_marker |= walk_last[stream] & grant[stream];
    end
  end

  // Queue reads in two slots whose room is known from the start of the cycle, because the
  // buffer's ready arrives late and may only move the read pointer
  hn_pointer_skid #(
      .WIDTH($bits(reload_read_t))
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (req_load),
      .in_ready (req_free),
      .in_data  ({tag_next, req_next}),
      .out_valid(req_valid),
      .out_ready(gbuf_ready),
      .out_data (req_out)
  );

  // Carry each accepted read's tag alongside the buffer latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else if (flush) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[GB_READ_LATENCY-1:1], req_accept};
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      tag_q[1] <= req_out.tag;
    end
  end

  for (genvar stage = 2; stage <= GB_READ_LATENCY; stage++) begin : gen_tag
    always_ff @(posedge clk) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Flag an uncorrectable word as it fills its slot. Only a flush discards a reload read.
  assign ecc_valid = gbuf_rsp_valid & tag_valid_q[GB_READ_LATENCY] & gbuf_rsp_error & ~flush;
  assign ecc_fault.layer_parity = tag_q[GB_READ_LATENCY].layer_parity;
  assign ecc_fault.location = gbuf_rsp_location;

  // Count the reads of each entry in the skid and find the drained entries
  hn_psum_outstanding #(
      .MESH_DIM(MESH_DIM)
  ) u_outstanding (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .load          (req_load),
      .load_entry    (tag_next.entry),
      .accept        (req_accept),
      .accept_entry  (req_out.tag.entry),
      .stream_drained(stream_drained),
      .drained       (drained)
  );

  assign gbuf_valid = req_valid;
  assign gbuf_req   = req_out.req;

endmodule
