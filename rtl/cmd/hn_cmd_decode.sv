// Descriptor decode and validation

module hn_cmd_decode
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [SLOT_W-1:0] restart_slot,

    // Slots and their first beats
    input logic           [SLOTS-1:0]                 slot_fetching,
    input logic           [SLOTS-1:0]                 slot_blocked,
    input logic           [SLOTS-1:0]                 head_arrived,
    input hn_desc_flags_t [SLOTS-1:0]                 head_flags,
    input logic           [SLOTS-1:0][DESC_BEATS-1:0] beat_arrived,
    input logic                                       config_free,

    // Descriptor store reads
    output logic                       read_valid,
    output logic [DESC_RAM_ADDR_W-1:0] read_addr,
    input  logic                       read_grant,
    input  logic                       ram_data_valid,
    input  logic                       ram_data_for_issue,
    input  logic [     AXI_DATA_W-1:0] ram_data,

    // Configuration capture and the captured sections
    output logic                             capture_valid,
    output logic          [ DESC_BEAT_W-1:0] capture_beat,
    output logic          [  AXI_DATA_W-1:0] capture_data,
    input  hn_layer_t                        layer,
    input  hn_mapping_t                      mapping,
    input  hn_placement_t [MAX_CLUSTERS-1:0] placements,

    // Verdict
    output logic                             verdict_valid,
    output logic            [    SLOT_W-1:0] verdict_slot,
    output logic                             verdict_legal,
    output hn_fault_field_e                  verdict_field,
    output hn_cmd_summary_t                  verdict_summary,
    output logic            [SB_REGIONS-1:0] verdict_used,
    output logic                             busy,

    // Sections parsed so far, for the early wake
    output logic                  early_clusters,
    output logic [SB_REGIONS-1:0] early_regions
);

  localparam int LastBeat = (DESC_OFF_WEIGHT_ROUTES + MAX_CLUSTERS * DESC_ROUTE_BYTES) /
      AXI_BEAT_BYTES - 1;
  localparam int LayerFirstBeat = DESC_OFF_LAYER / AXI_BEAT_BYTES;
  localparam int PlacementLastBeat = DESC_OFF_FEEDERS / AXI_BEAT_BYTES - 1;
  localparam int XferLastBeat = XFER_FIRST_BEAT + XFERS * XFER_BEATS - 1;
  localparam int Fields = 20;
  localparam int XferIndexW = $clog2(XFERS);

  // Bit of each field in the failure vectors
  localparam int FailMagic = int'(FIELD_MAGIC);
  localparam int FailWeightStream = int'(FIELD_WEIGHT_STREAM);
  localparam int FailSemaphore = int'(FIELD_SEMAPHORE);
  localparam int FailXferInput = int'(FIELD_XFER_INPUT);
  localparam int FailXferResidual = int'(FIELD_XFER_RESIDUAL);
  localparam int FailXferParam = int'(FIELD_XFER_PARAM);
  localparam int FailXferStore = int'(FIELD_XFER_STORE);
  localparam int FailLayerShape = int'(FIELD_LAYER_SHAPE);
  localparam int FailRegion = int'(FIELD_REGION);
  localparam int FailScratchpad = int'(FIELD_SCRATCHPAD);
  localparam int FailRoute = int'(FIELD_ROUTE);
  localparam int FailChannelBlock = int'(FIELD_CHANNEL_BLOCK);
  localparam int FailOutputGroup = int'(FIELD_OUTPUT_GROUP);
  localparam int FailPoolWindow = int'(FIELD_POOL_WINDOW);
  localparam int FailFeeder = int'(FIELD_FEEDER);
  localparam int FailUnsupported = int'(FIELD_UNSUPPORTED);
  localparam int FailGather = 18;
  localparam int FailLookAhead = int'(FIELD_LOOK_AHEAD);

  typedef enum logic [1:0] {
    DECODE_IDLE,
    DECODE_READ,
    DECODE_WAIT,
    DECODE_VERDICT
  } decode_state_e;

  localparam logic [MAX_CLUSTERS-1:0] BuildClusters = build_clusters(MESH_DIM);

  decode_state_e state_q;
  logic [SLOT_W-1:0] slot_q;
  logic capture_enable_q;

  // Read pipeline, matching the store's two-cycle read, then one register for the beat
  logic [2:0] pipe_valid_q;
  logic [2:0][DESC_BEAT_W-1:0] pipe_beat_q;
  logic [AXI_DATA_W-1:0] beat_data_q;
  logic data_valid;
  logic [DESC_BEAT_W-1:0] data_beat;

  logic start_decode;
  logic read_fire;
  logic all_read;
  logic checks_done;

  assign start_decode = (state_q == DECODE_IDLE) && slot_fetching[slot_q] && head_arrived[slot_q] &&
      !slot_blocked[slot_q] &&
      (!(head_flags[slot_q].compute || head_flags[slot_q].weights) || config_free) && !clear;

  // Read four streams, each in beat order, taking every beat once it has landed: the front
  // (flags, weight stream, semaphores, transfers), the layer sections, the feeder programs and the
  // route tables. A stream opens only when every beat in its prerequisite mask has been read, so a
  // check never sees a beat before the beats it is compared with, whatever order the bursts land in.
  localparam int Streams = 4;
  localparam int StreamW = $clog2(Streams);
  localparam int StreamFront = 0;
  localparam int StreamLayer = 1;
  localparam int StreamPrograms = 2;
  localparam int StreamRoutes = 3;
  localparam int FrontLastBeat = XferLastBeat;
  localparam int MappingLastBeat = DESC_OFF_PLACEMENT / AXI_BEAT_BYTES - 1;
  localparam int ProgramLastBeat = DESC_OFF_ACT_ROUTES / AXI_BEAT_BYTES - 1;
  localparam int RouteWait = 3;

  function automatic logic [DESC_BEATS-1:0] beat_span(int first, int last);
    logic [DESC_BEATS-1:0] span;
    span = '0;
    for (int beat = first; beat <= last; beat++) begin
      span[beat] = 1'b1;
    end
    return span;
  endfunction

  localparam logic [Streams-1:0][DESC_BEAT_W-1:0] StreamFirst = {
    DESC_BEAT_W'(ProgramLastBeat + 1),
    DESC_BEAT_W'(PlacementLastBeat + 1),
    DESC_BEAT_W'(LayerFirstBeat),
    DESC_BEAT_W'(0)
  };
  localparam logic [Streams-1:0][DESC_BEAT_W-1:0] StreamLast = {
    DESC_BEAT_W'(LastBeat),
    DESC_BEAT_W'(ProgramLastBeat),
    DESC_BEAT_W'(PlacementLastBeat),
    DESC_BEAT_W'(FrontLastBeat)
  };

  // The feeder and look-ahead checks read the layer and mapping sections; the route check reads
  // the placements, for its listeners, and the enable of every feeder program
  localparam logic [Streams-1:0][DESC_BEATS-1:0] StreamNeeds = {
    beat_span(LayerFirstBeat, ProgramLastBeat),
    beat_span(LayerFirstBeat, MappingLastBeat),
    {DESC_BEATS{1'b0}},
    {DESC_BEATS{1'b0}}
  };

  logic [Streams-1:0][DESC_BEAT_W-1:0] stream_beat_q;
  logic [Streams-1:0] stream_done_q;
  logic [DESC_BEATS-1:0] parsed_q;
  logic [RouteWait-1:0] route_wait_q;
  logic [Streams-1:0] stream_open;
  logic [Streams-1:0] stream_ready;
  logic [Streams-1:0] stream_last;
  logic [StreamW-1:0] pick;
  logic [DESC_BEAT_W-1:0] request_beat;

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      stream_open[stream] = ((parsed_q & StreamNeeds[stream]) == StreamNeeds[stream]);
    end
    stream_open[StreamRoutes] = stream_open[StreamRoutes] && route_wait_q[RouteWait-1];
  end

  // Take the layer sections first, which the late checks wait for, then the programs
  localparam int PickOrder[Streams] = '{StreamRoutes, StreamFront, StreamPrograms, StreamLayer};

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      stream_ready[stream] = stream_open[stream] && !stream_done_q[stream] &&
          beat_arrived[slot_q][stream_beat_q[stream]];
    end
    pick = StreamW'(StreamLayer);
    for (int rank = 0; rank < Streams; rank++) begin
      if (stream_ready[PickOrder[rank]]) begin
        pick = StreamW'(PickOrder[rank]);
      end
    end
  end

  assign request_beat = stream_beat_q[pick];
  assign read_valid = (state_q == DECODE_READ) && (stream_ready != '0) && !clear;
  assign read_addr = {slot_q, request_beat};
  assign read_fire = read_valid && read_grant;

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      stream_last[stream] = read_fire && (pick == StreamW'(stream)) &&
          (stream_beat_q[stream] == StreamLast[stream]);
    end
  end

  assign all_read = ((stream_done_q | stream_last) == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_beat_q <= StreamFirst;
      stream_done_q <= '0;
      parsed_q <= '0;
      route_wait_q <= '0;
    end else if (clear || start_decode) begin
      stream_beat_q <= StreamFirst;
      stream_done_q <= '0;
      parsed_q <= '0;
      route_wait_q <= '0;
    end else begin
      route_wait_q <= {route_wait_q[RouteWait-2:0], route_wait_q[0] || stream_last[StreamLayer]};
      if (read_fire) begin
        stream_beat_q[pick] <= stream_beat_q[pick] + 1'b1;
        stream_done_q[pick] <= stream_last[pick];
        parsed_q[request_beat] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else if (clear) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], read_fire};
    end
  end

  always_ff @(posedge clk) begin
    pipe_beat_q <= {pipe_beat_q[1:0], request_beat};
  end

  // Register the store's read data before any rule looks at it
  always_ff @(posedge clk) begin
    if (pipe_valid_q[1]) begin
      beat_data_q <= ram_data;
    end
  end

  assign data_valid = pipe_valid_q[2];
  assign data_beat  = pipe_beat_q[2];

  // Sequence one descriptor at a time, in slot order
  logic verdict_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DECODE_IDLE;
      slot_q <= '0;
      capture_enable_q <= 1'b0;
    end else if (clear) begin
      state_q <= DECODE_IDLE;
      slot_q <= restart_slot;
      capture_enable_q <= 1'b0;
    end else begin
      case (state_q)
        DECODE_IDLE: begin
          if (start_decode) begin
            state_q <= DECODE_READ;
            capture_enable_q <= head_flags[slot_q].compute;
          end
        end
        DECODE_READ: begin
          if (all_read) begin
            state_q <= DECODE_WAIT;
          end
        end
        DECODE_WAIT: begin
          if (checks_done) begin
            state_q <= DECODE_VERDICT;
          end
        end
        DECODE_VERDICT: begin
          state_q <= DECODE_IDLE;
          slot_q  <= slot_q + 1'b1;
        end
      endcase
    end
  end

  assign verdict_fire = (state_q == DECODE_VERDICT);
  assign busy = (state_q != DECODE_IDLE);

  // Forward configuration beats
  assign capture_valid = data_valid && capture_enable_q && (data_beat >= DESC_BEAT_W'(LayerFirstBeat));
  assign capture_beat = data_beat;
  assign capture_data = beat_data_q;

  // Head fields
  hn_desc_flags_t flags_q;
  logic [AXI_ADDR_W-1:0] sem_wait_address_q;
  logic [31:0] sem_wait_value_q;
  logic [AXI_ADDR_W-1:0] sem_signal_address_q;
  logic [31:0] sem_signal_value_q;
  logic [Fields-1:0] fail_q;

  hn_desc_flags_t data_flags;
  logic [63:0] data_weight_address;
  logic [31:0] data_weight_bytes;
  // Only the alignment and the bits past the address space are checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] data_sem_address;
  /* verilator lint_on UNUSEDSIGNAL */

  assign data_flags = beat_data_q[DESC_OFF_FLAGS*8+:32];
  assign data_weight_address = beat_data_q[DESC_OFF_WEIGHT_ADDR*8+:64];
  assign data_weight_bytes = beat_data_q[DESC_OFF_WEIGHT_BYTES*8+:32];
  assign data_sem_address = beat_data_q[63:0];

  always_ff @(posedge clk) begin
    if (data_valid && (data_beat == DESC_BEAT_W'(0))) begin
      flags_q <= data_flags;
    end
    if (data_valid && (data_beat == DESC_BEAT_W'(DESC_OFF_SEM_WAIT_ADDR / AXI_BEAT_BYTES))) begin
      sem_wait_address_q <= beat_data_q[(DESC_OFF_SEM_WAIT_ADDR%AXI_BEAT_BYTES)*8+:AXI_ADDR_W];
      sem_wait_value_q   <= beat_data_q[(DESC_OFF_SEM_WAIT_VALUE%AXI_BEAT_BYTES)*8+:32];
      sem_signal_value_q <= beat_data_q[(DESC_OFF_SEM_SIGNAL_VALUE%AXI_BEAT_BYTES)*8+:32];
    end
    if (data_valid && (data_beat == DESC_BEAT_W'(DESC_OFF_SEM_SIGNAL_ADDR / AXI_BEAT_BYTES))) begin
      sem_signal_address_q <= beat_data_q[(DESC_OFF_SEM_SIGNAL_ADDR%AXI_BEAT_BYTES)*8+:AXI_ADDR_W];
    end
  end

  // Assemble tile transfers and check them in the transfer pipeline
  logic [1:0] xfer_part_q;
  logic [XferIndexW-1:0] xfer_index_q;
  logic [XFER_BEATS-2:0][AXI_DATA_W-1:0] xfer_beats_q;
  hn_region_t [XFERS-1:0] xfer_region_q;
  logic xfer_push;
  hn_xfer_t xfer_assembled;
  logic in_xfer_beats;

  assign in_xfer_beats = data_valid && (data_beat >= DESC_BEAT_W'(XFER_FIRST_BEAT)) &&
      (data_beat <= DESC_BEAT_W'(XferLastBeat));
  assign xfer_push = in_xfer_beats && (xfer_part_q == 2'(XFER_BEATS - 1));

  always_comb begin
    xfer_assembled = {beat_data_q, xfer_beats_q[1], xfer_beats_q[0]};

    // Stores have no padding
    if (xfer_index_q == XferIndexW'(XFER_STORE)) begin
      xfer_assembled.pad_before1 = '0;
      xfer_assembled.pad_after1  = '0;
      xfer_assembled.pad_before2 = '0;
      xfer_assembled.pad_after2  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_part_q  <= '0;
      xfer_index_q <= '0;
    end else if (clear || start_decode) begin
      xfer_part_q  <= '0;
      xfer_index_q <= '0;
    end else if (in_xfer_beats) begin
      xfer_part_q <= xfer_push ? 2'd0 : xfer_part_q + 1'b1;
      if (xfer_push) begin
        xfer_index_q <= xfer_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_xfer_beats && !xfer_push) begin
      xfer_beats_q[xfer_part_q[0]] <= beat_data_q;
    end
    if (xfer_push) begin
      xfer_region_q[xfer_index_q] <= xfer_assembled.region;
    end
  end

  logic xfer_result_valid;
  logic [XferIndexW-1:0] xfer_result_index;
  logic xfer_result_legal;
  hn_cmd_mem_range_t xfer_result_range;
  hn_cmd_mem_range_t [XFERS-1:0] xfer_range_q;
  logic [XFERS-1:0] xfer_legal_q;
  logic [XFERS-1:0] xfer_done_q;

  hn_cmd_xfer_check u_xfer_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (xfer_push),
      .in_index (xfer_index_q),
      .in_xfer  (xfer_assembled),
      .out_valid(xfer_result_valid),
      .out_index(xfer_result_index),
      .out_legal(xfer_result_legal),
      .out_range(xfer_result_range)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_done_q <= '0;
    end else if (clear || start_decode) begin
      xfer_done_q <= '0;
    end else if (xfer_result_valid) begin
      xfer_done_q[xfer_result_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (xfer_result_valid) begin
      xfer_legal_q[xfer_result_index] <= xfer_result_legal;
      xfer_range_q[xfer_result_index] <= xfer_result_range;
    end
  end

  // Layer and mapping rules run once the placements are captured
  logic late_start_q;
  logic layer_done;
  logic layer_done_q;
  logic map_done;
  logic map_done_q;
  logic fail_shape;
  logic fail_region;
  logic fail_scratchpad;
  logic fail_unsupported;
  logic fail_channel_block;
  logic fail_output_group;
  logic fold_done;
  logic fold_done_q;
  logic fail_psum_route;
  logic fail_spill_region;
  logic pool_done;
  logic pool_done_q;
  logic chain_done;
  logic chain_done_q;
  logic fail_chain;
  logic fail_pool_window;
  logic fail_gather;
  logic fail_shared_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_start_q <= 1'b0;
    end else begin
      late_start_q <= data_valid && (data_beat == DESC_BEAT_W'(PlacementLastBeat)) && !clear;
    end
  end

  hn_cmd_layer_check #(
      .MESH_DIM(MESH_DIM)
  ) u_layer_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .start           (late_start_q),
      .layer           (layer),
      .mapping         (mapping),
      .placements      (placements),
      .done            (layer_done),
      .fail_shape      (fail_shape),
      .fail_region     (fail_region),
      .fail_scratchpad (fail_scratchpad),
      .fail_unsupported(fail_unsupported)
  );

  hn_cmd_map_check #(
      .MESH_DIM(MESH_DIM)
  ) u_map_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .start             (late_start_q),
      .layer             (layer),
      .mapping           (mapping),
      .placements        (placements),
      .done              (map_done),
      .fail_channel_block(fail_channel_block),
      .fail_output_group (fail_output_group)
  );

  hn_cmd_fold_check #(
      .MESH_DIM(MESH_DIM)
  ) u_fold_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .start            (late_start_q),
      .layer            (layer),
      .mapping          (mapping),
      .placements       (placements),
      .done             (fold_done),
      .fail_psum_route  (fail_psum_route),
      .fail_spill_region(fail_spill_region)
  );

  hn_cmd_pool_check #(
      .MESH_DIM(MESH_DIM)
  ) u_pool_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .start            (late_start_q),
      .layer            (layer),
      .mapping          (mapping),
      .placements       (placements),
      .done             (pool_done),
      .fail_pool_window (fail_pool_window),
      .fail_gather      (fail_gather),
      .fail_shared_words(fail_shared_words)
  );

  hn_cmd_chain_check #(
      .MESH_DIM(MESH_DIM)
  ) u_chain_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (late_start_q),
      .mapping   (mapping),
      .placements(placements),
      .done      (chain_done),
      .fail_chain(fail_chain)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_done_q <= 1'b0;
      map_done_q   <= 1'b0;
      fold_done_q  <= 1'b0;
      pool_done_q  <= 1'b0;
      chain_done_q <= 1'b0;
    end else if (clear || start_decode) begin
      layer_done_q <= 1'b0;
      map_done_q   <= 1'b0;
      fold_done_q  <= 1'b0;
      pool_done_q  <= 1'b0;
      chain_done_q <= 1'b0;
    end else begin
      if (chain_done) begin
        chain_done_q <= 1'b1;
      end
      if (pool_done) begin
        pool_done_q <= 1'b1;
      end
      if (layer_done) begin
        layer_done_q <= 1'b1;
      end
      if (map_done) begin
        map_done_q <= 1'b1;
      end
      if (fold_done) begin
        fold_done_q <= 1'b1;
      end
    end
  end

  // Take the weight stream end one cycle after beat 0, out of the wide add: the low half and its
  // carry are registered with beat 0, and the high half is added in the cycle of the check
  localparam int WeightLowW = AXI_ADDR_W / 2;
  localparam int WeightHighW = AXI_ADDR_W - WeightLowW;

  logic [WeightLowW:0] weight_end_low_q;
  logic [WeightHighW-1:0] weight_address_high_q;
  logic [WeightHighW-1:0] weight_bytes_high_q;
  logic [WeightHighW:0] weight_end_high;
  logic weight_end_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_end_check_q <= 1'b0;
    end else if (clear || start_decode) begin
      weight_end_check_q <= 1'b0;
    end else begin
      weight_end_check_q <= data_valid && (data_beat == DESC_BEAT_W'(0));
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid && (data_beat == DESC_BEAT_W'(0))) begin
      weight_end_low_q <= (WeightLowW + 1)'(data_weight_address[WeightLowW-1:0]) +
          (WeightLowW + 1)'(data_weight_bytes[WeightLowW-1:0]);
      weight_address_high_q <= data_weight_address[AXI_ADDR_W-1:WeightLowW];
      weight_bytes_high_q <= WeightHighW'(data_weight_bytes[31:WeightLowW]);
    end
  end

  assign weight_end_high = (WeightHighW + 1)'(weight_address_high_q) +
      (WeightHighW + 1)'(weight_bytes_high_q) + (WeightHighW + 1)'(weight_end_low_q[WeightLowW]);

  // Route tables against the tree and listener rules
  logic route_beat_fail;

  hn_cmd_route_check #(
      .MESH_DIM(MESH_DIM)
  ) u_route_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (late_start_q),
      .mapping   (mapping),
      .placements(placements),
      .beat_valid(data_valid),
      .beat_index(data_beat),
      .beat_data (beat_data_q),
      .beat_fail (route_beat_fail)
  );

  // Feeder programs against the build and the input region
  logic feeder_fail;
  logic feeder_busy;

  hn_cmd_feeder_check #(
      .MESH_DIM(MESH_DIM)
  ) u_feeder_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .layer     (layer),
      .beat_valid(data_valid),
      .beat_index(data_beat),
      .beat_data (beat_data_q),
      .beat_fail (feeder_fail),
      .busy      (feeder_busy)
  );

  // Feeder program order against the PE look-ahead
  logic lookahead_fail;
  logic lookahead_busy;

  hn_cmd_lookahead_check u_lookahead_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .layer     (layer),
      .mapping   (mapping),
      .beat_valid(data_valid),
      .beat_index(data_beat),
      .beat_data (beat_data_q),
      .beat_fail (lookahead_fail),
      .busy      (lookahead_busy)
  );

  // Rules checked on the beats as they pass
  logic [Fields-1:0] beat_fail;

  always_comb begin
    beat_fail = '0;
    if (data_valid) begin
      if (data_beat == DESC_BEAT_W'(0)) begin
        beat_fail[FailMagic] = (data_flags.magic != DESC_MAGIC);
        if (data_flags.weights) begin
          beat_fail[FailWeightStream] = !data_flags.compute ||
              (data_weight_address[3:0] != '0) || (data_weight_bytes[3:0] != '0) ||
              (data_weight_bytes == '0) || (data_weight_address[63:AXI_ADDR_W] != '0);
        end else begin
          beat_fail[FailWeightStream] = data_flags.compute;
        end
      end
      if ((data_beat == DESC_BEAT_W'(DESC_OFF_SEM_WAIT_ADDR / AXI_BEAT_BYTES)) && flags_q.sem_wait) begin
        beat_fail[FailSemaphore] = (data_sem_address[1:0] != '0) ||
            (data_sem_address[63:AXI_ADDR_W] != '0);
      end
      if ((data_beat == DESC_BEAT_W'(DESC_OFF_SEM_SIGNAL_ADDR / AXI_BEAT_BYTES)) &&
          flags_q.sem_signal) begin
        beat_fail[FailSemaphore] = (data_sem_address[1:0] != '0) ||
            (data_sem_address[63:AXI_ADDR_W] != '0);
      end
      beat_fail[FailRoute] = route_beat_fail;
    end
    beat_fail[FailFeeder] = feeder_fail;
    beat_fail[FailLookAhead] = lookahead_fail;
    if (weight_end_check_q && flags_q.weights) begin
      beat_fail[FailWeightStream] = beat_fail[FailWeightStream] ||
          (weight_end_high[WeightHighW] &&
           ((weight_end_high[WeightHighW-1:0] != '0) || (weight_end_low_q[WeightLowW-1:0] != '0)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= '0;
    end else if (clear || start_decode) begin
      fail_q <= '0;
    end else begin
      fail_q <= fail_q | beat_fail;
    end
  end

  // Gather every rule and pick the lowest failing field
  logic [Fields-1:0] fail_all;
  logic compute;
  logic [XFERS-1:0] xfer_used;

  assign compute = flags_q.compute;
  assign xfer_used = {flags_q.store, flags_q.load_param, flags_q.load_residual, flags_q.load_input};
  assign checks_done = (pipe_valid_q == '0) && !weight_end_check_q && !feeder_busy && !lookahead_busy && (xfer_done_q == '1) && layer_done_q && map_done_q && fold_done_q &&
      pool_done_q && chain_done_q;

  always_comb begin
    fail_all = fail_q;
    if (!compute) begin
      fail_all[FailRoute] = 1'b0;
      fail_all[FailFeeder] = 1'b0;
      fail_all[FailLookAhead] = 1'b0;
    end
    fail_all[FailXferInput] = xfer_used[XFER_INPUT] && !xfer_legal_q[XFER_INPUT];
    fail_all[FailXferResidual] = xfer_used[XFER_RESIDUAL] && !xfer_legal_q[XFER_RESIDUAL];
    fail_all[FailXferParam] = xfer_used[XFER_PARAM] && !xfer_legal_q[XFER_PARAM];
    fail_all[FailXferStore] = xfer_used[XFER_STORE] && !xfer_legal_q[XFER_STORE];
    fail_all[FailLayerShape] = compute && fail_shape;
    fail_all[FailRoute] = compute && (fail_q[FailRoute] || fail_psum_route || fail_chain);
    fail_all[FailRegion] = compute && (fail_region || fail_spill_region);
    fail_all[FailScratchpad] = compute && fail_scratchpad;
    fail_all[FailChannelBlock] = compute && fail_channel_block;
    fail_all[FailOutputGroup] = compute && (fail_output_group || fail_shared_words);
    fail_all[FailPoolWindow] = compute && fail_pool_window;
    fail_all[FailGather] = compute && fail_gather;
    fail_all[FailUnsupported] = compute && fail_unsupported;
    fail_all[0] = 1'b0;
  end

  logic legal_q;
  hn_fault_field_e field_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      legal_q <= 1'b0;
      field_q <= FIELD_MAGIC;
    end else if ((state_q == DECODE_WAIT) && checks_done) begin
      legal_q <= (fail_all == '0);
      field_q <= FIELD_MAGIC;
      for (int field = Fields - 1; field >= 1; field--) begin
        if (fail_all[field]) begin
          field_q <= hn_fault_field_e'(field);
        end
      end
    end
  end

  // Clusters that spill or reload use the spill region
  logic spill_used;

  always_comb begin
    spill_used = 1'b0;
    for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      if (mapping.cluster_enable[cluster] && BuildClusters[cluster] &&
          ((placements[cluster].dest == PSUM_DEST_SPILL) || placements[cluster].reload_in)) begin
        spill_used = 1'b1;
      end
    end
  end

  // Summary of a validated descriptor
  always_comb begin
    verdict_summary = '0;
    verdict_summary.flags = flags_q;
    verdict_summary.residual_enable = compute && layer.residual_enable[0];
    verdict_summary.cluster_enable = compute ? (mapping.cluster_enable & BuildClusters) : '0;
    verdict_summary.regions[SB_LOAD_INPUT] = xfer_region_q[XFER_INPUT];
    verdict_summary.regions[SB_LOAD_RESIDUAL] = xfer_region_q[XFER_RESIDUAL];
    verdict_summary.regions[SB_LOAD_PARAM] = xfer_region_q[XFER_PARAM];
    verdict_summary.regions[SB_COMPUTE_INPUT] = layer.input_region;
    verdict_summary.regions[SB_COMPUTE_RESIDUAL] = layer.residual_region;
    verdict_summary.regions[SB_COMPUTE_PARAM] = layer.param_region;
    verdict_summary.regions[SB_COMPUTE_OUTPUT] = layer.output_region;
    verdict_summary.regions[SB_COMPUTE_SPILL] = layer.spill_region;
    verdict_summary.regions[SB_STORE] = xfer_region_q[XFER_STORE];
    verdict_summary.ranges = xfer_range_q;
    verdict_summary.sem_wait_address = sem_wait_address_q;
    verdict_summary.sem_wait_value = sem_wait_value_q;
    verdict_summary.sem_signal_address = sem_signal_address_q;
    verdict_summary.sem_signal_value = sem_signal_value_q;
    verdict_used = '0;
    verdict_used[SB_LOAD_INPUT] = flags_q.load_input;
    verdict_used[SB_LOAD_RESIDUAL] = flags_q.load_residual;
    verdict_used[SB_LOAD_PARAM] = flags_q.load_param;
    verdict_used[SB_COMPUTE_INPUT] = compute;
    verdict_used[SB_COMPUTE_RESIDUAL] = compute && layer.residual_enable[0];
    verdict_used[SB_COMPUTE_PARAM] = compute;
    verdict_used[SB_COMPUTE_OUTPUT] = compute;
    verdict_used[SB_COMPUTE_SPILL] = compute && spill_used;
    verdict_used[SB_STORE] = flags_q.store;
  end

  // Sections parsed for the early wake: the flags, the transfers and the layer sections
  logic head_seen_q;
  logic front_seen_q;
  logic layer_seen_q;
  logic early_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen_q  <= 1'b0;
      front_seen_q <= 1'b0;
      layer_seen_q <= 1'b0;
    end else if (clear || start_decode) begin
      head_seen_q  <= 1'b0;
      front_seen_q <= 1'b0;
      layer_seen_q <= 1'b0;
    end else begin
      if (data_valid && (data_beat == DESC_BEAT_W'(0))) begin
        head_seen_q <= 1'b1;
      end
      if (data_valid && (data_beat == DESC_BEAT_W'(FrontLastBeat))) begin
        front_seen_q <= 1'b1;
      end
      if (late_start_q) begin
        layer_seen_q <= 1'b1;
      end
    end
  end

  assign early_active   = (state_q != DECODE_IDLE) && !slot_blocked[slot_q] && head_seen_q;
  assign early_clusters = early_active && layer_seen_q && compute;

  always_comb begin
    early_regions = '0;
    if (early_active) begin
      for (int region = 0; region < SB_REGIONS; region++) begin
        if (sb_region_phase(region) == PHASE_COMPUTE) begin
          early_regions[region] = verdict_used[region] && layer_seen_q;
        end else begin
          early_regions[region] = verdict_used[region] && front_seen_q;
        end
      end
    end
  end

  assign verdict_valid = verdict_fire;
  assign verdict_slot  = slot_q;
  assign verdict_legal = legal_q;
  assign verdict_field = field_q;

  logic unused_signals;
  assign unused_signals = ^{ram_data_valid, ram_data_for_issue};

endmodule
