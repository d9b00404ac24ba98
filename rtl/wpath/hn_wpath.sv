// Weight staging ring and packet parser

module hn_wpath
  import hn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             cmd_wpath_cfg_valid,
    output logic                             wpath_cmd_cfg_ready,
    input  hn_wpath_cfg_t                    cmd_wpath_cfg,
    input  logic                             dma_wpath_reserve_valid,
    output logic                             wpath_dma_reserve_ready,
    input  logic          [             4:0] dma_wpath_reserve_beats,
    output logic          [WRING_SLOT_W-1:0] wpath_dma_reserve_slot,
    input  logic                             dma_wpath_write_valid,
    input  logic          [WRING_SLOT_W-1:0] dma_wpath_write_slot,
    input  logic          [  AXI_DATA_W-1:0] dma_wpath_write_data,
    output logic                             wpath_mesh_valid,
    input  logic                             mesh_wpath_ready,
    output hn_flit_t                         wpath_mesh_flit,
    output logic                             wpath_cmd_done,
    input  logic                             cmd_sources_stop,
    input  logic                             cmd_flush
);

  localparam int PtrWidth = WRING_SLOT_W + 1;
  localparam int BeatCountWidth = 28;
  localparam int BeatQueueDepth = 4;
  localparam int CreditWidth = $clog2(BeatQueueDepth + 1);
  localparam logic [CreditWidth-1:0] CreditFull = CreditWidth'(BeatQueueDepth);
  localparam logic [PtrWidth-1:0] RingSlots = PtrWidth'(WRING_SLOTS);

  typedef struct packed {
    logic parity;
    logic discard;
    logic last;
    logic empty;
  } beat_info_t;

  typedef struct packed {
    logic last_packet;
    logic pass_parity;
    logic col_all;
    logic row_all;
    logic [TAG_ID_W-1:0] col;
    logic [TAG_ID_W-1:0] row;
  } packet_tag_t;

  typedef struct packed {
    beat_info_t info;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // Ring pointers: reserved up to reserve, read issued up to read, freed up to free
  logic [PtrWidth-1:0] reserve_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] free_ptr_q;
  logic [WRING_SLOTS-1:0] landed_q;

  logic [PtrWidth-1:0] ring_used;
  logic [PtrWidth-1:0] ring_free;
  logic reserve_fire;
  logic [PtrWidth-1:0] window_size;
  logic [WRING_SLOT_W-1:0] write_offset;
  logic write_in_window;
  logic write_valid_q;
  logic [WRING_SLOT_W-1:0] write_slot_q;
  logic [AXI_DATA_W-1:0] write_data_q;

  // Configuration
  logic active_q;
  logic shadow_valid_q;
  hn_wpath_cfg_t shadow_cfg_q;
  logic cfg_take;
  logic issue_active_q;
  logic [BeatCountWidth-1:0] issue_count_q;
  logic issue_empty_q;
  logic issue_parity_q;
  logic issue_discard_q;
  logic issue_load;
  logic issue_ends;
  logic [BeatCountWidth-1:0] shadow_beats;
  logic [3:0] stream_bytes_unused;

  // Read pipeline
  logic slot_landed;
  logic issue_go;
  logic issue_read;
  beat_info_t issue_info;
  logic [1:0] pipe_valid_q;
  beat_info_t [1:0] pipe_info_q;
  logic [CreditWidth-1:0] credit_q;
  logic ram_rd_valid_unused;
  logic [AXI_DATA_W-1:0] ram_rd_data;
  beat_t queue_in;
  logic queue_in_ready_unused;
  logic [CreditWidth-1:0] queue_level_unused;

  // Parser
  logic beat_valid;
  beat_t beat_head;
  logic beat_pop;
  logic half_q;
  logic [WORD_W-1:0] parse_word;
  logic parse_word_last;
  logic parse_drop;
  logic parse_header;
  logic parse_emit;
  logic parse_step;
  logic expect_header_q;
  logic stream_over_q;
  logic [15:0] remaining_q;
  packet_tag_t header_q;
  hn_weight_header_t word_header;
  hn_flit_t flit_next;
  logic flit_ready;
  logic done_q;
  logic [1:0] flit_level_unused;
  logic [27:0] header_reserved_unused;

  // Keep the reserve and configuration ports closed through reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Reserve contiguous slots at the reserve pointer
  assign ring_used = reserve_ptr_q - free_ptr_q;
  assign ring_free = RingSlots - ring_used;
  assign wpath_dma_reserve_ready = active_q & ~cmd_sources_stop & ~cmd_flush
      & (ring_free >= PtrWidth'(dma_wpath_reserve_beats));
  assign reserve_fire = dma_wpath_reserve_valid & wpath_dma_reserve_ready;
  assign wpath_dma_reserve_slot = reserve_ptr_q[WRING_SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_ptr_q <= '0;
    end else if (reserve_fire) begin
      reserve_ptr_q <= reserve_ptr_q + PtrWidth'(dma_wpath_reserve_beats);
    end
  end

  // Keep writes to reserved, unread slots only, so stale beats after a flush are dropped
  assign window_size = reserve_ptr_q - read_ptr_q;
  assign write_offset = dma_wpath_write_slot - read_ptr_q[WRING_SLOT_W-1:0];
  assign write_in_window = (PtrWidth'(write_offset) < window_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= dma_wpath_write_valid & write_in_window & ~cmd_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_wpath_write_valid) begin
      write_slot_q <= dma_wpath_write_slot;
      write_data_q <= dma_wpath_write_data;
    end
  end

  // Landed flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else begin
      for (int slot = 0; slot < WRING_SLOTS; slot++) begin
        if (cmd_flush || (issue_read && (read_ptr_q[WRING_SLOT_W-1:0] == WRING_SLOT_W'(slot)))) begin
          landed_q[slot] <= 1'b0;
        end else if (write_valid_q && (write_slot_q == WRING_SLOT_W'(slot))) begin
          landed_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Shadow configuration
  assign wpath_cmd_cfg_ready = active_q & ~shadow_valid_q;
  assign cfg_take = cmd_wpath_cfg_valid & wpath_cmd_cfg_ready & ~cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
    end else if (cmd_flush || cfg_take || issue_load) begin
      shadow_valid_q <= ~cmd_flush & cfg_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      shadow_cfg_q <= cmd_wpath_cfg;
    end
  end

  // Count the layer's beats; a layer without beats sends one empty marker
  assign shadow_beats = shadow_cfg_q.stream_bytes[31:4];
  assign stream_bytes_unused = shadow_cfg_q.stream_bytes[3:0];
  assign issue_ends = issue_go & (issue_empty_q | (issue_count_q == BeatCountWidth'(1)));
  assign issue_load = shadow_valid_q & (~issue_active_q | issue_ends) & ~cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
    end else if (cmd_flush || issue_load || issue_ends) begin
      issue_active_q <= ~cmd_flush & issue_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count_q   <= '0;
      issue_empty_q   <= 1'b0;
      issue_parity_q  <= 1'b0;
      issue_discard_q <= 1'b0;
    end else if (issue_load) begin
      issue_count_q   <= shadow_beats;
      issue_empty_q   <= (shadow_beats == '0);
      issue_parity_q  <= shadow_cfg_q.layer_parity;
      issue_discard_q <= shadow_cfg_q.discard;
    end else if (issue_go) begin
      issue_count_q <= issue_count_q - BeatCountWidth'(1);
    end
  end

  // Read each slot in order once it has landed
  assign slot_landed = landed_q[read_ptr_q[WRING_SLOT_W-1:0]];
  assign issue_go = issue_active_q & (credit_q != '0) & (issue_empty_q | slot_landed) & ~cmd_flush;
  assign issue_read = issue_go & ~issue_empty_q;
  assign issue_info.parity = issue_parity_q;
  assign issue_info.discard = issue_discard_q;
  assign issue_info.last = issue_empty_q | (issue_count_q == BeatCountWidth'(1));
  assign issue_info.empty = issue_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (cmd_flush || issue_read) begin
      read_ptr_q <= cmd_flush ? reserve_ptr_q : read_ptr_q + 1'b1;
    end
  end

  hn_rf_1r1w #(
      .ROWS (WRING_SLOTS),
      .WIDTH(AXI_DATA_W)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (write_valid_q),
      .wr_addr (write_slot_q),
      .wr_data (write_data_q),
      .rd_en   (issue_read),
      .rd_addr (read_ptr_q[WRING_SLOT_W-1:0]),
      .rd_valid(ram_rd_valid_unused),
      .rd_data (ram_rd_data)
  );

  // Track reads through the two-cycle RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= cmd_flush ? '0 : {pipe_valid_q[0], issue_go};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_go) begin
      pipe_info_q[0] <= issue_info;
    end
    if (pipe_valid_q[0]) begin
      pipe_info_q[1] <= pipe_info_q[0];
    end
  end

  // Free a slot once its data has left the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ptr_q <= '0;
    end else if (cmd_flush || (pipe_valid_q[1] && !pipe_info_q[1].empty)) begin
      free_ptr_q <= cmd_flush ? reserve_ptr_q : free_ptr_q + 1'b1;
    end
  end

  // Beat queue, with room kept for every read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditFull;
    end else if (cmd_flush || (issue_go != beat_pop)) begin
      if (cmd_flush) begin
        credit_q <= CreditFull;
      end else begin
        credit_q <= issue_go ? credit_q - 1'b1 : credit_q + 1'b1;
      end
    end
  end

  assign queue_in.info = pipe_info_q[1];
  assign queue_in.data = pipe_info_q[1].empty ? '0 : ram_rd_data;

  hn_noc_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BeatQueueDepth)
  ) u_beat_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cmd_flush),
      .in_valid (pipe_valid_q[1]),
      .in_ready (queue_in_ready_unused),
      .in_data  (queue_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_head),
      .level    (queue_level_unused)
  );

  // Split each beat into two words, low word first
  assign parse_word = half_q ? beat_head.data[AXI_DATA_W-1:WORD_W] : beat_head.data[WORD_W-1:0];
  assign parse_word_last = beat_head.info.empty | (beat_head.info.last & half_q);
  assign word_header = hn_weight_header_t'(parse_word);
  assign header_reserved_unused = word_header.reserved;

  // Classify the word
  assign parse_drop = beat_head.info.empty | beat_head.info.discard | stream_over_q;
  assign parse_header = ~parse_drop & expect_header_q;
  assign parse_emit = ~parse_drop & ~expect_header_q;
  assign parse_step = beat_valid & ~cmd_sources_stop & ~cmd_flush & (~parse_emit | flit_ready);
  assign beat_pop = parse_step & (half_q | beat_head.info.empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (cmd_flush || parse_step) begin
      half_q <= ~cmd_flush & ~half_q & ~beat_head.info.empty;
    end
  end

  // Packet state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_header_q <= 1'b1;
      stream_over_q <= 1'b0;
      remaining_q <= '0;
      header_q <= '0;
    end else if (cmd_flush || (parse_step && parse_word_last)) begin
      expect_header_q <= 1'b1;
      stream_over_q   <= 1'b0;
    end else if (parse_step && parse_header) begin
      header_q.last_packet <= word_header.last_packet;
      header_q.pass_parity <= word_header.pass_parity;
      header_q.col_all <= word_header.col_all;
      header_q.row_all <= word_header.row_all;
      header_q.col <= word_header.col;
      header_q.row <= word_header.row;
      remaining_q <= word_header.words;
      expect_header_q <= (word_header.words == '0);
      stream_over_q <= (word_header.words == '0) & word_header.last_packet;
    end else if (parse_step && parse_emit) begin
      remaining_q <= remaining_q - 16'd1;
      if (remaining_q == 16'd1) begin
        expect_header_q <= 1'b1;
        stream_over_q   <= header_q.last_packet;
      end
    end
  end

  // Build the flit
  assign flit_next.tag.layer_parity = beat_head.info.parity;
  assign flit_next.tag.pass_parity = header_q.pass_parity;
  assign flit_next.tag.last = header_q.last_packet & (remaining_q == 16'd1);
  assign flit_next.tag.row_all = header_q.row_all;
  assign flit_next.tag.col_all = header_q.col_all;
  assign flit_next.tag.row = header_q.row;
  assign flit_next.tag.col = header_q.col;
  assign flit_next.data = parse_word;

  hn_noc_fifo #(
      .WIDTH($bits(hn_flit_t)),
      .DEPTH(2)
  ) u_flit_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cmd_flush),
      .in_valid (parse_step & parse_emit),
      .in_ready (flit_ready),
      .in_data  (flit_next),
      .out_valid(wpath_mesh_valid),
      .out_ready(mesh_wpath_ready),
      .out_data (wpath_mesh_flit),
      .level    (flit_level_unused)
  );

  // Report the end of each layer's stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= parse_step & parse_word_last;
    end
  end

  assign wpath_cmd_done = done_q;

endmodule
