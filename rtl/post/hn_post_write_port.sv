// Post-processing write port of one cluster row

module hn_post_write_port
  import hn_pkg::*;
  import hn_post_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int GROUP    = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           request_flush,
    input  hn_post_layer_t [          1:0] layer,
    input  logic           [GB_BANK_W-1:0] slot_count,
    // packers of the row
    input  logic           [ MESH_DIM-1:0] word_valid,
    output logic           [ MESH_DIM-1:0] word_ready,
    input  hn_post_word_t  [ MESH_DIM-1:0] word,
    output logic           [ MESH_DIM-1:0] word_accepted,
    output logic                           word_accepted_parity,
    // buffer port
    output logic                           write_valid,
    input  logic                           write_ready,
    output hn_gb_req_t                     write_req
);

  localparam int WRITER_W = (MESH_DIM > 1) ? $clog2(MESH_DIM) : 1;

  typedef struct packed {
    logic [WRITER_W-1:0] writer;
    logic parity;
    logic [GB_INDEX_W-1:0] index;
    logic [WORD_W-1:0] data;
  } queued_word_t;

  typedef struct packed {
    logic [WRITER_W-1:0] writer;
    logic parity;
    hn_gb_req_t req;
  } request_t;

  // Locate each packer's next word in the output region of its layer
  logic [MESH_DIM-1:0][GB_BANK_W-1:0] word_bank;
  logic [GB_BANKS-1:0][MESH_DIM-1:0] bank_request;
  logic [GB_BANKS-1:0] queue_ready;
  logic [GB_BANKS-1:0] bank_eligible;

  always_comb begin
    for (int pair = 0; pair < MESH_DIM; pair++) begin
      // Only the bank of the location is used
      /* verilator lint_off UNUSEDSIGNAL */
      hn_gb_location_t location;
      /* verilator lint_on UNUSEDSIGNAL */
      location = region_locate(layer[word[pair].parity].output_region, word[pair].index);
      word_bank[pair] = location.bank;
    end
  end

  always_comb begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      for (int pair = 0; pair < MESH_DIM; pair++) begin
        bank_request[bank][pair] = word_valid[pair] & (word_bank[pair] == GB_BANK_W'(bank));
      end
      bank_eligible[bank] = (bank_request[bank] != '0) & queue_ready[bank];
    end
  end

  // Take one word a cycle, choosing a bank with room in round-robin order and then one of the
  // packers waiting for it. The packers keep their turn per bank, because a single turn over all
  // packers skips a packer whenever its bank is full and hands the same packer every freed entry.
  logic [GB_BANKS-1:0] bank_grant;
  logic [GB_BANKS-1:0][MESH_DIM-1:0] bank_writer_grant;
  logic [MESH_DIM-1:0] writer_grant;
  logic writer_take;
  queued_word_t push_word;
  logic [GB_BANKS-1:0] queue_push;

  assign writer_take = (bank_eligible != '0) & ~flush;

  hn_rr_arb #(
      .N(GB_BANKS)
  ) u_bank_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bank_eligible),
      .advance(writer_take),
      .grant  (bank_grant)
  );

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : gen_writer_arb
    hn_rr_arb #(
        .N(MESH_DIM)
    ) u_writer_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (bank_request[bank]),
        .advance(writer_take & bank_grant[bank]),
        .grant  (bank_writer_grant[bank])
    );
  end

  always_comb begin
    writer_grant = '0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      writer_grant |= bank_writer_grant[bank] & {MESH_DIM{bank_grant[bank]}};
    end
  end

  assign word_ready = writer_grant & {MESH_DIM{~flush}};
  assign queue_push = bank_grant & {GB_BANKS{writer_take}};

  always_comb begin
    push_word = '0;
    for (int pair = 0; pair < MESH_DIM; pair++) begin
      if (writer_grant[pair]) begin
        push_word.writer = WRITER_W'(pair);
        push_word.parity = word[pair].parity;
        push_word.index  = word[pair].index;
        push_word.data   = word[pair].data;
      end
    end
  end

  // Bank queues
  logic [GB_BANKS-1:0] queue_valid;
  logic [GB_BANKS-1:0] queue_pop;
  queued_word_t [GB_BANKS-1:0] queue_head;

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : gen_queue
    hn_pointer_skid #(
        .WIDTH($bits(queued_word_t))
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (queue_push[bank]),
        .in_ready (queue_ready[bank]),
        .in_data  (push_word),
        .out_valid(queue_valid[bank]),
        .out_ready(queue_pop[bank]),
        .out_data (queue_head[bank])
    );
  end

  // Follow the layer of the newest word for the slot
  logic slot_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_parity_q <= 1'b0;
    end else if (writer_take) begin
      slot_parity_q <= push_word.parity;
    end
  end

  // Pick the slot bank's queue, else the first non-empty queue after it. The slot is the bank that
  // the row owns in the next cycle, when the picked word is offered, and no two rows own one bank
  // of a region of four or eight banks.
  logic [1:0] slot_bank_log2;
  logic [GB_BANK_W-1:0] slot_first_bank;
  logic [GB_BANK_W-1:0] slot_lane_mask;
  logic [GB_BANK_W-1:0] slot_bank;
  logic [GB_BANKS-1:0] rotated_valid;
  logic [GB_BANKS-1:0] rotated_pick;
  logic [GB_BANKS-1:0] queue_pick;

  assign slot_bank_log2 = layer[slot_parity_q].output_region.bank_log2;
  assign slot_first_bank = layer[slot_parity_q].output_region.first_bank;
  assign slot_lane_mask = GB_BANK_W'((1 << slot_bank_log2) - 1);
  assign slot_bank = slot_first_bank
      | ((GB_BANK_W'(GROUP) + slot_count + GB_BANK_W'(1)) & slot_lane_mask);

  always_comb begin
    for (int step = 0; step < GB_BANKS; step++) begin
      rotated_valid[step] = queue_valid[slot_bank+GB_BANK_W'(step)];
    end
  end

  assign rotated_pick = rotated_valid & (~rotated_valid + 1'b1);

  always_comb begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      queue_pick[bank] = rotated_pick[GB_BANK_W'(bank)-slot_bank];
    end
  end

  // Request register. A refused request stays as it is until the buffer takes it, and only the
  // buffer's ready reaches the register enables late in the cycle.
  logic request_valid_q;
  request_t request_q;
  request_t request_next;
  logic request_accept;
  logic request_free;
  logic request_load;

  assign request_accept = write_valid & write_ready;
  assign request_free = ~request_valid_q | request_accept;
  assign request_load = request_free & (queue_valid != '0) & ~flush;
  assign queue_pop = queue_pick & {GB_BANKS{request_load}};

  always_comb begin
    queued_word_t picked;
    picked = '0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      picked |= queue_head[bank] & {$bits(queued_word_t) {queue_pick[bank]}};
    end
    request_next.writer = picked.writer;
    request_next.parity = picked.parity;
    request_next.req.write = 1'b1;
    request_next.req.region = layer[picked.parity].output_region;
    request_next.req.index = picked.index;
    request_next.req.wdata = picked.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (flush) begin
      request_valid_q <= 1'b0;
    end else if (request_free) begin
      request_valid_q <= request_load;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_q <= request_next;
    end
  end

  assign write_valid = request_valid_q & ~request_flush;
  assign write_req   = request_q.req;

  // Report accepted words to their packer
  for (genvar pair = 0; pair < MESH_DIM; pair++) begin : gen_accepted
    assign word_accepted[pair] = request_accept & (request_q.writer == WRITER_W'(pair));
  end

  assign word_accepted_parity = request_q.parity;

endmodule
