// Activation feeders

module hn_feeders
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          cmd_feeder_cfg_valid,
    output logic                                          feeder_cmd_cfg_ready,
    input  hn_feeder_cfg_t                                cmd_feeder_cfg,
    output logic                                          feeder_cmd_done,
    output logic             [2*MESH_DIM-1:0]             feeder_gbuf_valid,
    input  logic             [2*MESH_DIM-1:0]             gbuf_feeder_ready,
    output hn_gb_req_t       [2*MESH_DIM-1:0]             feeder_gbuf_req,
    input  logic             [2*MESH_DIM-1:0]             gbuf_feeder_rsp_valid,
    input  logic             [2*MESH_DIM-1:0][WORD_W-1:0] gbuf_feeder_rsp_data,
    input  logic             [2*MESH_DIM-1:0]             gbuf_feeder_rsp_error,
    input  hn_gb_location_t  [2*MESH_DIM-1:0]             gbuf_feeder_rsp_location,
    output logic             [2*MESH_DIM-1:0]             feeder_mesh_valid,
    input  logic             [2*MESH_DIM-1:0]             mesh_feeder_ready,
    output hn_flit_t         [2*MESH_DIM-1:0]             feeder_mesh_flit,
    input  logic                                          cmd_sources_stop,
    input  logic                                          cmd_flush,
    input  logic                                          cmd_flush_next,
    output logic                                          feeder_cmd_ecc_valid,
    output hn_gb_ecc_fault_t                              feeder_cmd_ecc
);

  localparam int Feeders = 2 * MESH_DIM;

  logic started_q;
  logic shadow_valid_q;
  hn_feeder_prog_t [Feeders-1:0] shadow_program_q;
  logic shadow_parity_q;
  logic [15:0] shadow_width_q;
  logic [15:0] shadow_height_q;
  hn_region_t shadow_region_q;

  logic active_valid_q;
  logic active_parity_q;
  logic [15:0] active_width_q;
  logic [15:0] active_height_q;
  hn_region_t active_region_q;

  logic cfg_take;
  logic layer_start;
  logic layer_end;
  logic [Feeders-1:0] feeder_busy;
  logic [Feeders-1:0] feeder_flush_q;
  logic [Feeders-1:0] request_flush_q;
  logic done_q;
  hn_feeder_prog_t [Feeders-1:0] cfg_program;
  logic [Feeders-1:0] feeder_ecc_valid;
  hn_gb_ecc_fault_t [Feeders-1:0] feeder_ecc_fault;
  logic [Feeders-1:0] ecc_live;
  hn_gb_ecc_fault_t ecc_report;

  // Products that the feeders need at the start to find their row reuse
  logic [Feeders-1:0][15:0] shadow_window_words_q;
  logic [Feeders-1:0] shadow_plane_small_q;
  logic [Feeders-1:0][15:0] shadow_plane_words_q;

  // Program index per feeder: west feeders use 0.., east feeders 4..
  always_comb begin
    for (int feeder = 0; feeder < Feeders; feeder++) begin
      if (feeder < MESH_DIM) begin
        cfg_program[feeder] = hn_feeder_prog_t'(cmd_feeder_cfg.programs[feeder]);
      end else begin
        cfg_program[feeder] = hn_feeder_prog_t'(cmd_feeder_cfg.programs[MAX_MESH_DIM+feeder-MESH_DIM]);
      end
    end
  end

  // Keep the configuration port closed through reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Shadow configuration
  assign feeder_cmd_cfg_ready = started_q & ~shadow_valid_q;
  assign cfg_take = cmd_feeder_cfg_valid & feeder_cmd_cfg_ready & ~cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
    end else if (cmd_flush || cfg_take || layer_start) begin
      shadow_valid_q <= cfg_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_take) begin
      shadow_program_q <= cfg_program;
      shadow_parity_q  <= cmd_feeder_cfg.layer_parity;
      shadow_width_q   <= cmd_feeder_cfg.in_width;
      shadow_height_q  <= cmd_feeder_cfg.in_height;
      shadow_region_q  <= cmd_feeder_cfg.input_region;
    end
  end

  // Form the window and plane sizes as the configuration is taken. The plane product is taken
  // only when both counts are at most 256, so it cannot wrap.
  always_ff @(posedge clk) begin
    if (cfg_take) begin
      for (int feeder = 0; feeder < Feeders; feeder++) begin
        shadow_window_words_q[feeder] <= cfg_program[feeder].count0 * cfg_program[feeder].stride0;
        shadow_plane_small_q[feeder] <= (cfg_program[feeder].count1[15:8] == '0)
            & (cfg_program[feeder].count2[15:8] == '0);
        shadow_plane_words_q[feeder] <= cfg_program[feeder].count1[7:0] * cfg_program[feeder].count2[7:0];
      end
    end
  end

  // Start a layer once every feeder has queued the previous one's last flit
  assign layer_end   = active_valid_q & ~(|feeder_busy);
  assign layer_start = shadow_valid_q & (~active_valid_q | layer_end) & ~cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
    end else if (cmd_flush || layer_start || layer_end) begin
      active_valid_q <= ~cmd_flush & layer_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_parity_q <= 1'b0;
      active_width_q  <= '0;
      active_height_q <= '0;
      active_region_q <= '0;
    end else if (layer_start) begin
      active_parity_q <= shadow_parity_q;
      active_width_q  <= shadow_width_q;
      active_height_q <= shadow_height_q;
      active_region_q <= shadow_region_q;
    end
  end

  // Report the layer end once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= layer_end & ~cmd_flush;
    end
  end

  assign feeder_cmd_done = done_q;

  // Give each feeder its own copy of the flush, which cuts the fanout of cmd_flush. A feeder then
  // clears its state one cycle late, so its requests are masked from the first flush cycle on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeder_flush_q <= '0;
    end else begin
      feeder_flush_q <= {Feeders{cmd_flush}};
    end
  end

  // Load a copy of the flush a cycle ahead from the early flush, so that the request masks start
  // at registers of this unit. The buffer takes its request inputs at a quarter of the period.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_flush_q <= '0;
    end else begin
      request_flush_q <= {Feeders{cmd_flush_next}};
    end
  end

  // Feeders
  for (genvar feeder = 0; feeder < Feeders; feeder++) begin : g_feeder
    logic request_mask;
    logic gbuf_valid;
    logic mesh_valid;

    assign request_mask = request_flush_q[feeder] | feeder_flush_q[feeder];
    assign feeder_gbuf_valid[feeder] = gbuf_valid & ~request_mask;
    assign feeder_mesh_valid[feeder] = mesh_valid & ~request_mask;
    assign ecc_live[feeder] = feeder_ecc_valid[feeder] & ~request_mask;

    hn_feeder u_feeder (
        .clk               (clk),
        .rst_n             (rst_n),
        .flush             (feeder_flush_q[feeder]),
        .stop              (cmd_sources_stop),
        .start             (layer_start),
        .start_program     (shadow_program_q[feeder]),
        .start_window_words(shadow_window_words_q[feeder]),
        .start_plane_small (shadow_plane_small_q[feeder]),
        .start_plane_words (shadow_plane_words_q[feeder]),
        .layer_parity      (active_parity_q),
        .in_width          (active_width_q),
        .in_height         (active_height_q),
        .input_region      (active_region_q),
        .busy              (feeder_busy[feeder]),
        .gbuf_valid        (gbuf_valid),
        .gbuf_ready        (gbuf_feeder_ready[feeder]),
        .gbuf_req          (feeder_gbuf_req[feeder]),
        .rsp_valid         (gbuf_feeder_rsp_valid[feeder]),
        .rsp_data          (gbuf_feeder_rsp_data[feeder]),
        .rsp_error         (gbuf_feeder_rsp_error[feeder]),
        .rsp_location      (gbuf_feeder_rsp_location[feeder]),
        .ecc_valid         (feeder_ecc_valid[feeder]),
        .ecc_fault         (feeder_ecc_fault[feeder]),
        .mesh_valid        (mesh_valid),
        .mesh_ready        (mesh_feeder_ready[feeder]),
        .mesh_flit         (feeder_mesh_flit[feeder])
    );
  end

  // Report one flagged word a cycle. A layer starts only once every feeder has queued the last
  // flit of the one before, so words that land together belong to one layer, and the lowest
  // feeder's word stands for the others.
  always_comb begin
    ecc_report = '0;
    for (int feeder = Feeders - 1; feeder >= 0; feeder--) begin
      if (ecc_live[feeder]) begin
        ecc_report = feeder_ecc_fault[feeder];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeder_cmd_ecc_valid <= 1'b0;
    end else begin
      feeder_cmd_ecc_valid <= (ecc_live != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeder_cmd_ecc <= '0;
    end else if (ecc_live != '0) begin
      feeder_cmd_ecc <= ecc_report;
    end
  end

endmodule
