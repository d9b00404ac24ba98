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
  logic [GATHER_ENTRIES-1:0][WORD_BYTES-1:0] entry_need_q;
  logic [GATHER_ENTRIES-1:0][WORD_W-1:0] entry_data_q;

  // Spread the two lane bytes over the word
  logic [2:0] position_next;
  logic [WORD_BYTES-1:0] in_have;
  logic [WORD_W-1:0] in_data;

  assign position_next = in_pair.meta.position + 3'd1;

  always_comb begin
    in_have = '0;
    in_data = '0;
    for (int slot = 0; slot < WORD_BYTES; slot++) begin
      if (in_pair.meta.lane_valid[0] && in_pair.meta.position == 3'(slot)) begin
        in_have[slot] = 1'b1;
        in_data[8*slot+:8] = in_pair.value[0];
      end
      if (in_pair.meta.lane_valid[1] && position_next == 3'(slot)) begin
        in_have[slot] = 1'b1;
        in_data[8*slot+:8] = in_pair.value[1];
      end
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

  assign drain = (entry_full != '0) & queue_ready & ~flush;

  always_comb begin
    drain_word = '0;
    for (int entry = 0; entry < GATHER_ENTRIES; entry++) begin
      if (full_pick[entry]) begin
        drain_word.parity = entry_parity_q[entry];
        drain_word.index  = entry_index_q[entry];
        drain_word.data   = entry_data_q[entry];
      end
    end
  end

  // Update entries
  for (genvar entry = 0; entry < GATHER_ENTRIES; entry++) begin : gen_entry
    logic merge;
    logic allocate;
    logic [WORD_BYTES-1:0] have_next;
    logic [WORD_BYTES-1:0] need_next;
    logic complete;

    assign merge = in_take & ~marker_only & entry_hit[entry];
    assign allocate = in_take & ~marker_only & (entry_hit == '0) & free_pick[entry];
    assign have_next = allocate ? in_have : (entry_have_q[entry] | in_have);
    assign need_next = allocate ? in_pair.meta.need_mask : entry_need_q[entry];
    assign complete = ((have_next | ~need_next) == '1);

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
        entry_parity_q[entry] <= in_pair.meta.parity;
        entry_index_q[entry]  <= in_pair.meta.index;
        entry_need_q[entry]   <= in_pair.meta.need_mask;
      end
    end

    always_ff @(posedge clk) begin
      if (merge || allocate) begin
        entry_have_q[entry] <= have_next;
      end
    end

    // Bytes never written stay zero, which covers channels past the layer's last
    for (genvar slot = 0; slot < WORD_BYTES; slot++) begin : gen_byte
      always_ff @(posedge clk) begin
        if (allocate || (merge && in_have[slot])) begin
          entry_data_q[entry][8*slot+:8] <= in_data[8*slot+:8];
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
