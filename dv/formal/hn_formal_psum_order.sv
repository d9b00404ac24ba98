// Formal harness of spill before reload

module hn_formal_psum_order
  import hn_pkg::*;
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 2,
    parameter int MAX_WORDS = 3,
    parameter int MAX_PASSES = 4,
    parameter int MAX_LAYERS = 3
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
  localparam int LayerW = $clog2(MAX_LAYERS + 1);
  // A layer writes one buffer word at most once per pass, because cluster ranges do not overlap
  localparam int CountW = $clog2(MAX_LAYERS * MAX_PASSES + 2);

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

  // Count the layers taken since the last flush
  logic cfg_ready;
  logic [LayerW-1:0] layers_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_q <= '0;
    end else if (cmd_flush) begin
      layers_q <= '0;
    end else if (cfg_valid && cfg_ready) begin
      layers_q <= layers_q + 1'b1;
    end
  end

  // Small layers: at most MAX_LAYERS layers between flushes, at most MAX_WORDS spill words and
  // MAX_PASSES passes, built clusters only, and each reload stream reading its own spilling cluster
  always_comb begin
    if (cfg_valid) begin
      assume (32'(layers_q) < MAX_LAYERS);
      assume ((cfg.spill_words != '0) && (32'(cfg.spill_words) <= MAX_WORDS));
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
        read_pipe_q[row] <= {read_pipe_q[row][GB_READ_LATENCY-1:1],
                             reload_gbuf_valid[row] & reload_gbuf_ready[row]};
      end
    end
  end

  // Design under proof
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
      .gbuf_reload_rsp_data     (reload_data)
  );

  // Count the accepted writes and reads of the watched word since the flush
  logic [CountW-1:0] written_q;
  logic [CountW-1:0] read_q;
  logic [MESH_DIM-1:0] write_hit;
  logic [MESH_DIM-1:0] read_hit;

  always_comb begin
    for (int row = 0; row < MESH_DIM; row++) begin
      write_hit[row] = spill_gbuf_valid[row] && spill_ready[row] &&
          (spill_gbuf_req[row].index == watch_c);
      read_hit[row] = reload_gbuf_valid[row] && reload_gbuf_ready[row] &&
          (reload_gbuf_req[row].index == watch_c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      read_q <= '0;
    end else if (cmd_flush) begin
      written_q <= '0;
      read_q <= '0;
    end else begin
      written_q <= written_q + CountW'($countones(write_hit));
      read_q <= read_q + CountW'($countones(read_hit));
    end
  end

  // Accept reads of the word only while as many writes of it are unmatched. Two rows may read
  // the word in one cycle when two layers or two clusters place a word there.
  logic [CountW:0] read_total;

  assign read_total = {1'b0, read_q} + (CountW + 1)'($countones(read_hit));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (read_total <= {1'b0, written_q});
    end
  end

endmodule
