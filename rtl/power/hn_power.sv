// Power manager

module hn_power
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [MESH_DIM*MESH_DIM-1:0] cmd_power_cluster_hold,
    input  logic [MESH_DIM*MESH_DIM-1:0] cluster_power_busy,
    input  logic [MESH_DIM*MESH_DIM-1:0] port_power_waiting,
    input  logic [MESH_DIM*MESH_DIM-1:0] cmd_power_cluster_offer,
    input  logic [MESH_DIM*MESH_DIM-1:0] cmd_power_cluster_used,
    input  logic                         cmd_power_wake,
    input  logic                         cmd_flush,
    output logic [MESH_DIM*MESH_DIM-1:0] power_cluster_clk,
    output logic [MESH_DIM*MESH_DIM-1:0] power_cluster_clk_on,
    input  logic [         GB_BANKS-1:0] cmd_power_bank_hold,
    input  logic [         GB_BANKS-1:0] gbuf_power_bank_demand,
    output logic [         GB_BANKS-1:0] power_gbuf_sleep_req,
    input  logic [         GB_BANKS-1:0] gbuf_power_awake,
    output logic [     MAX_CLUSTERS-1:0] power_regs_cluster_on,
    output logic [         GB_BANKS-1:0] power_regs_bank_awake
);

  localparam int NC = MESH_DIM * MESH_DIM;
  localparam int IDLE_CYCLES = 16;
  localparam int IDLE_W = $clog2(IDLE_CYCLES);
  localparam logic [IDLE_W-1:0] IdleLast = IDLE_W'(IDLE_CYCLES - 1);

  typedef enum logic [0:0] {
    CLUSTER_GATED,
    CLUSTER_RUNNING
  } cluster_state_e;

  typedef enum logic [0:0] {
    BANK_AWAKE,
    BANK_SLEEP
  } bank_state_e;

  // Cluster clock enables with idle hysteresis
  for (genvar cluster = 0; cluster < NC; cluster++) begin : gen_cluster
    cluster_state_e state_q;
    logic [IDLE_W-1:0] idle_count_q;
    logic keep;

    // A configuration offered to a cluster that its layer leaves out does not wake it
    assign keep = cmd_power_cluster_hold[cluster] | cluster_power_busy[cluster]
        | port_power_waiting[cluster] | (cmd_power_cluster_offer[cluster] & cmd_power_cluster_used[cluster])
        | cmd_flush | cmd_power_wake;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= CLUSTER_GATED;
        idle_count_q <= '0;
      end else if (keep) begin
        state_q <= CLUSTER_RUNNING;
        idle_count_q <= '0;
      end else if (state_q == CLUSTER_RUNNING) begin
        if (idle_count_q == IdleLast) begin
          state_q <= CLUSTER_GATED;
          idle_count_q <= '0;
        end else begin
          idle_count_q <= idle_count_q + 1'b1;
        end
      end
    end

    assign power_cluster_clk_on[cluster] = (state_q == CLUSTER_RUNNING);

    hn_clock_gate u_gate (
        .clk        (clk),
        .enable     (power_cluster_clk_on[cluster]),
        .test_enable(1'b0),
        .clk_gated  (power_cluster_clk[cluster])
    );
  end

  // Bank sleep requests with the same hysteresis
  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : gen_bank
    bank_state_e state_q;
    logic [IDLE_W-1:0] idle_count_q;
    logic keep;

    assign keep = cmd_power_bank_hold[bank] | gbuf_power_bank_demand[bank] | cmd_power_wake;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= BANK_AWAKE;
        idle_count_q <= '0;
      end else if (keep) begin
        state_q <= BANK_AWAKE;
        idle_count_q <= '0;
      end else if (state_q == BANK_AWAKE) begin
        if (idle_count_q == IdleLast) begin
          state_q <= BANK_SLEEP;
          idle_count_q <= '0;
        end else begin
          idle_count_q <= idle_count_q + 1'b1;
        end
      end
    end

    assign power_gbuf_sleep_req[bank] = (state_q == BANK_SLEEP);
  end

  // Status in the 4x4 layout
  always_comb begin
    power_regs_cluster_on = '0;
    for (int cluster = 0; cluster < NC; cluster++) begin
      power_regs_cluster_on[(cluster/MESH_DIM)*MAX_MESH_DIM+cluster%MESH_DIM] =
          power_cluster_clk_on[cluster];
    end
  end

  assign power_regs_bank_awake = gbuf_power_awake;

endmodule
