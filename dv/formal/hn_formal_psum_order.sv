// Formal harness of spill before reload

module hn_formal_psum_order
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM   = 2,
    parameter int MAX_WORDS  = 3,
    parameter int MAX_PASSES = 4
) (
    input logic clk,
    input logic [GB_INDEX_W-1:0] watch_in,
    input logic cmd_flush,
    input logic cfg_valid,
    input hn_psum_cfg_t cfg,
    input logic [MESH_DIM*MESH_DIM-1:0] spill_valid,
    input hn_psum_pair_t [MESH_DIM*MESH_DIM-1:0] spill_pair,
    input logic [MESH_DIM*MESH_DIM-1:0] reload_ready,
    input logic [MESH_DIM-1:0] spill_ready,
    input logic [MESH_DIM-1:0] reload_gbuf_ready,
    input logic [MESH_DIM-1:0][WORD_W-1:0] reload_data
);

  localparam int Clusters = MESH_DIM * MESH_DIM;
  localparam int StreamW = (MESH_DIM > 1) ? $clog2(MESH_DIM) : 1;
  // A stream moves at most one word per spilled pass and word of its layer
  localparam int WordLimit = MAX_WORDS * MAX_PASSES;
  localparam int CountW = $clog2(WordLimit + 1) + 1;
  // Room for the unmatched writes of every stream and entry
  localparam int UnmatchedW = CountW + $clog2(2 * Clusters * ENTRIES);
  localparam logic [UnmatchedW-1:0] UnmatchedMax = '1;

  // Write and read on their way to the buffer, as the row's skids hold them
  typedef struct packed {
    logic [MESH_DIM-1:0] stream;
    logic entry;
    hn_gb_req_t req;
  } spill_slot_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic entry;
    logic layer_parity;
    logic end_marker;
    hn_gb_req_t req;
  } reload_slot_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Take the symbolic buffer word to watch in reset
  logic [GB_INDEX_W-1:0] watch_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_c <= watch_in;
    end
  end

  // Small layers: at most MAX_WORDS spill words and MAX_PASSES passes, built clusters only, and
  // each reload stream reading its own spilling cluster
  always_comb begin
    if (cfg_valid) begin
      assume (32'(cfg.spill_words) <= MAX_WORDS);
      assume ((32'(cfg.channel_passes) <= MAX_PASSES) && (32'(cfg.passes) <= MAX_PASSES));
      for (int row = 0; row < MAX_MESH_DIM; row++) begin
        for (int col = 0; col < MAX_MESH_DIM; col++) begin
          if ((row >= MESH_DIM) || (col >= MESH_DIM)) begin
            assume (!cfg.spill_enable[row*MAX_MESH_DIM+col]);
            assume (!cfg.reload_enable[row*MAX_MESH_DIM+col]);
          end else begin
            assume (32'(cfg.reload_source[row*MAX_MESH_DIM+col]) == row * MAX_MESH_DIM + col);
          end
        end
      end
    end
  end

  // Buffer read data returns a fixed latency after each accepted read
  logic [MESH_DIM-1:0][GB_READ_LATENCY:1] read_pipe_q;
  logic [MESH_DIM-1:0] reload_gbuf_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else begin
      for (int row = 0; row < MESH_DIM; row++) begin
        read_pipe_q[row] <= {
          read_pipe_q[row][GB_READ_LATENCY-1:1], reload_gbuf_valid[row] & reload_gbuf_ready[row]
        };
      end
    end
  end

  // Design under proof
  logic cfg_ready;
  logic done;
  logic [Clusters-1:0] spill_cluster_ready;
  logic [Clusters-1:0] reload_cluster_valid;
  hn_psum_pair_t [Clusters-1:0] reload_pair;
  logic [MESH_DIM-1:0] spill_gbuf_valid;
  hn_gb_req_t [MESH_DIM-1:0] spill_gbuf_req;
  hn_gb_req_t [MESH_DIM-1:0] reload_gbuf_req;
  logic [MESH_DIM-1:0] reload_rsp_valid;

  always_comb begin
    for (int row = 0; row < MESH_DIM; row++) begin
      reload_rsp_valid[row] = read_pipe_q[row][GB_READ_LATENCY];
    end
  end

  hn_psum #(
      .MESH_DIM(MESH_DIM)
  ) u_psum (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cmd_flush                (cmd_flush),
      .cmd_psum_cfg_valid       (cfg_valid),
      .psum_cmd_cfg_ready       (cfg_ready),
      .cmd_psum_cfg             (cfg),
      .psum_cmd_done            (done),
      .cluster_psum_spill_valid (spill_valid),
      .psum_cluster_spill_ready (spill_cluster_ready),
      .cluster_psum_spill       (spill_pair),
      .psum_cluster_reload_valid(reload_cluster_valid),
      .cluster_psum_reload_ready(reload_ready),
      .psum_cluster_reload      (reload_pair),
      .spill_gbuf_valid         (spill_gbuf_valid),
      .gbuf_spill_ready         (spill_ready),
      .spill_gbuf_req           (spill_gbuf_req),
      .reload_gbuf_valid        (reload_gbuf_valid),
      .gbuf_reload_ready        (reload_gbuf_ready),
      .reload_gbuf_req          (reload_gbuf_req),
      .gbuf_reload_rsp_valid    (reload_rsp_valid),
      .gbuf_reload_rsp_data     (reload_data),
      .gbuf_reload_rsp_error    ('0),
      .gbuf_reload_rsp_location ('0),
      .psum_cmd_ecc_valid       (),
      .psum_cmd_ecc             ()
  );

  // Find the accepted writes and reads of the watched word
  logic [  MESH_DIM-1:0] write_hit;
  logic [  MESH_DIM-1:0] read_hit;
  logic [UnmatchedW-1:0] writes_now;
  logic [UnmatchedW-1:0] reads_now;

  always_comb begin
    for (int row = 0; row < MESH_DIM; row++) begin
      write_hit[row] = spill_gbuf_valid[row] && spill_ready[row] &&
          (spill_gbuf_req[row].index == watch_c);
      read_hit[row] = reload_gbuf_valid[row] && reload_gbuf_ready[row] &&
          (reload_gbuf_req[row].index == watch_c);
    end
    writes_now = UnmatchedW'($countones(write_hit));
    reads_now  = UnmatchedW'($countones(read_hit));
  end

  // Count the writes of the word since the flush that no read has matched yet. The count
  // saturates, which can only make the check below stricter.
  logic [UnmatchedW-1:0] unmatched_q;
  logic [  UnmatchedW:0] unmatched_sum;

  assign unmatched_sum = {1'b0, unmatched_q} - {1'b0, reads_now} + {1'b0, writes_now};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unmatched_q <= '0;
    end else if (cmd_flush) begin
      unmatched_q <= '0;
    end else if (unmatched_sum[UnmatchedW]) begin
      unmatched_q <= (reads_now > unmatched_q) ? '0 : UnmatchedMax;
    end else begin
      unmatched_q <= unmatched_sum[UnmatchedW-1:0];
    end
  end

  // Accept reads of the word only while as many earlier writes of it are unmatched. Two rows
  // may read the word in one cycle when two layers or two clusters place a word there.
  always_comb begin
    if (rst_n) begin
      assert (reads_now <= unmatched_q);
    end
  end

  // Strengthening invariants. A stream walks words base to base + W - 1 of its cluster once per
  // spilled pass, so its n-th write and its n-th read both go to word base + n mod W. The
  // invariants tie each writer count, the reads accepted per stream, the skids and the walks
  // together, so that the induction step closes at depth 1.

  // Count the watched word among the first n words of a stream. The arithmetic is kept to the
  // width of the counts, which the invariants below bound.
  function automatic logic [CountW-1:0] word_hits(
      logic [CountW-1:0] count, logic [PSUM_COUNT_W-1:0] words, logic [GB_INDEX_W-1:0] base,
      logic [GB_INDEX_W-1:0] watch);
    logic [GB_INDEX_W-1:0] offset;
    logic [CountW:0] span;
    offset = watch - base;
    word_hits = '0;
    for (int size = 1; size <= MAX_WORDS; size++) begin
      if ((words == PSUM_COUNT_W'(size)) && (offset < GB_INDEX_W'(size)) && (watch >= base)) begin
        span = {1'b0, count} + (CountW + 1)'(size - 1) - (CountW + 1)'(offset);
        word_hits = CountW'(span / (CountW + 1)'(size));
      end
    end
  endfunction

  // Find the offset of a stream's n-th word within its cluster's words
  function automatic logic [GB_INDEX_W-1:0] word_offset(logic [CountW-1:0] count,
                                                        logic [PSUM_COUNT_W-1:0] words);
    word_offset = '0;
    for (int size = 1; size <= MAX_WORDS; size++) begin
      if (words == PSUM_COUNT_W'(size)) begin
        word_offset = GB_INDEX_W'(count % CountW'(size));
      end
    end
  endfunction

  // Count the words a walk has stepped through in its layer
  function automatic logic [CountW-1:0] walk_steps(
      hn_psum_layer_t layer, logic [PSUM_COUNT_W-1:0] word, logic [PSUM_COUNT_W-1:0] pass,
      logic [PSUM_COUNT_W-1:0] passes_left);
    logic [CountW-1:0] passes_done;
    passes_done = (passes_left == layer.passes) ? CountW'(pass)
        : CountW'(layer.channel_passes) - CountW'(1) + CountW'(pass);
    walk_steps = passes_done * CountW'(layer.words) + CountW'(word);
  endfunction

  // Check a walk's counters lie inside its layer
  function automatic logic walk_sound(
      hn_psum_layer_t layer, logic [PSUM_COUNT_W-1:0] word, logic [PSUM_COUNT_W-1:0] pass,
      logic [PSUM_COUNT_W-1:0] passes_left, logic [GB_INDEX_W-1:0] base_q,
      logic [GB_INDEX_W-1:0] index_q, logic [GB_INDEX_W-1:0] base);
    walk_sound = layer.usable && (word <= layer.word_last) && (pass <= layer.spill_pass_last)
        && ((passes_left == layer.passes) || ((layer.passes > layer.channel_passes)
        && (passes_left == layer.passes - layer.channel_passes)))
        && (base_q == base) && (index_q == base_q + GB_INDEX_W'(word));
  endfunction

  // Check an entry's layer is one the assumptions allow
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_layer
    hn_psum_layer_t layer;

    assign layer = u_psum.layer_q[entry];

    always_comb begin
      if (rst_n && u_psum.entry_valid_q[entry]) begin
        assert (32'(layer.words) <= MAX_WORDS);
        assert (layer.word_last == layer.words - 16'd1);
        assert ((32'(layer.channel_passes) <= MAX_PASSES) && (32'(layer.passes) <= MAX_PASSES));
        assert (layer.spill_pass_last == layer.channel_passes - 16'd2);
        assert (layer.usable == ((layer.channel_passes >= 16'd2) && (layer.words != '0)
            && (layer.passes >= layer.channel_passes)));
      end
    end
  end

  // Unmatched writes of the word per row, stream and entry
  logic [MESH_DIM-1:0][MESH_DIM-1:0][ENTRIES-1:0][CountW-1:0] pending_hits;
  logic [UnmatchedW-1:0] pending_total;

  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_row
    logic [1:0] spill_slot_valid;
    logic spill_head;
    logic spill_write_ptr;
    spill_slot_t [1:0] spill_slot;
    logic [1:0] reload_slot_valid;
    logic reload_head;
    logic reload_write_ptr;
    reload_slot_t [1:0] reload_slot;

    assign spill_slot_valid = u_psum.gen_row[row].u_spill.u_req_skid.entry_valid_q;
    assign spill_slot = u_psum.gen_row[row].u_spill.u_req_skid.entry_data_q;
    assign spill_head = u_psum.gen_row[row].u_spill.u_req_skid.read_ptr_q;
    assign spill_write_ptr = u_psum.gen_row[row].u_spill.u_req_skid.write_ptr_q;
    assign reload_slot_valid = u_psum.gen_row[row].u_reload.u_req_skid.entry_valid_q;
    assign reload_slot = u_psum.gen_row[row].u_reload.u_req_skid.entry_data_q;
    assign reload_head = u_psum.gen_row[row].u_reload.u_req_skid.read_ptr_q;
    assign reload_write_ptr = u_psum.gen_row[row].u_reload.u_req_skid.write_ptr_q;

    // Per-entry counts of the requests in each skid, which decide when an entry drains
    logic [ENTRIES-1:0][1:0] spill_outstanding;
    logic [ENTRIES-1:0][1:0] reload_outstanding;

    assign spill_outstanding  = u_psum.gen_row[row].u_spill.u_outstanding.count_q;
    assign reload_outstanding = u_psum.gen_row[row].u_reload.u_outstanding.count_q;

    // Check the skids fill from the read pointer on
    always_comb begin
      if (rst_n) begin
        assert ((spill_slot_valid == 2'b00 || spill_slot_valid == 2'b11)
            ? (spill_write_ptr == spill_head)
            : (spill_slot_valid[spill_head] && (spill_write_ptr != spill_head)));
        assert ((reload_slot_valid == 2'b00 || reload_slot_valid == 2'b11)
            ? (reload_write_ptr == reload_head)
            : (reload_slot_valid[reload_head] && (reload_write_ptr != reload_head)));
        for (int slot = 0; slot < 2; slot++) begin
          if (spill_slot_valid[slot]) begin
            assert ($countones(spill_slot[slot].stream) == 1);
          end
          if (reload_slot_valid[slot]) begin
            assert (32'(reload_slot[slot].stream) < MESH_DIM);
          end
        end
      end
    end

    // Check each entry's request counts match the skids
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
      logic [1:0] spill_in_skid;
      logic [1:0] reload_in_skid;

      always_comb begin
        spill_in_skid  = '0;
        reload_in_skid = '0;
        for (int slot = 0; slot < 2; slot++) begin
          spill_in_skid += 2'(spill_slot_valid[slot] && (spill_slot[slot].entry == 1'(entry)));
          reload_in_skid += 2'(reload_slot_valid[slot] && (reload_slot[slot].entry == 1'(entry)));
        end
      end

      always_comb begin
        if (rst_n) begin
          assert (spill_outstanding[entry] == spill_in_skid);
          assert (reload_outstanding[entry] == reload_in_skid);
          if (!u_psum.entry_valid_q[entry]) begin
            assert ((spill_in_skid == '0) && (reload_in_skid == '0));
          end
        end
      end
    end

    for (genvar stream = 0; stream < MESH_DIM; stream++) begin : gen_stream
      localparam int Own = row * MAX_MESH_DIM + stream;

      logic spill_active;
      logic spill_current;
      logic [ENTRIES-1:0] spill_pending;
      logic reload_active;
      logic reload_current;
      logic [ENTRIES-1:0] reload_pending;

      assign spill_active   = u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.active_q;
      assign spill_current  = u_psum.gen_row[row].u_spill.gen_stream[stream].u_stream.current_q;
      assign spill_pending  = u_psum.gen_row[row].u_spill.gen_stream[stream].u_stream.pending_q;
      assign reload_active  = u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.active_q;
      assign reload_current = u_psum.gen_row[row].u_reload.gen_stream[stream].u_stream.current_q;
      assign reload_pending = u_psum.gen_row[row].u_reload.gen_stream[stream].u_stream.pending_q;

      // Check a walk runs only in a loaded and started entry
      always_comb begin
        if (rst_n) begin
          if (spill_active) begin
            assert (u_psum.entry_valid_q[spill_current] && !spill_pending[spill_current]);
            assert (u_psum.spill_enable_q[spill_current][Own]);
          end
          if (reload_active) begin
            assert (u_psum.entry_valid_q[reload_current] && !reload_pending[reload_current]);
            assert (u_psum.reload_enable_q[reload_current][Own]);
          end
        end
      end

      for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
        hn_psum_layer_t layer;
        logic [GB_INDEX_W-1:0] base;
        logic spill_held;
        logic [PSUM_COUNT_W-1:0] written;
        logic [CountW-1:0] written_short;
        logic [CountW-1:0] read_short;
        logic spill_at_head;
        logic spill_at_tail;
        logic reload_at_head;
        logic reload_at_tail;
        logic [CountW-1:0] spill_queued;
        logic [CountW-1:0] reload_queued;
        logic reload_take;
        logic [CountW-1:0] read_count_q;

        assign layer = u_psum.layer_q[entry];
        assign base = GB_INDEX_W'(layer.words * GB_INDEX_W'(Own));
        // Count the accept that the writer holds in its register with the written words
        assign spill_held = u_psum.gen_row[row].u_spill.accepted_q
            && u_psum.gen_row[row].u_spill.accepted_stream_q[stream]
            && (u_psum.gen_row[row].u_spill.accepted_entry_q == 1'(entry));
        assign written = u_psum.gen_row[row].u_spill.written_q[stream][entry]
            + PSUM_COUNT_W'(spill_held);
        assign written_short = CountW'(written);
        assign read_short = read_count_q;

        assign spill_at_head = spill_slot_valid[spill_head] && spill_slot[spill_head].stream[stream]
            && (spill_slot[spill_head].entry == 1'(entry));
        assign spill_at_tail = spill_slot_valid[!spill_head]
            && spill_slot[!spill_head].stream[stream]
            && (spill_slot[!spill_head].entry == 1'(entry));
        assign reload_at_head = reload_slot_valid[reload_head]
            && (reload_slot[reload_head].stream == StreamW'(stream))
            && (reload_slot[reload_head].entry == 1'(entry));
        assign reload_at_tail = reload_slot_valid[!reload_head]
            && (reload_slot[!reload_head].stream == StreamW'(stream))
            && (reload_slot[!reload_head].entry == 1'(entry));
        assign spill_queued = CountW'(spill_at_head) + CountW'(spill_at_tail);
        assign reload_queued = CountW'(reload_at_head) + CountW'(reload_at_tail);

        // Count this stream's accepted reads of the entry since the entry's load
        assign reload_take = reload_gbuf_valid[row] && reload_gbuf_ready[row] && reload_at_head;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            read_count_q <= '0;
          end else if (cmd_flush || u_psum.entry_load[entry]) begin
            read_count_q <= '0;
          end else if (reload_take) begin
            read_count_q <= read_count_q + 1'b1;
          end
        end

        assign pending_hits[row][stream][entry] = word_hits(
            written_short, layer.words, base, watch_c
        ) - word_hits(
            read_short, layer.words, base, watch_c
        );

        always_comb begin
          if (rst_n) begin
            // Check an entry that is free is left by both streams
            if (!u_psum.entry_valid_q[entry]) begin
              assert (!spill_pending[entry] && !reload_pending[entry]);
              assert (!(spill_active && (spill_current == 1'(entry))));
              assert (!(reload_active && (reload_current == 1'(entry))));
            end

            // Check a stream that has not started the entry has no count and no request
            if (spill_pending[entry]) begin
              assert ((written == '0) && (spill_queued == '0));
            end
            if (reload_pending[entry]) begin
              assert ((read_short == '0) && (reload_queued == '0));
            end

            // Check only an enabled stream of a usable layer moves words
            if (!(u_psum.spill_enable_q[entry][Own] && layer.usable)) begin
              assert ((written == '0) && (spill_queued == '0));
            end
            if (!(u_psum.reload_enable_q[entry][Own] && layer.usable)) begin
              assert ((read_short == '0) && (reload_queued == '0));
            end

            // Check the counts stay inside one layer
            assert (32'(u_psum.gen_row[row].u_spill.written_q[stream][entry]) + 32'(spill_held)
                    + 32'(spill_queued) <= WordLimit);
            assert (32'(read_short) + 32'(reload_queued) <= 32'(written));

            // Check queued requests carry the next words of their stream
            if (spill_at_head) begin
              assert (spill_slot[spill_head].req.index ==
                      base + word_offset(written_short, layer.words));
            end
            if (spill_at_tail) begin
              assert (spill_slot[!spill_head].req.index ==
                      base + word_offset(written_short + CountW'(spill_at_head), layer.words));
            end
            if (reload_at_head) begin
              assert (reload_slot[reload_head].req.index ==
                      base + word_offset(read_short, layer.words));
            end
            if (reload_at_tail) begin
              assert (reload_slot[!reload_head].req.index ==
                      base + word_offset(read_short + CountW'(reload_at_head), layer.words));
            end

            // Check the walks of the entry against the counts
            if (spill_active && (spill_current == 1'(entry))) begin
              assert (walk_sound(
                  layer,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.word_q,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.pass_q,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.passes_left_q,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.base_q,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.index_q,
                  base
              ));
              assert (walk_steps(
                  layer,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.word_q,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.pass_q,
                  u_psum.gen_row[row].u_spill.gen_stream[stream].u_walk.passes_left_q
              ) == written_short + spill_queued);
            end
            if (reload_active && (reload_current == 1'(entry))) begin
              assert (walk_sound(
                  layer,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.word_q,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.pass_q,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.passes_left_q,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.base_q,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.index_q,
                  base
              ));
              assert (walk_steps(
                  layer,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.word_q,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.pass_q,
                  u_psum.gen_row[row].u_reload.gen_stream[stream].u_walk.passes_left_q
              ) == read_short + reload_queued);
              assert (u_psum.gen_row[row].u_reload.gen_stream[stream].requested_q
                      == PSUM_COUNT_W'(read_short) + PSUM_COUNT_W'(reload_queued));
              assert (u_psum.gen_row[row].u_reload.gen_stream[stream].requested_q
                      <= u_psum.gen_row[row].u_reload.gen_stream[stream].written_q);
              assert (u_psum.gen_row[row].u_reload.gen_stream[stream].written_q
                      <= u_psum.gen_row[row].u_spill.written_q[stream][entry]);
              assert (32'(u_psum.gen_row[row].u_reload.gen_stream[stream].source_q) == Own);
            end
            if (u_psum.entry_valid_q[entry]) begin
              assert (32'(u_psum.reload_source_q[entry][Own]) == Own);
            end

            // Check no stream has read the word more often than its writer wrote it
            assert (word_hits(
                read_short, layer.words, base, watch_c
            ) <= word_hits(
                written_short, layer.words, base, watch_c
            ));
          end
        end
      end
    end
  end

  // Check the saturating count covers every stream's unmatched writes
  always_comb begin
    pending_total = '0;
    for (int row = 0; row < MESH_DIM; row++) begin
      for (int stream = 0; stream < MESH_DIM; stream++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          pending_total += UnmatchedW'(pending_hits[row][stream][entry]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (pending_total <= unmatched_q);
    end
  end

endmodule
