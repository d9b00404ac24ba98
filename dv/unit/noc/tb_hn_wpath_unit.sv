// Weight path unit test

module tb_hn_wpath_unit
  import hn_pkg::*;
#(
    parameter string NAME = "wpath",
    parameter int LAYERS = 12
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int StallLimit = 3000;

  typedef struct {
    int first_slot;
    int beats;
    int written;
    logic [AXI_DATA_W-1:0] data[$];
  } burst_t;

  // Start the reset high, so that asserting it at time zero is a falling edge that clears

  // every flop at once

  logic rst_n = 1'b1;
  logic cfg_valid;
  logic cfg_ready;
  hn_wpath_cfg_t cfg;
  logic reserve_valid;
  logic reserve_ready;
  logic [4:0] reserve_beats;
  logic [WRING_SLOT_W-1:0] reserve_slot;
  logic write_valid;
  logic [WRING_SLOT_W-1:0] write_slot;
  logic [AXI_DATA_W-1:0] write_data;
  logic mesh_valid;
  logic mesh_ready;
  hn_flit_t mesh_flit;
  logic wpath_done;
  logic sources_stop;
  logic flush;

  hn_wpath u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_wpath_cfg_valid    (cfg_valid),
      .wpath_cmd_cfg_ready    (cfg_ready),
      .cmd_wpath_cfg          (cfg),
      .dma_wpath_reserve_valid(reserve_valid),
      .wpath_dma_reserve_ready(reserve_ready),
      .dma_wpath_reserve_beats(reserve_beats),
      .wpath_dma_reserve_slot (reserve_slot),
      .dma_wpath_write_valid  (write_valid),
      .dma_wpath_write_slot   (write_slot),
      .dma_wpath_write_data   (write_data),
      .wpath_mesh_valid       (mesh_valid),
      .mesh_wpath_ready       (mesh_ready),
      .wpath_mesh_flit        (mesh_flit),
      .wpath_cmd_done         (wpath_done),
      .cmd_sources_stop       (sources_stop),
      .cmd_flush              (flush)
  );

  hn_wpath_cfg_t cfg_queue[$];
  logic [AXI_DATA_W-1:0] beat_queue[$];
  hn_flit_t expect_flit[$];
  burst_t bursts[$];
  int layer_count;
  int layers_built;
  int done_count;
  int errors;
  int flits_checked;
  int stale_writes;
  int ring_full_cycles;
  int flush_layers;
  bit hold_reserve;
  longint cycle;
  longint last_progress;
  int mesh_percent;
  int write_percent;
  int cfg_gap;
  int cfg_wait;
  int epoch;

  // Random packet stream of one layer, and the flits it must produce
  task automatic build_layer();
    hn_wpath_cfg_t layer_cfg;
    logic [WORD_W-1:0] words[$];
    int packets;
    bit discard;
    bit empty;
    layer_cfg = '0;
    layer_cfg.layer_parity = layer_count[0];
    discard = ($urandom_range(99) < 15);
    empty = ($urandom_range(99) < 8);
    layer_cfg.discard = discard;
    packets = $urandom_range(6, 1);
    for (int packet = 0; packet < packets && !empty; packet++) begin
      hn_weight_header_t header;
      header = '0;
      header.words = 16'(($urandom_range(99) < 10) ? 0 : $urandom_range(14, 1));
      header.row = 8'($urandom);
      header.col = 8'($urandom);
      header.row_all = 1'($urandom_range(1));
      header.col_all = 1'($urandom_range(1));
      header.pass_parity = 1'($urandom_range(1));
      header.last_packet = (packet == packets - 1);
      words.push_back(WORD_W'(header));
      for (int word = 0; word < int'(header.words); word++) begin
        hn_flit_t flit;
        logic [WORD_W-1:0] payload;
        payload = {8'(epoch), 8'(layer_count), 8'(packet), 8'(word), 32'($urandom)};
        words.push_back(payload);
        flit.tag.layer_parity = layer_cfg.layer_parity;
        flit.tag.pass_parity = header.pass_parity;
        flit.tag.last = header.last_packet && (word == int'(header.words) - 1);
        flit.tag.row_all = header.row_all;
        flit.tag.col_all = header.col_all;
        flit.tag.row = header.row;
        flit.tag.col = header.col;
        flit.data = payload;
        if (!discard) expect_flit.push_back(flit);
      end
    end
    if (words.size() % 2 != 0) words.push_back({32'hFEED_F00D, 32'($urandom)});
    for (int beat = 0; beat < words.size() / 2; beat++) begin
      beat_queue.push_back({words[2*beat+1], words[2*beat]});
    end
    layer_cfg.stream_bytes = 32'(words.size() * WORD_BYTES);
    cfg_queue.push_back(layer_cfg);
    layer_count++;
  endtask

  function automatic bit all_drained();
    return (expect_flit.size() == 0) && (beat_queue.size() == 0) && (bursts.size() == 0)
        && (cfg_queue.size() == 0) && !cfg_valid && (done_count == layers_built);
  endfunction

  // Configuration driver, often late so that beats land first
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cfg_valid <= 1'b0;
      cfg_wait  <= 0;
    end else begin
      logic taken;
      taken = cfg_valid && cfg_ready;
      if (taken) cfg_wait <= cfg_gap;
      else if (cfg_wait > 0) cfg_wait <= cfg_wait - 1;
      if (!cfg_valid || taken) begin
        if (cfg_queue.size() > 0 && cfg_wait == 0 && !taken) begin
          cfg <= cfg_queue.pop_front();
          cfg_valid <= 1'b1;
        end else begin
          cfg_valid <= 1'b0;
        end
      end
    end
  end

  // DMA model: reserve bursts in order, land beats in any burst order
  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid <= 1'b0;
      write_valid   <= 1'b0;
    end else begin
      if (reserve_valid && reserve_ready && !flush) begin
        burst_t burst;
        burst.first_slot = int'(reserve_slot);
        burst.beats = int'(reserve_beats);
        burst.written = 0;
        burst.data = {};
        for (int beat = 0; beat < burst.beats; beat++) burst.data.push_back(beat_queue.pop_front());
        bursts.push_back(burst);
        last_progress = cycle;
      end
      if (flush || hold_reserve) begin
        reserve_valid <= 1'b0;
      end else if (!reserve_valid || reserve_ready) begin
        if (beat_queue.size() > 0 && $urandom_range(99) < 50) begin
          int beats;
          beats = $urandom_range(16, 1);
          if (beats > beat_queue.size()) beats = beat_queue.size();
          reserve_beats <= 5'(beats);
          reserve_valid <= 1'b1;
        end else begin
          reserve_valid <= 1'b0;
        end
      end

      // Land one beat of one of the four oldest bursts; stale bursts keep landing after a flush
      write_valid <= 1'b0;
      if (bursts.size() > 0 && $urandom_range(99) < write_percent) begin
        int pick;
        pick = $urandom_range((bursts.size() < 4) ? bursts.size() - 1 : 3);
        write_valid <= 1'b1;
        write_slot  <= WRING_SLOT_W'(bursts[pick].first_slot + bursts[pick].written);
        write_data  <= bursts[pick].data[bursts[pick].written];
        bursts[pick].written++;
        if (bursts[pick].written == bursts[pick].beats) bursts.delete(pick);
        last_progress = cycle;
      end
    end
  end

  // Flit scoreboard and done count
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !flush && mesh_valid && mesh_ready) begin
      last_progress = cycle;
      if (expect_flit.size() == 0) begin
        $display("%s: ERROR unexpected flit %h", NAME, mesh_flit);
        errors++;
      end else begin
        if (mesh_flit !== expect_flit[0]) begin
          $display("%s: ERROR flit %h expected %h", NAME, mesh_flit, expect_flit[0]);
          errors++;
        end
        void'(expect_flit.pop_front());
        flits_checked++;
      end
    end
    if (rst_n && !flush && reserve_valid && !reserve_ready) ring_full_cycles++;
    if (rst_n && !flush && wpath_done) begin
      if (done_count >= layers_built) begin
        $display("%s: ERROR done pulse without a layer", NAME);
        errors++;
      end
      done_count++;
    end
    mesh_ready <= ($urandom_range(99) < mesh_percent);
  end

  task automatic run_to_drain(string phase);
    while (!all_drained() && (cycle - last_progress) < longint'(StallLimit)) @(negedge clk);
    repeat (20) @(negedge clk);
    if (!all_drained()) begin
      $display("%s: ERROR %s hung, %0d of %0d layers done, %0d flits waiting", NAME, phase,
               done_count, layers_built, expect_flit.size());
      errors++;
    end
  endtask

  task automatic finish_phase(string phase, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("%s: %s passed (%0d flits checked)", NAME, phase, flits_checked);
    end else begin
      failed++;
      $display("%s: %s FAILED (%0d errors)", NAME, phase, errors - errors_before);
    end
  endtask

  initial begin
    int errors_before;
    done = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    flits_checked = 0;
    stale_writes = 0;
    hold_reserve = 1'b0;
    ring_full_cycles = 0;
    cycle = 0;
    last_progress = 0;
    layer_count = 0;
    layers_built = 0;
    done_count = 0;
    epoch = 0;
    mesh_percent = 100;
    write_percent = 100;
    cfg_gap = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    sources_stop = 1'b0;
    cfg = '0;
    reserve_beats = '0;
    write_slot = '0;
    write_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Back-to-back layers at full rate
    errors_before = errors;
    $display("%s: back-to-back layers at full rate", NAME);
    for (int layer = 0; layer < LAYERS; layer++) build_layer();
    layers_built = layer_count;
    run_to_drain("full rate");
    finish_phase("full rate", errors_before);

    // Late configurations, slow landing, mesh backpressure and source stops
    errors_before = errors;
    $display("%s: early beats, backpressure and source stops", NAME);
    for (int batch = 0; batch < 3; batch++) begin
      mesh_percent = $urandom_range(90, 20);
      write_percent = $urandom_range(90, 30);
      cfg_gap = $urandom_range(200, 20);
      for (int layer = 0; layer < LAYERS; layer++) build_layer();
      layers_built = layer_count;
      for (int burst = 0; burst < 10; burst++) begin
        repeat ($urandom_range(60, 5)) @(negedge clk);
        sources_stop = 1'b1;
        repeat ($urandom_range(20, 1)) @(negedge clk);
        sources_stop = 1'b0;
      end
      run_to_drain("backpressure");
    end

    // Stall the mesh until the ring fills
    mesh_percent = 2;
    write_percent = 100;
    cfg_gap = 0;
    for (int layer = 0; layer < 6 * LAYERS; layer++) build_layer();
    layers_built = layer_count;
    repeat (3000) @(negedge clk);
    mesh_percent  = 100;
    last_progress = cycle;
    run_to_drain("ring full");
    $display("%s: reservation refused for %0d cycles", NAME, ring_full_cycles);
    if (ring_full_cycles == 0) begin
      $display("%s: ERROR the ring never filled", NAME);
      errors++;
    end
    finish_phase("backpressure", errors_before);

    // Flush with beats still landing into the old reservations
    errors_before = errors;
    $display("%s: flush with stale beats", NAME);
    cfg_gap = 0;
    for (int round = 0; round < 3; round++) begin
      write_percent = 30;
      for (int layer = 0; layer < 4; layer++) build_layer();
      layers_built = layer_count;
      repeat ($urandom_range(80, 10)) @(negedge clk);
      flush = 1'b1;
      hold_reserve = 1'b1;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      stale_writes += bursts.size();
      expect_flit.delete();
      beat_queue.delete();
      cfg_queue.delete();
      layer_count  = 0;
      layers_built = 0;
      done_count   = 0;
      epoch++;
      flush = 1'b0;

      // The DMA lands its cancelled beats before the next stream reserves
      while (bursts.size() > 0) @(negedge clk);
      hold_reserve  = 1'b0;
      last_progress = cycle;
      write_percent = 70;
      flush_layers  = 0;
      while (beat_queue.size() < 2 * WRING_SLOTS) begin
        build_layer();
        flush_layers++;
      end
      layers_built = layer_count;
      run_to_drain("flush");
    end
    $display("%s: %0d bursts landed after a flush", NAME, stale_writes);
    finish_phase("flush", errors_before);

    // Reset in mid-stream, which also drops the DMA's bursts, and check both ports stay closed
    errors_before = errors;
    $display("%s: reset in mid-stream", NAME);
    write_percent = 50;
    for (int layer = 0; layer < 4; layer++) build_layer();
    layers_built = layer_count;
    repeat ($urandom_range(80, 10)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (cfg_ready || reserve_ready) begin
        $display("%s: ERROR ready in reset (configuration %b, reserve %b)", NAME, cfg_ready,
                 reserve_ready);
        errors++;
      end
    end
    bursts.delete();
    expect_flit.delete();
    beat_queue.delete();
    cfg_queue.delete();
    layer_count  = 0;
    layers_built = 0;
    done_count   = 0;
    epoch++;
    rst_n = 1'b1;
    last_progress = cycle;
    write_percent = 70;
    for (int layer = 0; layer < LAYERS; layer++) build_layer();
    layers_built = layer_count;
    run_to_drain("reset");
    finish_phase("reset", errors_before);

    done = 1'b1;
  end

endmodule
