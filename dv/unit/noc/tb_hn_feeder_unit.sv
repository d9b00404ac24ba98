// Feeder unit test

module tb_hn_feeder_unit
  import hn_pkg::*;
#(
    parameter string NAME = "feeders4",
    parameter int MESH_DIM = 4,
    parameter int LAYERS = 12
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int Feeders = 2 * MESH_DIM;
  localparam int Latency = GB_READ_LATENCY;
  localparam int StallLimit = 3000;
  localparam int RowWords = 128;

  typedef struct {
    int layer;
    logic parity;
    logic [GB_INDEX_W-1:0] index;
    hn_region_t region;
  } read_t;

  // Start the reset high, so that asserting it at time zero is a falling edge that clears

  // every flop at once

  logic rst_n = 1'b1;
  logic cfg_valid;
  logic cfg_ready;
  hn_feeder_cfg_t cfg;
  logic feeder_done;
  logic [Feeders-1:0] gbuf_valid;
  logic [Feeders-1:0] gbuf_ready;
  hn_gb_req_t [Feeders-1:0] gbuf_req;
  logic [Feeders-1:0] rsp_valid;
  logic [Feeders-1:0][WORD_W-1:0] rsp_data;
  logic [Feeders-1:0] rsp_error;
  hn_gb_location_t [Feeders-1:0] rsp_location;
  logic ecc_valid;
  hn_gb_ecc_fault_t ecc;
  logic [Feeders-1:0] mesh_valid;
  logic [Feeders-1:0] mesh_ready;
  hn_flit_t [Feeders-1:0] mesh_flit;
  logic sources_stop;
  logic flush;
  logic flush_next;

  hn_feeders #(
      .MESH_DIM(MESH_DIM)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cmd_feeder_cfg_valid    (cfg_valid),
      .feeder_cmd_cfg_ready    (cfg_ready),
      .cmd_feeder_cfg          (cfg),
      .feeder_cmd_done         (feeder_done),
      .feeder_gbuf_valid       (gbuf_valid),
      .gbuf_feeder_ready       (gbuf_ready),
      .feeder_gbuf_req         (gbuf_req),
      .gbuf_feeder_rsp_valid   (rsp_valid),
      .gbuf_feeder_rsp_data    (rsp_data),
      .gbuf_feeder_rsp_error   (rsp_error),
      .gbuf_feeder_rsp_location(rsp_location),
      .feeder_mesh_valid       (mesh_valid),
      .mesh_feeder_ready       (mesh_ready),
      .feeder_mesh_flit        (mesh_flit),
      .cmd_sources_stop        (sources_stop),
      .cmd_flush               (flush),
      .cmd_flush_next          (flush_next),
      .feeder_cmd_ecc_valid    (ecc_valid),
      .feeder_cmd_ecc          (ecc)
  );

  hn_feeder_cfg_t cfg_queue[$];
  hn_flit_t expect_flit[Feeders][$];
  read_t expect_read[Feeders][$];
  int reads_left[int];
  longint layer_last_accept[int];
  int layer_count;
  int done_count;
  int layers_built;
  int errors;
  int flits_checked;
  int pad_flits;
  int reused_flits;
  int reuse_programs;
  longint cycle;
  longint last_progress;
  int ready_percent;
  int mesh_percent;
  int epoch;
  logic [Latency-1:0] pipe_valid[Feeders];
  logic [WORD_W-1:0] pipe_data[Feeders][Latency];

  // Buffer errors: each read is flagged at random, with its own percentage for reads that a flush
  // catches in flight. A read is live from its accept until a flush.
  int error_percent;
  int flush_error_percent;
  logic [Latency-1:0] pipe_error[Feeders];
  logic [Latency-1:0] pipe_live[Feeders];
  logic [Latency-1:0] pipe_parity[Feeders];
  hn_gb_location_t pipe_location[Feeders][Latency];
  bit flagged_before;
  bit flagged_parity_before;
  hn_gb_location_t flagged_locations_before[$];
  int ecc_reports;
  int ecc_discarded;

  // One read a cycle: accepts per feeder while the rate is watched
  bit rate_watch;
  longint rate_first[Feeders];
  longint rate_last[Feeders];
  int rate_reads[Feeders];

  // Buffer contents as a function of the location
  function automatic logic [WORD_W-1:0] memory_word(hn_region_t region,
                                                    logic [GB_INDEX_W-1:0] index);
    return {16'(region.base_row) ^ 16'h5A00, 8'(epoch), 8'(region.first_bank), 18'd0, index};
  endfunction

  // Bank and row of a region word, from the region rule
  function automatic hn_gb_location_t locate(hn_region_t region, logic [GB_INDEX_W-1:0] index);
    hn_gb_location_t location;
    int k;
    int low;
    int high;
    k = int'(region.bank_log2);
    low = int'(index) & ((1 << k) - 1);
    high = (int'(index) >> k) & ((1 << k) - 1);
    location.bank = GB_BANK_W'(int'(region.first_bank) + (low ^ high));
    location.row = GB_ROW_W'(int'(region.base_row) + (int'(index) >> k));
    return location;
  endfunction

  // Window rows that a program takes from its row buffer in every pass after the first
  function automatic int reuse_rows(hn_feeder_prog_t prog);
    for (int rows = 3; rows >= 1; rows--) begin
      if (prog.count3 >= 16'd2 && prog.x_pass_step == 16'd0 && prog.y_pass_step == 16'd0
          && rows <= int'(prog.count0) - 1
          && prog.stride3 == 16'((longint'(prog.count0) - longint'(rows)) * longint'(prog.stride0))
          && longint'(rows) * longint'(prog.count1) * longint'(prog.count2) <= longint'(RowWords))
        return rows;
    end
    return 0;
  endfunction

  // Reference loop nest of one prog
  task automatic model_program(int feeder, hn_feeder_prog_t prog, logic parity, logic [15:0] width,
                               logic [15:0] height, hn_region_t region, int layer);
    int total;
    int position;
    int reuse;
    if (!prog.enable) return;
    reuse = reuse_rows(prog);
    if (reuse != 0) reuse_programs++;
    total = int'(prog.count0) * int'(prog.count1) * int'(prog.count2) * int'(prog.count3);
    position = 0;
    for (int l3 = 0; l3 < int'(prog.count3); l3++) begin
      for (int l2 = 0; l2 < int'(prog.count2); l2++) begin
        for (int l1 = 0; l1 < int'(prog.count1); l1++) begin
          for (int l0 = 0; l0 < int'(prog.count0); l0++) begin
            int x;
            int y;
            int loops[4];
            int row_sum;
            int col_sum;
            logic [15:0] address;
            hn_flit_t flit;
            loops = '{l0, l1, l2, l3};
            x = int'($signed(
                     16'(int'($signed(prog.x_start)) + l1 + l3 * int'($signed(prog.x_pass_step)))));
            y = int'($signed(
                     16'(int'($signed(prog.y_start)) + l2 + l3 * int'($signed(prog.y_pass_step)))));
            address = 16'(int'(prog.base) + l0 * int'($signed(prog.stride0)) +
                          l1 * int'($signed(prog.stride1)) + l2 * int'($signed(prog.stride2)) +
                          l3 * int'($signed(prog.stride3)));
            row_sum = int'(prog.tag_row_base);
            col_sum = int'(prog.tag_col_base);
            for (int level = 0; level < 4; level++) begin
              if (prog.tag_row_select[level]) row_sum += loops[level];
              if (prog.tag_col_select[level]) col_sum += loops[level];
            end
            flit.tag.layer_parity = parity;
            flit.tag.pass_parity = l3[0];
            flit.tag.last = (position == total - 1);
            flit.tag.row_all = prog.row_all;
            flit.tag.col_all = prog.col_all;
            flit.tag.row = 8'(row_sum);
            flit.tag.col = 8'(col_sum);
            if (l3 != 0 && l0 < reuse) begin
              flit.data = (x >= 0 && x < int'(width) && y >= 0 && y < int'(height)) ?
                  memory_word(region, address[GB_INDEX_W-1:0]) : '0;
              reused_flits++;
            end else if (x >= 0 && x < int'(width) && y >= 0 && y < int'(height)) begin
              read_t read;
              read.layer  = layer;
              read.parity = parity;
              read.index  = address[GB_INDEX_W-1:0];
              read.region = region;
              expect_read[feeder].push_back(read);
              reads_left[layer]++;
              flit.data = memory_word(region, address[GB_INDEX_W-1:0]);
            end else begin
              flit.data = '0;
              pad_flits++;
            end
            expect_flit[feeder].push_back(flit);
            position++;
          end
        end
      end
    end
  endtask

  function automatic logic [15:0] signed_range(int low, int high);
    return 16'(low + int'($urandom_range(high - low)));
  endfunction

  // Random legal layer with padding at the tile edges
  task automatic build_layer();
    hn_feeder_cfg_t layer_cfg;
    layer_cfg = '0;
    layer_cfg.layer_parity = layer_count[0];
    layer_cfg.in_width = 16'($urandom_range(8, 2));
    layer_cfg.in_height = 16'($urandom_range(8, 2));
    layer_cfg.input_region.first_bank = 3'($urandom);
    layer_cfg.input_region.bank_log2 = 2'($urandom);
    layer_cfg.input_region.base_row = 11'($urandom);
    layer_cfg.input_region.row_count = 12'($urandom);
    reads_left[layer_count] = 0;
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      hn_feeder_prog_t prog;
      int slot;
      slot = (feeder < MESH_DIM) ? feeder : MAX_MESH_DIM + feeder - MESH_DIM;
      prog = '0;
      prog.enable = ($urandom_range(99) < 85);
      prog.base = 16'($urandom_range(16383));
      prog.count0 = 16'($urandom_range(3, 1));
      prog.count1 = 16'($urandom_range(5, 1));
      prog.count2 = 16'($urandom_range(4, 1));
      prog.count3 = 16'($urandom_range(2, 1));
      prog.stride0 = signed_range(-40, 40);
      prog.stride1 = signed_range(-300, 300);
      prog.stride2 = signed_range(-3000, 3000);
      prog.stride3 = signed_range(-9000, 9000);
      prog.x_start = signed_range(-1, 2);
      prog.y_start = signed_range(-1, 2);
      prog.x_pass_step = signed_range(-1, 3);
      prog.y_pass_step = signed_range(-1, 2);
      prog.tag_row_base = 8'($urandom);
      prog.tag_col_base = 8'($urandom);
      prog.tag_row_select = {4'd0, 4'($urandom)};
      prog.tag_col_select = {4'd0, 4'($urandom)};
      prog.row_all = 1'($urandom_range(1));
      prog.col_all = 1'($urandom_range(1));
      layer_cfg.programs[slot] = prog;
      model_program(feeder, prog, layer_cfg.layer_parity, layer_cfg.in_width, layer_cfg.in_height,
                    layer_cfg.input_region, layer_count);
    end
    cfg_queue.push_back(layer_cfg);
    layer_count++;
  endtask

  // Random layer whose passes share window rows, so that the row buffer carries them
  task automatic build_reuse_layer();
    hn_feeder_cfg_t layer_cfg;
    layer_cfg = '0;
    layer_cfg.layer_parity = layer_count[0];
    layer_cfg.in_width = 16'($urandom_range(9, 2));
    layer_cfg.in_height = 16'($urandom_range(6, 2));
    layer_cfg.input_region.first_bank = 3'($urandom);
    layer_cfg.input_region.bank_log2 = 2'($urandom);
    layer_cfg.input_region.base_row = 11'($urandom);
    layer_cfg.input_region.row_count = 12'($urandom);
    reads_left[layer_count] = 0;
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      hn_feeder_prog_t prog;
      int slot;
      int rows;
      int plane;
      slot = (feeder < MESH_DIM) ? feeder : MAX_MESH_DIM + feeder - MESH_DIM;
      prog = '0;
      prog.enable = ($urandom_range(99) < 90);
      prog.base = 16'($urandom_range(16383));
      prog.count0 = 16'($urandom_range(5, 2));
      rows = $urandom_range(3, 1);
      if (rows > int'(prog.count0) - 1) rows = int'(prog.count0) - 1;
      prog.count3 = 16'($urandom_range(4, 2));
      prog.count2 = 16'($urandom_range(3, 1));
      plane = RowWords / (rows * int'(prog.count2));

      // Fill the row buffer exactly, overfill it by one row of words, or leave it part empty
      case ($urandom_range(
          5
      ))
        0: prog.count1 = 16'(plane);
        1: prog.count1 = 16'(plane + 1);
        default: prog.count1 = 16'($urandom_range(12, 1));
      endcase
      prog.stride0 = ($urandom_range(9) == 0) ? 16'd0 : signed_range(-40, 40);
      prog.stride1 = signed_range(-300, 300);
      prog.stride2 = signed_range(-3000, 3000);
      prog.stride3 = 16'((int'(prog.count0) - rows) * int'($signed(prog.stride0)));
      prog.x_start = signed_range(-1, 2);
      prog.y_start = signed_range(-1, 1);
      prog.tag_row_base = 8'($urandom);
      prog.tag_col_base = 8'($urandom);
      prog.tag_row_select = {4'd0, 4'($urandom)};
      prog.tag_col_select = {4'd0, 4'($urandom)};
      prog.row_all = 1'($urandom_range(1));
      prog.col_all = 1'($urandom_range(1));
      layer_cfg.programs[slot] = prog;
      model_program(feeder, prog, layer_cfg.layer_parity, layer_cfg.in_width, layer_cfg.in_height,
                    layer_cfg.input_region, layer_count);
    end
    cfg_queue.push_back(layer_cfg);
    layer_count++;
  endtask

  // Two shaped layers: a stride-2 window over an odd width padded at both edges, which reuses one
  // row, and a plane of 256 columns, whose low-byte product would wrap to 0 and must reuse nothing
  task automatic build_shaped_layers();
    for (int shape = 0; shape < 2; shape++) begin
      hn_feeder_cfg_t layer_cfg;
      layer_cfg = '0;
      layer_cfg.layer_parity = layer_count[0];
      layer_cfg.in_width = 16'd15;
      layer_cfg.in_height = 16'd1;
      layer_cfg.input_region.bank_log2 = 2'd3;
      layer_cfg.input_region.row_count = 12'd2047;
      reads_left[layer_count] = 0;
      for (int feeder = 0; feeder < Feeders; feeder++) begin
        hn_feeder_prog_t prog;
        int slot;
        slot = (feeder < MESH_DIM) ? feeder : MAX_MESH_DIM + feeder - MESH_DIM;
        prog = '0;
        prog.enable = 1'b1;
        prog.count2 = 16'd1;
        prog.count3 = 16'd2;
        prog.tag_row_select = 8'b0001;
        prog.col_all = 1'b1;
        if (shape == 0) begin
          prog.base = 16'(feeder % 2);
          prog.count0 = 16'd9;
          prog.stride0 = 16'd30;
          prog.count1 = 16'd17;
          prog.stride1 = 16'd2;
          prog.stride3 = 16'd240;
          prog.x_start = 16'hFFFF;
        end else begin
          prog.base = 16'(feeder);
          prog.count0 = 16'd2;
          prog.stride0 = 16'd1;
          prog.count1 = 16'd256;
          prog.stride3 = 16'd1;
        end
        layer_cfg.programs[slot] = prog;
        model_program(feeder, prog, layer_cfg.layer_parity, layer_cfg.in_width, layer_cfg.in_height,
                      layer_cfg.input_region, layer_count);
      end
      cfg_queue.push_back(layer_cfg);
      layer_count++;
    end
  endtask

  // One layer in which every feeder reads 256 words inside the tile, with no padding or reuse
  task automatic build_rate_layer();
    hn_feeder_cfg_t layer_cfg;
    layer_cfg = '0;
    layer_cfg.layer_parity = layer_count[0];
    layer_cfg.in_width = 16'd8;
    layer_cfg.in_height = 16'd8;
    layer_cfg.input_region.bank_log2 = 2'd3;
    layer_cfg.input_region.base_row = 11'($urandom);
    layer_cfg.input_region.row_count = 12'd2047;
    reads_left[layer_count] = 0;
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      hn_feeder_prog_t prog;
      int slot;
      slot = (feeder < MESH_DIM) ? feeder : MAX_MESH_DIM + feeder - MESH_DIM;
      prog = '0;
      prog.enable = 1'b1;
      prog.base = 16'(feeder * 256);
      prog.count0 = 16'd4;
      prog.count1 = 16'd8;
      prog.count2 = 16'd8;
      prog.count3 = 16'd1;
      prog.stride0 = 16'd1;
      prog.stride1 = 16'd4;
      prog.stride2 = 16'd32;
      prog.tag_row_select = 8'b0010;
      prog.tag_col_select = 8'b0100;
      layer_cfg.programs[slot] = prog;
      model_program(feeder, prog, layer_cfg.layer_parity, layer_cfg.in_width, layer_cfg.in_height,
                    layer_cfg.input_region, layer_count);
    end
    cfg_queue.push_back(layer_cfg);
    layer_count++;
  endtask

  function automatic bit all_drained();
    foreach (expect_flit[feeder]) if (expect_flit[feeder].size() != 0) return 1'b0;
    return (cfg_queue.size() == 0) && !cfg_valid && (done_count == layers_built);
  endfunction

  // Configuration driver
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cfg_valid <= 1'b0;
    end else begin
      logic taken;
      taken = cfg_valid && cfg_ready;
      if (!cfg_valid || taken) begin
        if (cfg_queue.size() > 0) begin
          cfg <= cfg_queue.pop_front();
          cfg_valid <= 1'b1;
        end else begin
          cfg_valid <= 1'b0;
        end
      end
    end
  end

  // Buffer model: fixed read latency, random arbitration losses
  always_comb begin
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      rsp_valid[feeder] = pipe_valid[feeder][Latency-1];
      rsp_data[feeder] = pipe_data[feeder][Latency-1];
      rsp_error[feeder] = pipe_valid[feeder][Latency-1] & pipe_error[feeder][Latency-1];
      rsp_location[feeder] = pipe_location[feeder][Latency-1];
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      logic accept;
      logic parity;
      accept = rst_n && gbuf_valid[feeder] && gbuf_ready[feeder];
      parity = 1'b0;
      if (accept) begin
        last_progress = cycle;
        if (rate_watch) begin
          if (rate_reads[feeder] == 0) rate_first[feeder] = cycle;
          rate_last[feeder] = cycle;
          rate_reads[feeder]++;
        end
        if (expect_read[feeder].size() == 0) begin
          $display("%s: ERROR feeder %0d unexpected read of %0d", NAME, feeder,
                   gbuf_req[feeder].index);
          errors++;
        end else begin
          read_t read;
          read   = expect_read[feeder].pop_front();
          parity = read.parity;
          if (gbuf_req[feeder].index !== read.index || gbuf_req[feeder].region !== read.region
              || gbuf_req[feeder].write !== 1'b0) begin
            $display("%s: ERROR feeder %0d read %0d region %h, expected %0d region %h", NAME,
                     feeder, gbuf_req[feeder].index, gbuf_req[feeder].region, read.index,
                     read.region);
            errors++;
          end
          reads_left[read.layer]--;
          layer_last_accept[read.layer] = cycle;
        end
      end
      pipe_valid[feeder] <= rst_n ? {pipe_valid[feeder][Latency-2:0], accept} : '0;
      pipe_data[feeder][0] <= memory_word(gbuf_req[feeder].region, gbuf_req[feeder].index);
      pipe_error[feeder][0] <= ($urandom_range(99) < error_percent);
      pipe_live[feeder][0] <= accept && !flush;
      pipe_parity[feeder][0] <= parity;
      pipe_location[feeder][0] <= locate(gbuf_req[feeder].region, gbuf_req[feeder].index);
      for (int stage = 1; stage < Latency; stage++) begin
        pipe_data[feeder][stage] <= pipe_data[feeder][stage-1];
        pipe_error[feeder][stage] <= pipe_error[feeder][stage-1];
        pipe_live[feeder][stage] <= pipe_live[feeder][stage-1] && !flush;
        pipe_parity[feeder][stage] <= pipe_parity[feeder][stage-1];
        pipe_location[feeder][stage] <= pipe_location[feeder][stage-1];
        if (flush && pipe_valid[feeder][stage-1] && $urandom_range(99) < flush_error_percent) begin
          pipe_error[feeder][stage] <= 1'b1;
        end
      end
      gbuf_ready[feeder] <= ($urandom_range(99) < ready_percent);
      mesh_ready[feeder] <= ($urandom_range(99) < mesh_percent);
    end
  end

  // Error reports: the cycle after one or more live reads return flagged words, one report names
  // one of those words, and no report follows any other cycle
  always @(posedge clk) begin
    bit flagged;
    bit flagged_parity;
    hn_gb_location_t flagged_locations[$];
    flagged = 1'b0;
    flagged_parity = 1'b0;
    if (rst_n) begin
      for (int feeder = 0; feeder < Feeders; feeder++) begin
        if (rsp_valid[feeder] && rsp_error[feeder]) begin
          if (pipe_live[feeder][Latency-1] && !flush) begin
            if (flagged && flagged_parity != pipe_parity[feeder][Latency-1]) begin
              $display("%s: ERROR flagged reads of both layer parities in one cycle", NAME);
              errors++;
            end
            flagged = 1'b1;
            flagged_parity = pipe_parity[feeder][Latency-1];
            flagged_locations.push_back(pipe_location[feeder][Latency-1]);
          end else begin
            ecc_discarded++;
          end
        end
      end
      if (ecc_valid !== flagged_before) begin
        $display("%s: ERROR error report %0d, expected %0d", NAME, ecc_valid, flagged_before);
        errors++;
      end else if (ecc_valid) begin
        bit named;
        ecc_reports++;
        named = 1'b0;
        foreach (flagged_locations_before[item]) begin
          if (ecc.location === flagged_locations_before[item]) named = 1'b1;
        end
        if (ecc.layer_parity !== flagged_parity_before || !named) begin
          $display("%s: ERROR error report parity %0d bank %0d row %0d names no flagged read",
                   NAME, ecc.layer_parity, ecc.location.bank, ecc.location.row);
          errors++;
        end
      end
    end
    flagged_before = flagged;
    flagged_parity_before = flagged_parity;
    flagged_locations_before = flagged_locations;
  end

  // Flit scoreboard
  always @(posedge clk) begin
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      if (rst_n && !flush && mesh_valid[feeder] && mesh_ready[feeder]) begin
        last_progress = cycle;
        if (expect_flit[feeder].size() == 0) begin
          $display("%s: ERROR feeder %0d unexpected flit %h", NAME, feeder, mesh_flit[feeder]);
          errors++;
        end else begin
          if (mesh_flit[feeder] !== expect_flit[feeder][0]) begin
            $display("%s: ERROR feeder %0d flit %h expected %h", NAME, feeder, mesh_flit[feeder],
                     expect_flit[feeder][0]);
            errors++;
          end
          void'(expect_flit[feeder].pop_front());
          flits_checked++;
        end
      end
    end
  end

  // Layer end: every read of the layer accepted and its data returned
  always @(posedge clk) begin
    if (rst_n && !flush && feeder_done) begin
      if (done_count >= layers_built) begin
        $display("%s: ERROR done pulse without a layer", NAME);
        errors++;
      end else if (reads_left[done_count] != 0
                   || (reads_left[done_count] == 0 && layer_last_accept.exists(
              done_count
          ) && cycle < layer_last_accept[done_count] + longint'(Latency))) begin
        $display("%s: ERROR layer %0d done before its read data returned", NAME, done_count);
        errors++;
      end
      done_count++;
    end
  end

  task automatic run_to_drain(string phase);
    while (!all_drained() && (cycle - last_progress) < longint'(StallLimit)) @(negedge clk);
    repeat (20) @(negedge clk);
    if (!all_drained()) begin
      $display("%s: ERROR %s hung, %0d of %0d layers done", NAME, phase, done_count, layers_built);
      errors++;
    end
  endtask

  task automatic finish_phase(string phase, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display(
          "%s: %s passed (%0d flits checked, %0d padding, %0d from row buffers of %0d programs)",
          NAME, phase, flits_checked, pad_flits, reused_flits, reuse_programs);
    end else begin
      failed++;
      $display("%s: %s FAILED (%0d errors)", NAME, phase, errors - errors_before);
    end
  endtask

  task automatic start_epoch();
    foreach (expect_flit[feeder]) expect_flit[feeder].delete();
    foreach (expect_read[feeder]) expect_read[feeder].delete();
    cfg_queue.delete();
    reads_left.delete();
    layer_last_accept.delete();
    layer_count  = 0;
    layers_built = 0;
    done_count   = 0;
    epoch++;
  endtask

  initial begin
    int errors_before;
    done = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    flits_checked = 0;
    pad_flits = 0;
    reused_flits = 0;
    reuse_programs = 0;
    cycle = 0;
    last_progress = 0;
    epoch = 0;
    layer_count = 0;
    layers_built = 0;
    done_count = 0;
    ready_percent = 100;
    mesh_percent = 100;
    rst_n = 1'b0;
    flush = 1'b0;
    flush_next = 1'b0;
    sources_stop = 1'b0;
    cfg = '0;
    foreach (pipe_data[feeder, stage]) pipe_data[feeder][stage] = '0;
    foreach (pipe_error[feeder]) pipe_error[feeder] = '0;
    foreach (pipe_live[feeder]) pipe_live[feeder] = '0;
    error_percent = 0;
    flush_error_percent = 0;
    flagged_before = 1'b0;
    flagged_parity_before = 1'b0;
    ecc_reports = 0;
    ecc_discarded = 0;
    rate_watch = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Back-to-back layers at full rate
    errors_before = errors;
    $display("%s: back-to-back layers at full rate", NAME);
    for (int layer = 0; layer < LAYERS; layer++) build_layer();
    layers_built = layer_count;
    run_to_drain("full rate");
    finish_phase("full rate", errors_before);

    // Buffer and mesh backpressure with source stops
    errors_before = errors;
    $display("%s: backpressure and source stops", NAME);
    for (int batch = 0; batch < 3; batch++) begin
      ready_percent = $urandom_range(90, 30);
      mesh_percent  = $urandom_range(90, 20);
      for (int layer = 0; layer < LAYERS; layer++) build_layer();
      layers_built = layer_count;
      for (int burst = 0; burst < 10; burst++) begin
        repeat ($urandom_range(40, 5)) @(negedge clk);
        sources_stop = 1'b1;
        repeat ($urandom_range(20, 1)) @(negedge clk);
        sources_stop = 1'b0;
      end
      run_to_drain("backpressure");
    end
    finish_phase("backpressure", errors_before);

    // Flush mid-layer, then fresh layers
    errors_before = errors;
    $display("%s: flush under traffic", NAME);
    for (int round = 0; round < 3; round++) begin
      for (int layer = 0; layer < 4; layer++) build_layer();
      layers_built = layer_count;
      repeat ($urandom_range(40, 3) - 1) @(negedge clk);
      flush_next = 1'b1;
      @(negedge clk);
      flush = 1'b1;
      repeat ($urandom_range(3, 1) - 1) @(negedge clk);
      flush_next = 1'b0;
      @(negedge clk);
      start_epoch();
      flush = 1'b0;
      last_progress = cycle;
      for (int layer = 0; layer < 4; layer++) build_layer();
      layers_built = layer_count;
      run_to_drain("flush");
    end
    finish_phase("flush", errors_before);

    // Row reuse, back to back with plain layers, at full rate and under backpressure
    errors_before = errors;
    $display("%s: row buffer layers", NAME);
    ready_percent = 100;
    mesh_percent  = 100;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if ($urandom_range(3) == 0) build_layer();
      else build_reuse_layer();
    end
    layers_built = layer_count;
    run_to_drain("row buffer");
    for (int batch = 0; batch < 2; batch++) begin
      ready_percent = $urandom_range(90, 30);
      mesh_percent  = $urandom_range(90, 10);
      for (int layer = 0; layer < LAYERS; layer++) build_reuse_layer();
      layers_built = layer_count;
      for (int burst = 0; burst < 10; burst++) begin
        repeat ($urandom_range(40, 5)) @(negedge clk);
        sources_stop = 1'b1;
        repeat ($urandom_range(20, 1)) @(negedge clk);
        sources_stop = 1'b0;
      end
      run_to_drain("row buffer backpressure");
    end
    finish_phase("row buffer", errors_before);

    // Stride-2 odd width and a plane past the row buffer
    errors_before = errors;
    $display("%s: shaped row buffer layers", NAME);
    ready_percent = 70;
    mesh_percent  = 60;
    build_shaped_layers();
    layers_built = layer_count;
    run_to_drain("shaped");
    finish_phase("shaped", errors_before);

    // Flush with row buffers partly filled, then fresh layers that reuse rows
    errors_before = errors;
    $display("%s: flush with rows held", NAME);
    for (int round = 0; round < 4; round++) begin
      for (int layer = 0; layer < 3; layer++) build_reuse_layer();
      layers_built = layer_count;
      repeat ($urandom_range(60, 3) - 1) @(negedge clk);
      flush_next = 1'b1;
      @(negedge clk);
      flush = 1'b1;
      repeat ($urandom_range(3, 1) - 1) @(negedge clk);
      flush_next = 1'b0;
      @(negedge clk);
      start_epoch();
      flush = 1'b0;
      last_progress = cycle;
      for (int layer = 0; layer < 3; layer++) build_reuse_layer();
      layers_built = layer_count;
      run_to_drain("flush with rows held");
    end
    if (reused_flits == 0) begin
      $display("%s: ERROR no flit came from a row buffer", NAME);
      errors++;
    end
    finish_phase("flush with rows held", errors_before);

    // Reset under traffic, then fresh layers, with the configuration port closed in reset
    errors_before = errors;
    $display("%s: reset under traffic", NAME);
    for (int layer = 0; layer < 4; layer++) build_layer();
    layers_built = layer_count;
    repeat ($urandom_range(40, 3)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (cfg_ready) begin
        $display("%s: ERROR configuration ready in reset", NAME);
        errors++;
      end
    end
    start_epoch();
    rst_n = 1'b1;
    last_progress = cycle;
    for (int layer = 0; layer < 4; layer++) build_layer();
    layers_built = layer_count;
    run_to_drain("reset");
    finish_phase("reset", errors_before);

    // Every feeder reads one word a cycle when nothing pushes back
    errors_before = errors;
    $display("%s: one read a cycle", NAME);
    ready_percent = 100;
    mesh_percent  = 100;
    foreach (rate_reads[feeder]) rate_reads[feeder] = 0;
    rate_watch = 1'b1;
    build_rate_layer();
    layers_built = layer_count;
    run_to_drain("one read a cycle");
    rate_watch = 1'b0;
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      if (rate_reads[feeder] != 256 || rate_last[feeder] - rate_first[feeder] + 1 != 256) begin
        $display("%s: ERROR feeder %0d made %0d reads in %0d cycles, expected 256 in 256", NAME,
                 feeder, rate_reads[feeder], rate_last[feeder] - rate_first[feeder] + 1);
        errors++;
      end
    end
    finish_phase("one read a cycle", errors_before);

    // Flagged words on live reads, at full rate and under backpressure, then on reads in flight
    // when a flush comes, which must stay silent
    errors_before = errors;
    $display("%s: buffer errors", NAME);
    error_percent = 5;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if ($urandom_range(1) == 0) build_layer();
      else build_reuse_layer();
    end
    layers_built = layer_count;
    run_to_drain("buffer errors");
    ready_percent = $urandom_range(90, 30);
    mesh_percent  = $urandom_range(90, 20);
    for (int layer = 0; layer < LAYERS; layer++) build_layer();
    layers_built = layer_count;
    run_to_drain("buffer errors backpressure");
    error_percent = 30;
    flush_error_percent = 100;
    for (int round = 0; round < 4; round++) begin
      ready_percent = (round < 2) ? 100 : 70;
      mesh_percent  = (round < 2) ? 100 : 60;
      for (int layer = 0; layer < 3; layer++) build_layer();
      layers_built = layer_count;
      repeat ($urandom_range(40, 10) - 1) @(negedge clk);
      flush_next = 1'b1;
      @(negedge clk);
      flush = 1'b1;
      repeat ($urandom_range(3, 1) - 1) @(negedge clk);
      flush_next = 1'b0;
      @(negedge clk);
      start_epoch();
      flush = 1'b0;
      last_progress = cycle;
      for (int layer = 0; layer < 3; layer++) build_layer();
      layers_built = layer_count;
      run_to_drain("buffer errors flush");
    end
    error_percent = 0;
    flush_error_percent = 0;
    repeat (4) @(negedge clk);
    if (ecc_reports == 0 || ecc_discarded == 0) begin
      $display("%s: ERROR %0d error reports and %0d dropped flagged words, expected some of each",
               NAME, ecc_reports, ecc_discarded);
      errors++;
    end
    $display("%s: %0d error reports, %0d flagged words dropped by a flush", NAME, ecc_reports,
             ecc_discarded);
    finish_phase("buffer errors", errors_before);

    done = 1'b1;
  end

endmodule
