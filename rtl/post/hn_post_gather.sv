// Post-processing word gather

module hn_post_gather
  import hn_pkg::*;
  import hn_post_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic               [1:0] layer_release,
    // finished bytes
    input  logic                     in_valid,
    output logic                     in_ready,
    input  hn_post_byte_pair_t       in_pair,
    // completed words
    output logic                     out_valid,
    input  logic                     out_ready,
    output hn_post_word_t            out_word,
    // write acceptance by the buffer
    input  logic                     word_accepted,
    input  logic                     word_accepted_parity,
    // every word of a layer written
    output logic               [1:0] layer_done
);

  localparam int INFLIGHT_W = 3;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_OPEN,
    ENTRY_FULL
  } entry_state_e;

  // Gather table
  entry_state_e [GATHER_ENTRIES-1:0] entry_state_q;
  logic [GATHER_ENTRIES-1:0] entry_parity_q;
  logic [GATHER_ENTRIES-1:0][GB_INDEX_W-1:0] entry_index_q;
  logic [GATHER_ENTRIES-1:0][WORD_BYTES-1:0] entry_have_q;
  logic [GATHER_ENTRIES-1:0][GATHER_COUNT_W-1:0] entry_count_q;
  logic [GATHER_ENTRIES-1:0][GATHER_COUNT_W-1:0] entry_needed_q;
  logic [GATHER_ENTRIES-1:0] entry_average_q;
  logic [GATHER_ENTRIES-1:0][WORD_BYTES-1:0][POOL_SUM_W-1:0] entry_data_q;

  // Spread the two lane bytes over the word
  logic [2:0] position_next;
  logic [WORD_BYTES-1:0] in_have;
  logic [WORD_BYTES-1:0][POOL_SUM_W-1:0] in_value;
  logic [GATHER_COUNT_W-1:0] in_count;
  logic [GATHER_COUNT_W-1:0] in_needed;

  assign position_next = in_pair.meta.position + 3'd1;

  always_comb begin
    in_have  = '0;
    in_value = '0;
    for (int slot = 0; slot < WORD_BYTES; slot++) begin
      if (in_pair.meta.lane_valid[0] && in_pair.meta.position == 3'(slot)) begin
        in_have[slot]  = 1'b1;
        in_value[slot] = POOL_SUM_W'($signed(in_pair.value[0]));
      end
      if (in_pair.meta.lane_valid[1] && position_next == 3'(slot)) begin
        in_have[slot]  = 1'b1;
        in_value[slot] = POOL_SUM_W'($signed(in_pair.value[1]));
      end
    end
  end

  // Count the values a word still needs, four per byte when pooled
  always_comb begin
    in_count  = GATHER_COUNT_W'(in_pair.meta.lane_valid[0]) + GATHER_COUNT_W'(in_pair.meta.lane_valid[1]);
    in_needed = '0;
    for (int slot = 0; slot < WORD_BYTES; slot++) begin
      in_needed += GATHER_COUNT_W'(in_pair.meta.need_mask[slot]);
    end
    if (in_pair.meta.pooled) begin
      in_needed = in_needed << 2;
    end
  end

  // Match against open words and find a free entry
  logic [GATHER_ENTRIES-1:0] entry_hit;
  logic [GATHER_ENTRIES-1:0] entry_free;
  logic [GATHER_ENTRIES-1:0] entry_full;
  logic [GATHER_ENTRIES-1:0] free_pick;
  logic [GATHER_ENTRIES-1:0] full_pick;
  logic marker_only;
  logic in_take;

  for (genvar entry = 0; entry < GATHER_ENTRIES; entry++) begin : gen_match
    assign entry_hit[entry] = (entry_state_q[entry] == ENTRY_OPEN)
        & (entry_parity_q[entry] == in_pair.meta.parity)
        & (entry_index_q[entry] == in_pair.meta.index);
    assign entry_free[entry] = (entry_state_q[entry] == ENTRY_FREE);
    assign entry_full[entry] = (entry_state_q[entry] == ENTRY_FULL);
  end

  assign free_pick = entry_free & (~entry_free + 1'b1);
  assign full_pick = entry_full & (~entry_full + 1'b1);
  assign marker_only = (in_pair.meta.lane_valid == 2'b00);
  assign in_ready = ~flush & (marker_only | (entry_hit != '0) | (entry_free != '0));
  assign in_take = in_valid & in_ready;

  // Drain one completed word a cycle
  logic queue_ready;
  logic drain;
  hn_post_word_t drain_word;
  logic drain_parity;
  logic [GB_INDEX_W-1:0] drain_index;
  logic drain_average;
  logic [WORD_BYTES-1:0][POOL_SUM_W-1:0] drain_data;
  logic [WORD_W-1:0] drain_bytes;

  assign drain = (entry_full != '0) & queue_ready & ~flush;

  always_comb begin
    drain_parity = 1'b0;
    drain_index = '0;
    drain_average = 1'b0;
    drain_data = '0;
    for (int entry = 0; entry < GATHER_ENTRIES; entry++) begin
      if (full_pick[entry]) begin
        drain_parity = entry_parity_q[entry];
        drain_index = entry_index_q[entry];
        drain_average = entry_average_q[entry];
        drain_data = entry_data_q[entry];
      end
    end
  end

  // Round the window sums of an average pool, where (sum + 2) >>> 2 is sum[9:2] plus sum[1]
  for (genvar slot = 0; slot < WORD_BYTES; slot++) begin : gen_round
    logic [ACT_W-1:0] rounded;

    assign rounded = drain_data[slot][POOL_SUM_W-1:2] + ACT_W'(drain_data[slot][1]);
    assign drain_bytes[8*slot+:8] = drain_average ? rounded : drain_data[slot][ACT_W-1:0];
  end

  always_comb begin
    drain_word.parity = drain_parity;
    drain_word.index  = drain_index;
    drain_word.data   = drain_bytes;
  end

  // Update entries
  for (genvar entry = 0; entry < GATHER_ENTRIES; entry++) begin : gen_entry
    logic merge;
    logic allocate;
    logic [GATHER_COUNT_W-1:0] count_next;
    logic [GATHER_COUNT_W-1:0] needed_next;
    logic complete;

    // Decide from the valid alone, because a flush frees every entry anyway and the ready would
    // put the flush on the enables of the whole entry
    assign merge = in_valid & ~marker_only & entry_hit[entry];
    assign allocate = in_valid & ~marker_only & (entry_hit == '0) & free_pick[entry];
    assign count_next = (allocate ? '0 : entry_count_q[entry]) + in_count;
    assign needed_next = allocate ? in_needed : entry_needed_q[entry];
    assign complete = (count_next == needed_next);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_state_q[entry] <= ENTRY_FREE;
      end else if (flush) begin
        entry_state_q[entry] <= ENTRY_FREE;
      end else if (merge || allocate) begin
        entry_state_q[entry] <= complete ? ENTRY_FULL : ENTRY_OPEN;
      end else if (drain && full_pick[entry]) begin
        entry_state_q[entry] <= ENTRY_FREE;
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        entry_parity_q[entry]  <= in_pair.meta.parity;
        entry_index_q[entry]   <= in_pair.meta.index;
        entry_needed_q[entry]  <= in_needed;
        entry_average_q[entry] <= in_pair.meta.average;
      end
    end

    always_ff @(posedge clk) begin
      if (merge || allocate) begin
        entry_have_q[entry]  <= allocate ? in_have : (entry_have_q[entry] | in_have);
        entry_count_q[entry] <= count_next;
      end
    end

    // Bytes never written stay zero, which covers channels past the layer's last
    for (genvar slot = 0; slot < WORD_BYTES; slot++) begin : gen_byte
      logic signed [POOL_SUM_W-1:0] held;
      logic signed [POOL_SUM_W-1:0] incoming;
      logic [POOL_SUM_W-1:0] combined;

      assign held = entry_data_q[entry][slot];
      assign incoming = in_value[slot];

      always_comb begin
        if (!entry_have_q[entry][slot]) begin
          combined = incoming;
        end else if (entry_average_q[entry]) begin
          combined = held + incoming;
        end else begin
          combined = (incoming > held) ? incoming : held;
        end
      end

      always_ff @(posedge clk) begin
        if (allocate) begin
          entry_data_q[entry][slot] <= in_have[slot] ? in_value[slot] : '0;
        end else if (merge && in_have[slot]) begin
          entry_data_q[entry][slot] <= combined;
        end
      end
    end
  end

  // Word queue towards the group's write port
  logic queue_valid;
  logic [$clog2(WORD_QUEUE_DEPTH+1)-1:0] queue_level_unused;

  hn_fifo #(
      .WIDTH($bits(hn_post_word_t)),
      .DEPTH(WORD_QUEUE_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain),
      .in_ready (queue_ready),
      .in_data  (drain_word),
      .out_valid(queue_valid),
      .out_ready(out_ready | flush),
      .out_data (out_word),
      .level    (queue_level_unused)
  );

  assign out_valid = queue_valid & ~flush;

  // Track end markers and words not yet accepted, per parity
  logic [1:0] end_seen_q;
  logic [1:0][INFLIGHT_W-1:0] inflight_q;
  logic [1:0] entries_busy;

  for (genvar parity = 0; parity < 2; parity++) begin : gen_layer
    logic count_up;
    logic count_down;

    assign count_up   = drain & (drain_word.parity == 1'(parity));
    assign count_down = word_accepted & (word_accepted_parity == 1'(parity));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[parity] <= '0;
      end else if (flush) begin
        inflight_q[parity] <= '0;
      end else if (count_up != count_down) begin
        inflight_q[parity] <= count_up ? inflight_q[parity] + 1'b1 : inflight_q[parity] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_seen_q[parity] <= 1'b0;
      end else if (flush || layer_release[parity]) begin
        end_seen_q[parity] <= 1'b0;
      end else if (in_take && in_pair.meta.end_marker && in_pair.meta.parity == 1'(parity)) begin
        end_seen_q[parity] <= 1'b1;
      end
    end

    always_comb begin
      entries_busy[parity] = 1'b0;
      for (int entry = 0; entry < GATHER_ENTRIES; entry++) begin
        entries_busy[parity] |= (entry_state_q[entry] != ENTRY_FREE)
            & (entry_parity_q[entry] == 1'(parity));
      end
    end

    assign layer_done[parity] = end_seen_q[parity] & ~entries_busy[parity]
        & (inflight_q[parity] == '0);
  end

endmodule
