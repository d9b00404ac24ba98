// Psum spill and reload

module hn_psum
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 cmd_flush,
    input  logic                                                 cmd_psum_cfg_valid,
    output logic                                                 psum_cmd_cfg_ready,
    input  hn_psum_cfg_t                                         cmd_psum_cfg,
    output logic                                                 psum_cmd_done,
    input  logic             [MESH_DIM*MESH_DIM-1:0]             cluster_psum_spill_valid,
    output logic             [MESH_DIM*MESH_DIM-1:0]             psum_cluster_spill_ready,
    input  hn_psum_pair_t    [MESH_DIM*MESH_DIM-1:0]             cluster_psum_spill,
    output logic             [MESH_DIM*MESH_DIM-1:0]             psum_cluster_reload_valid,
    input  logic             [MESH_DIM*MESH_DIM-1:0]             cluster_psum_reload_ready,
    output hn_psum_pair_t    [MESH_DIM*MESH_DIM-1:0]             psum_cluster_reload,
    output logic             [         MESH_DIM-1:0]             spill_gbuf_valid,
    input  logic             [         MESH_DIM-1:0]             gbuf_spill_ready,
    output hn_gb_req_t       [         MESH_DIM-1:0]             spill_gbuf_req,
    output logic             [         MESH_DIM-1:0]             reload_gbuf_valid,
    input  logic             [         MESH_DIM-1:0]             gbuf_reload_ready,
    output hn_gb_req_t       [         MESH_DIM-1:0]             reload_gbuf_req,
    input  logic             [         MESH_DIM-1:0]             gbuf_reload_rsp_valid,
    input  logic             [         MESH_DIM-1:0][WORD_W-1:0] gbuf_reload_rsp_data,
    input  logic             [         MESH_DIM-1:0]             gbuf_reload_rsp_error,
    input  hn_gb_location_t  [         MESH_DIM-1:0]             gbuf_reload_rsp_location,
    output logic                                                 psum_cmd_ecc_valid,
    output hn_gb_ecc_fault_t                                     psum_cmd_ecc
);

  localparam int SOURCE_W = $clog2(MAX_CLUSTERS);
  localparam int NC = MESH_DIM * MESH_DIM;

  // Two configuration entries, each holding one layer in flight
  logic [ENTRIES-1:0] entry_valid_q;
  logic [ENTRIES-1:0] entry_aged_q;
  logic [ENTRIES-1:0] done_sent_q;
  logic [ENTRIES-1:0] reloads_q;
  hn_psum_layer_t [ENTRIES-1:0] layer_q;
  logic [ENTRIES-1:0][MAX_CLUSTERS-1:0] spill_enable_q;
  logic [ENTRIES-1:0][MAX_CLUSTERS-1:0] reload_enable_q;
  logic [ENTRIES-1:0][MAX_CLUSTERS-1:0][SOURCE_W-1:0] reload_source_q;
  logic load_ptr_q;
  logic done_ptr_q;
  logic old_ptr_q;
  logic done_q;
  logic active_q;

  // Spill inputs behind the reset gate
  logic [NC-1:0] spill_stream_valid;
  logic [NC-1:0] spill_stream_ready;

  logic cfg_take;
  logic [ENTRIES-1:0] entry_load;
  logic done_fire;
  logic retire;
  logic [MAX_CLUSTERS-1:0] built;
  logic cfg_reloads;
  hn_psum_layer_t cfg_layer;

  logic [MESH_DIM-1:0][ENTRIES-1:0] spill_drained;
  logic [MESH_DIM-1:0][ENTRIES-1:0] reload_drained;
  logic [ENTRIES-1:0] reload_drained_all;
  logic [ENTRIES-1:0] drained_all;
  logic [MESH_DIM-1:0][MESH_DIM-1:0][ENTRIES-1:0][PSUM_COUNT_W-1:0] row_written;
  logic [MAX_CLUSTERS-1:0][ENTRIES-1:0][PSUM_COUNT_W-1:0] written_count;

  // Uncorrectable reload words
  logic [MESH_DIM-1:0] row_ecc_valid;
  hn_gb_ecc_fault_t [MESH_DIM-1:0] row_ecc_fault;

  // Mark the clusters of this build in the 4x4 indexing
  always_comb begin
    built = '0;
    for (int row = 0; row < MESH_DIM; row++) begin
      for (int col = 0; col < MESH_DIM; col++) begin
        built[row*MAX_MESH_DIM+col] = 1'b1;
      end
    end
  end

  // Keep the configuration port and the spill inputs closed through reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Gate each spill valid with its ready, so no writer queue takes a pair its cluster saw refused
  assign spill_stream_valid = cluster_psum_spill_valid & {NC{active_q}};
  assign psum_cluster_spill_ready = spill_stream_ready & {NC{active_q}};

  // Take a configuration into the free entry at the load pointer
  assign psum_cmd_cfg_ready = active_q & ~entry_valid_q[load_ptr_q] & ~cmd_flush;
  assign cfg_take = cmd_psum_cfg_valid & psum_cmd_cfg_ready;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_load[entry] = cfg_take & (load_ptr_q == 1'(entry));
    end
  end

  // Derive the limits that every stream compares against
  always_comb begin
    cfg_layer.layer_parity = cmd_psum_cfg.layer_parity;
    cfg_layer.region = cmd_psum_cfg.spill_region;
    cfg_layer.words = cmd_psum_cfg.spill_words;
    cfg_layer.word_last = cmd_psum_cfg.spill_words - 1'b1;
    cfg_layer.channel_passes = cmd_psum_cfg.channel_passes;
    cfg_layer.spill_pass_last = cmd_psum_cfg.channel_passes - 16'd2;
    cfg_layer.passes = cmd_psum_cfg.passes;
    cfg_layer.usable = (cmd_psum_cfg.channel_passes >= 16'd2) && (cmd_psum_cfg.spill_words != '0)
        && (cmd_psum_cfg.passes >= cmd_psum_cfg.channel_passes);
  end

  assign cfg_reloads = cfg_layer.usable && ((cmd_psum_cfg.reload_enable & built) != '0);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        layer_q[entry] <= '0;
        spill_enable_q[entry] <= '0;
        reload_enable_q[entry] <= '0;
        reload_source_q[entry] <= '0;
        reloads_q[entry] <= 1'b0;
      end else if (entry_load[entry]) begin
        layer_q[entry] <= cfg_layer;
        spill_enable_q[entry] <= cmd_psum_cfg.spill_enable & built;
        reload_enable_q[entry] <= cmd_psum_cfg.reload_enable & built;
        reload_source_q[entry] <= cmd_psum_cfg.reload_source;
        reloads_q[entry] <= cfg_reloads;
      end
    end
  end

  // Collect the drain state of every row per entry
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      reload_drained_all[entry] = 1'b1;
      drained_all[entry] = 1'b1;
      for (int row = 0; row < MESH_DIM; row++) begin
        reload_drained_all[entry] &= reload_drained[row][entry];
        drained_all[entry] &= reload_drained[row][entry] & spill_drained[row][entry];
      end
    end
  end

  // Report the entries in load order. A layer that reloads is reported once its last reload read
  // is accepted, any other in the second cycle after its load or after the older report.
  assign done_fire = entry_valid_q[done_ptr_q] & ~done_sent_q[done_ptr_q] & ~cmd_flush
      & (reloads_q[done_ptr_q] ? reload_drained_all[done_ptr_q] : entry_aged_q[done_ptr_q]);

  // Free the oldest entry once it is reported and every write and read of it is accepted
  assign retire = entry_valid_q[old_ptr_q] & done_sent_q[old_ptr_q] & drained_all[old_ptr_q]
      & ~cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ptr_q <= 1'b0;
      done_ptr_q <= 1'b0;
      old_ptr_q  <= 1'b0;
    end else if (cmd_flush) begin
      load_ptr_q <= 1'b0;
      done_ptr_q <= 1'b0;
      old_ptr_q  <= 1'b0;
    end else begin
      if (cfg_take) begin
        load_ptr_q <= ~load_ptr_q;
      end
      if (done_fire) begin
        done_ptr_q <= ~done_ptr_q;
      end
      if (retire) begin
        old_ptr_q <= ~old_ptr_q;
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry_state
    logic retire_entry;
    logic done_entry;

    assign retire_entry = retire & (old_ptr_q == 1'(entry));
    assign done_entry   = done_fire & (done_ptr_q == 1'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry] <= 1'b0;
        entry_aged_q[entry]  <= 1'b0;
        done_sent_q[entry]   <= 1'b0;
      end else if (cmd_flush) begin
        entry_valid_q[entry] <= 1'b0;
        entry_aged_q[entry]  <= 1'b0;
        done_sent_q[entry]   <= 1'b0;
      end else begin
        if (entry_load[entry] || retire_entry) begin
          entry_valid_q[entry] <= entry_load[entry];
        end
        entry_aged_q[entry] <= entry_valid_q[entry] & ~retire_entry;
        if (done_entry || retire_entry) begin
          done_sent_q[entry] <= done_entry;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (cmd_flush) begin
      done_q <= 1'b0;
    end else begin
      done_q <= done_fire;
    end
  end

  assign psum_cmd_done = done_q;

  // Spill writers and reload readers, one of each per cluster row
  for (genvar row = 0; row < MESH_DIM; row++) begin : gen_row
    logic [ENTRIES-1:0][MESH_DIM-1:0] spill_enable;
    logic [ENTRIES-1:0][MESH_DIM-1:0] reload_enable;
    logic [ENTRIES-1:0][MESH_DIM-1:0][SOURCE_W-1:0] reload_source;

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_row_entry
      for (genvar col = 0; col < MESH_DIM; col++) begin : gen_col
        assign spill_enable[entry][col]  = spill_enable_q[entry][row*MAX_MESH_DIM+col];
        assign reload_enable[entry][col] = reload_enable_q[entry][row*MAX_MESH_DIM+col];
        assign reload_source[entry][col] = reload_source_q[entry][row*MAX_MESH_DIM+col];
      end
    end

    hn_psum_spill #(
        .MESH_DIM(MESH_DIM),
        .ROW     (row)
    ) u_spill (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (cmd_flush),
        .entry_load   (entry_load),
        .layer        (layer_q),
        .stream_enable(spill_enable),
        .stream_valid (spill_stream_valid[row*MESH_DIM+:MESH_DIM]),
        .stream_ready (spill_stream_ready[row*MESH_DIM+:MESH_DIM]),
        .stream_pair  (cluster_psum_spill[row*MESH_DIM+:MESH_DIM]),
        .gbuf_valid   (spill_gbuf_valid[row]),
        .gbuf_ready   (gbuf_spill_ready[row]),
        .gbuf_req     (spill_gbuf_req[row]),
        .written_count(row_written[row]),
        .drained      (spill_drained[row])
    );

    hn_psum_reload #(
        .MESH_DIM(MESH_DIM)
    ) u_reload (
        .clk              (clk),
        .rst_n            (rst_n),
        .flush            (cmd_flush),
        .entry_load       (entry_load),
        .layer            (layer_q),
        .stream_enable    (reload_enable),
        .stream_source    (reload_source),
        .written_count    (written_count),
        .stream_valid     (psum_cluster_reload_valid[row*MESH_DIM+:MESH_DIM]),
        .stream_ready     (cluster_psum_reload_ready[row*MESH_DIM+:MESH_DIM]),
        .stream_pair      (psum_cluster_reload[row*MESH_DIM+:MESH_DIM]),
        .gbuf_valid       (reload_gbuf_valid[row]),
        .gbuf_ready       (gbuf_reload_ready[row]),
        .gbuf_req         (reload_gbuf_req[row]),
        .gbuf_rsp_valid   (gbuf_reload_rsp_valid[row]),
        .gbuf_rsp_data    (gbuf_reload_rsp_data[row]),
        .gbuf_rsp_error   (gbuf_reload_rsp_error[row]),
        .gbuf_rsp_location(gbuf_reload_rsp_location[row]),
        .ecc_valid        (row_ecc_valid[row]),
        .ecc_fault        (row_ecc_fault[row]),
        .drained          (reload_drained[row])
    );
  end

  // Share every writer's counts with every reader, in the 4x4 indexing
  always_comb begin
    written_count = '0;
    for (int row = 0; row < MESH_DIM; row++) begin
      for (int col = 0; col < MESH_DIM; col++) begin
        written_count[row*MAX_MESH_DIM+col] = row_written[row][col];
      end
    end
  end

  // Merge the flagged words of every reload row into one report a cycle
  hn_gbuf_ecc_report #(
      .SOURCES(MESH_DIM)
  ) u_ecc_report (
      .clk         (clk),
      .rst_n       (rst_n),
      .source_valid(row_ecc_valid),
      .source_fault(row_ecc_fault),
      .report_valid(psum_cmd_ecc_valid),
      .report      (psum_cmd_ecc)
  );

endmodule
