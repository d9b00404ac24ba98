// Hutton-NPU top level

module hn_top
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // AXI4 manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    output logic irq
);

  localparam int NC = MESH_DIM * MESH_DIM;
  localparam int NF = 2 * MESH_DIM;
  localparam int NP = gb_port_count(MESH_DIM);

  // Stop on any mesh but the two builds, because the register groups assume an even side
  if (MESH_DIM != 2 && MESH_DIM != 4) begin : gen_mesh_dim_check
    $error("hn_top is built with MESH_DIM of 2 or 4");
  end

  // Reset
  logic rst_n_sync;

  hn_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Registers to command processor
  hn_ring_cfg_t                                          regs_cmd_ring_cfg;
  logic                                                  regs_cmd_doorbell_valid;
  logic              [RING_INDEX_W-1:0]                  regs_cmd_doorbell_tail;
  logic                                                  regs_cmd_abort;
  logic                                                  regs_cmd_clear_overflow;
  logic                                                  regs_cmd_clear_record_error;
  hn_cmd_status_t                                        cmd_regs_status;
  logic              [  IRQ_CAUSES-1:0]                  cmd_regs_irq_event;
  logic                                                  cmd_regs_layer_active;

  // Command processor to DMA
  logic                                                  cmd_dma_read_valid;
  logic                                                  dma_cmd_read_ready;
  hn_dma_read_cmd_t                                      cmd_dma_read_cmd;
  logic                                                  cmd_dma_write_valid;
  logic                                                  dma_cmd_write_ready;
  hn_dma_write_cmd_t                                     cmd_dma_write_cmd;
  logic                                                  dma_cmd_read_done_valid;
  hn_dma_rsp_t                                           dma_cmd_read_done;
  logic                                                  dma_cmd_write_done_valid;
  hn_dma_rsp_t                                           dma_cmd_write_done;
  logic                                                  dma_cmd_desc_valid;
  hn_desc_beat_t                                         dma_cmd_desc_beat;
  logic                                                  dma_cmd_sem_valid;
  logic              [            31:0]                  dma_cmd_sem_value;
  logic                                                  cmd_dma_cancel_valid;
  hn_seq_t                                               cmd_dma_cancel_seq;
  logic                                                  dma_cmd_idle;

  // Unit configurations
  logic              [          NC-1:0]                  cmd_cluster_cfg_valid;
  logic              [          NC-1:0]                  cluster_cmd_cfg_ready;
  hn_cluster_cfg_t   [          NC-1:0]                  cmd_cluster_cfg;
  logic                                                  cmd_act_mesh_cfg_valid;
  logic                                                  act_mesh_cmd_cfg_ready;
  hn_mesh_cfg_t                                          cmd_act_mesh_cfg;
  logic                                                  cmd_weight_mesh_cfg_valid;
  logic                                                  weight_mesh_cmd_cfg_ready;
  hn_mesh_cfg_t                                          cmd_weight_mesh_cfg;
  logic                                                  cmd_feeder_cfg_valid;
  logic                                                  feeder_cmd_cfg_ready;
  hn_feeder_cfg_t                                        cmd_feeder_cfg;
  logic                                                  cmd_wpath_cfg_valid;
  logic                                                  wpath_cmd_cfg_ready;
  hn_wpath_cfg_t                                         cmd_wpath_cfg;
  logic                                                  cmd_post_cfg_valid;
  logic                                                  post_cmd_cfg_ready;
  hn_post_cfg_t                                          cmd_post_cfg;
  logic                                                  cmd_psum_cfg_valid;
  logic                                                  psum_cmd_cfg_ready;
  hn_psum_cfg_t                                          cmd_psum_cfg;

  // Layer progress and control
  logic                                                  feeder_cmd_done;
  logic                                                  wpath_cmd_done;
  logic                                                  post_cmd_done;
  logic                                                  psum_cmd_done;
  logic                                                  cmd_sources_stop;
  logic                                                  cmd_flush;
  logic                                                  cmd_flush_next;
  logic              [          NC-1:0]                  cmd_power_cluster_hold;
  logic              [    GB_BANKS-1:0]                  cmd_power_bank_hold;
  logic                                                  cmd_power_wake;

  // Buffer ports
  logic              [          NP-1:0]                  gbuf_port_req_valid;
  logic              [          NP-1:0]                  gbuf_port_req_ready;
  hn_gb_req_t        [          NP-1:0]                  gbuf_port_req;
  logic              [          NP-1:0]                  gbuf_port_rsp_valid;
  logic              [          NP-1:0][     WORD_W-1:0] gbuf_port_rsp_data;
  logic              [    GB_BANKS-1:0]                  power_gbuf_sleep_req;
  logic              [    GB_BANKS-1:0]                  gbuf_power_awake;
  logic              [    GB_BANKS-1:0]                  gbuf_power_bank_demand;
  logic              [     GB_BANK_W:0]                  gbuf_regs_access_count;
  logic              [          NP-1:0]                  gbuf_port_rsp_error;
  hn_gb_location_t   [          NP-1:0]                  gbuf_port_rsp_location;

  // Buffer ECC
  logic                                                  regs_gbuf_ecc_enable;
  logic                                                  regs_gbuf_inject_valid;
  hn_gb_inject_t                                         regs_gbuf_inject;
  logic                                                  gbuf_regs_inject_taken;
  hn_gb_ecc_event_t                                      gbuf_regs_ecc_event;
  logic                                                  gbuf_regs_clearing;
  logic                                                  feeder_cmd_ecc_valid;
  hn_gb_ecc_fault_t                                      feeder_cmd_ecc;
  logic                                                  psum_cmd_ecc_valid;
  hn_gb_ecc_fault_t                                      psum_cmd_ecc;
  logic                                                  post_cmd_ecc_valid;
  hn_gb_ecc_fault_t                                      post_cmd_ecc;

  // DMA buffer and weight ring ports
  logic              [             1:0]                  dma_gbuf_write_valid;
  logic              [             1:0]                  gbuf_dma_write_ready;
  hn_gb_req_t        [             1:0]                  dma_gbuf_write_req;
  logic              [             1:0]                  dma_gbuf_read_valid;
  logic              [             1:0]                  gbuf_dma_read_ready;
  hn_gb_req_t        [             1:0]                  dma_gbuf_read_req;
  logic              [             1:0]                  gbuf_dma_read_data_valid;
  logic              [             1:0][     WORD_W-1:0] gbuf_dma_read_data;
  logic              [             1:0]                  gbuf_dma_read_data_error;
  hn_gb_location_t   [             1:0]                  gbuf_dma_read_data_location;
  logic                                                  dma_wpath_reserve_valid;
  logic                                                  wpath_dma_reserve_ready;
  logic              [             4:0]                  dma_wpath_reserve_beats;
  logic              [WRING_SLOT_W-1:0]                  wpath_dma_reserve_slot;
  logic                                                  dma_wpath_write_valid;
  logic              [WRING_SLOT_W-1:0]                  dma_wpath_write_slot;
  logic              [  AXI_DATA_W-1:0]                  dma_wpath_write_data;

  // Feeders
  logic              [          NF-1:0]                  feeder_gbuf_valid;
  logic              [          NF-1:0]                  gbuf_feeder_ready;
  hn_gb_req_t        [          NF-1:0]                  feeder_gbuf_req;
  logic              [          NF-1:0]                  gbuf_feeder_rsp_valid;
  logic              [          NF-1:0][     WORD_W-1:0] gbuf_feeder_rsp_data;
  logic              [          NF-1:0]                  gbuf_feeder_rsp_error;
  hn_gb_location_t   [          NF-1:0]                  gbuf_feeder_rsp_location;
  logic              [          NF-1:0]                  feeder_mesh_valid;
  logic              [          NF-1:0]                  mesh_feeder_ready;
  hn_flit_t          [          NF-1:0]                  feeder_mesh_flit;

  // Weight path into the weight network
  logic                                                  wpath_mesh_valid;
  logic                                                  mesh_wpath_ready;
  hn_flit_t                                              wpath_mesh_flit;

  // Activation network
  logic              [    MESH_DIM-1:0]                  act_mesh_west_valid;
  logic              [    MESH_DIM-1:0]                  act_mesh_west_ready;
  hn_flit_t          [    MESH_DIM-1:0]                  act_mesh_west_flit;
  logic              [    MESH_DIM-1:0]                  act_mesh_east_valid;
  logic              [    MESH_DIM-1:0]                  act_mesh_east_ready;
  hn_flit_t          [    MESH_DIM-1:0]                  act_mesh_east_flit;
  logic              [          NC-1:0][            1:0] act_mesh_local_valid;
  logic              [          NC-1:0][            1:0] act_mesh_local_ready;
  hn_flit_t          [          NC-1:0][            1:0] act_mesh_local_flit;

  // Weight network; only the west input of router (0,0) has a source
  logic              [    MESH_DIM-1:0]                  weight_mesh_west_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [    MESH_DIM-1:0]                  weight_mesh_west_ready;
  hn_flit_t          [    MESH_DIM-1:0]                  weight_mesh_west_flit;
  logic              [    MESH_DIM-1:0]                  weight_mesh_east_valid;
  logic              [    MESH_DIM-1:0]                  weight_mesh_east_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  hn_flit_t          [    MESH_DIM-1:0]                  weight_mesh_east_flit;
  logic              [          NC-1:0][            0:0] weight_mesh_local_valid;
  logic              [          NC-1:0][            0:0] weight_mesh_local_ready;
  hn_flit_t          [          NC-1:0][            0:0] weight_mesh_local_flit;

  // Cluster boundary, seen from the ungated side
  logic              [          NC-1:0]                  power_cluster_clk;
  logic              [          NC-1:0]                  power_cluster_clk_on;
  logic              [          NC-1:0]                  cluster_power_busy;
  logic              [          NC-1:0]                  port_power_waiting;
  logic              [          NC-1:0]                  cmd_cluster_used;
  logic              [          NC-1:0][MAC_COUNT_W-1:0] cluster_regs_mac_lanes;
  logic              [          NC-1:0]                  cluster_post_valid;
  logic              [          NC-1:0]                  post_cluster_ready;
  hn_psum_pair_t     [          NC-1:0]                  cluster_post_psum;
  logic              [          NC-1:0]                  chain_in_valid;
  logic              [          NC-1:0]                  chain_in_ready;
  hn_psum_pair_t     [          NC-1:0]                  chain_in_psum;
  logic              [          NC-1:0]                  cluster_psum_spill_valid;
  logic              [          NC-1:0]                  psum_cluster_spill_ready;
  hn_psum_pair_t     [          NC-1:0]                  cluster_psum_spill;
  logic              [          NC-1:0]                  psum_cluster_reload_valid;
  logic              [          NC-1:0]                  cluster_psum_reload_ready;
  hn_psum_pair_t     [          NC-1:0]                  psum_cluster_reload;
  logic              [MAX_CLUSTERS-1:0]                  power_regs_cluster_on;
  logic              [    GB_BANKS-1:0]                  power_regs_bank_awake;

  // Psum spill and reload buffer ports
  logic              [    MESH_DIM-1:0]                  spill_gbuf_valid;
  logic              [    MESH_DIM-1:0]                  gbuf_spill_ready;
  hn_gb_req_t        [    MESH_DIM-1:0]                  spill_gbuf_req;
  logic              [    MESH_DIM-1:0]                  reload_gbuf_valid;
  logic              [    MESH_DIM-1:0]                  gbuf_reload_ready;
  hn_gb_req_t        [    MESH_DIM-1:0]                  reload_gbuf_req;
  logic              [    MESH_DIM-1:0]                  gbuf_reload_rsp_valid;
  logic              [    MESH_DIM-1:0][     WORD_W-1:0] gbuf_reload_rsp_data;
  logic              [    MESH_DIM-1:0]                  gbuf_reload_rsp_error;
  hn_gb_location_t   [    MESH_DIM-1:0]                  gbuf_reload_rsp_location;

  // Post-processing buffer ports
  logic              [    MESH_DIM-1:0]                  post_gbuf_write_valid;
  logic              [    MESH_DIM-1:0]                  gbuf_post_write_ready;
  hn_gb_req_t        [    MESH_DIM-1:0]                  post_gbuf_write_req;
  logic              [    MESH_DIM-1:0]                  post_gbuf_read_valid;
  logic              [    MESH_DIM-1:0]                  gbuf_post_read_ready;
  hn_gb_req_t        [    MESH_DIM-1:0]                  post_gbuf_read_req;
  logic              [    MESH_DIM-1:0]                  gbuf_post_rsp_valid;
  logic              [    MESH_DIM-1:0][     WORD_W-1:0] gbuf_post_rsp_data;
  logic              [    MESH_DIM-1:0]                  gbuf_post_rsp_error;
  hn_gb_location_t   [    MESH_DIM-1:0]                  gbuf_post_rsp_location;

  // Registers
  hn_regs #(
      .MESH_DIM(MESH_DIM)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awprot              (s_axil_awprot),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arprot              (s_axil_arprot),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .regs_cmd_ring_cfg          (regs_cmd_ring_cfg),
      .regs_cmd_doorbell_valid    (regs_cmd_doorbell_valid),
      .regs_cmd_doorbell_tail     (regs_cmd_doorbell_tail),
      .regs_cmd_abort             (regs_cmd_abort),
      .regs_cmd_clear_overflow    (regs_cmd_clear_overflow),
      .regs_cmd_clear_record_error(regs_cmd_clear_record_error),
      .cmd_regs_status            (cmd_regs_status),
      .cmd_regs_irq_event         (cmd_regs_irq_event),
      .cmd_regs_layer_active      (cmd_regs_layer_active),
      .cmd_regs_flush             (cmd_flush),
      .cluster_regs_mac_lanes     (cluster_regs_mac_lanes),
      .gbuf_regs_access_count     (gbuf_regs_access_count),
      .gbuf_regs_ecc_event        (gbuf_regs_ecc_event),
      .gbuf_regs_clearing         (gbuf_regs_clearing),
      .gbuf_regs_inject_taken     (gbuf_regs_inject_taken),
      .regs_gbuf_ecc_enable       (regs_gbuf_ecc_enable),
      .regs_gbuf_inject_valid     (regs_gbuf_inject_valid),
      .regs_gbuf_inject           (regs_gbuf_inject),
      .power_regs_cluster_on      (power_regs_cluster_on),
      .power_regs_bank_awake      (power_regs_bank_awake),
      .irq                        (irq)
  );

  // Command processor
  hn_cmd #(
      .MESH_DIM(MESH_DIM)
  ) u_cmd (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .regs_cmd_ring_cfg          (regs_cmd_ring_cfg),
      .regs_cmd_doorbell_valid    (regs_cmd_doorbell_valid),
      .regs_cmd_doorbell_tail     (regs_cmd_doorbell_tail),
      .regs_cmd_abort             (regs_cmd_abort),
      .regs_cmd_clear_overflow    (regs_cmd_clear_overflow),
      .regs_cmd_clear_record_error(regs_cmd_clear_record_error),
      .cmd_regs_status            (cmd_regs_status),
      .cmd_regs_irq_event         (cmd_regs_irq_event),
      .cmd_regs_layer_active      (cmd_regs_layer_active),
      .cmd_dma_read_valid         (cmd_dma_read_valid),
      .dma_cmd_read_ready         (dma_cmd_read_ready),
      .cmd_dma_read_cmd           (cmd_dma_read_cmd),
      .cmd_dma_write_valid        (cmd_dma_write_valid),
      .dma_cmd_write_ready        (dma_cmd_write_ready),
      .cmd_dma_write_cmd          (cmd_dma_write_cmd),
      .dma_cmd_read_done_valid    (dma_cmd_read_done_valid),
      .dma_cmd_read_done          (dma_cmd_read_done),
      .dma_cmd_write_done_valid   (dma_cmd_write_done_valid),
      .dma_cmd_write_done         (dma_cmd_write_done),
      .dma_cmd_desc_valid         (dma_cmd_desc_valid),
      .dma_cmd_desc_beat          (dma_cmd_desc_beat),
      .dma_cmd_sem_valid          (dma_cmd_sem_valid),
      .dma_cmd_sem_value          (dma_cmd_sem_value),
      .cmd_dma_cancel_valid       (cmd_dma_cancel_valid),
      .cmd_dma_cancel_seq         (cmd_dma_cancel_seq),
      .dma_cmd_idle               (dma_cmd_idle),
      .cmd_cluster_cfg_valid      (cmd_cluster_cfg_valid),
      .cluster_cmd_cfg_ready      (cluster_cmd_cfg_ready),
      .cmd_cluster_cfg            (cmd_cluster_cfg),
      .cmd_act_mesh_cfg_valid     (cmd_act_mesh_cfg_valid),
      .act_mesh_cmd_cfg_ready     (act_mesh_cmd_cfg_ready),
      .cmd_act_mesh_cfg           (cmd_act_mesh_cfg),
      .cmd_weight_mesh_cfg_valid  (cmd_weight_mesh_cfg_valid),
      .weight_mesh_cmd_cfg_ready  (weight_mesh_cmd_cfg_ready),
      .cmd_weight_mesh_cfg        (cmd_weight_mesh_cfg),
      .cmd_feeder_cfg_valid       (cmd_feeder_cfg_valid),
      .feeder_cmd_cfg_ready       (feeder_cmd_cfg_ready),
      .cmd_feeder_cfg             (cmd_feeder_cfg),
      .cmd_wpath_cfg_valid        (cmd_wpath_cfg_valid),
      .wpath_cmd_cfg_ready        (wpath_cmd_cfg_ready),
      .cmd_wpath_cfg              (cmd_wpath_cfg),
      .cmd_post_cfg_valid         (cmd_post_cfg_valid),
      .post_cmd_cfg_ready         (post_cmd_cfg_ready),
      .cmd_post_cfg               (cmd_post_cfg),
      .cmd_psum_cfg_valid         (cmd_psum_cfg_valid),
      .psum_cmd_cfg_ready         (psum_cmd_cfg_ready),
      .cmd_psum_cfg               (cmd_psum_cfg),
      .feeder_cmd_done            (feeder_cmd_done),
      .wpath_cmd_done             (wpath_cmd_done),
      .post_cmd_done              (post_cmd_done),
      .psum_cmd_done              (psum_cmd_done),
      .feeder_cmd_ecc_valid       (feeder_cmd_ecc_valid),
      .feeder_cmd_ecc             (feeder_cmd_ecc),
      .psum_cmd_ecc_valid         (psum_cmd_ecc_valid),
      .psum_cmd_ecc               (psum_cmd_ecc),
      .post_cmd_ecc_valid         (post_cmd_ecc_valid),
      .post_cmd_ecc               (post_cmd_ecc),
      .cmd_sources_stop           (cmd_sources_stop),
      .cmd_flush                  (cmd_flush),
      .cmd_flush_next             (cmd_flush_next),
      .cmd_power_cluster_hold     (cmd_power_cluster_hold),
      .cmd_power_bank_hold        (cmd_power_bank_hold),
      .cmd_power_wake             (cmd_power_wake)
  );

  // DMA
  hn_dma u_dma (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_awready              (m_axi_awready),
      .m_axi_awid                 (m_axi_awid),
      .m_axi_awaddr               (m_axi_awaddr),
      .m_axi_awlen                (m_axi_awlen),
      .m_axi_awsize               (m_axi_awsize),
      .m_axi_awburst              (m_axi_awburst),
      .m_axi_awlock               (m_axi_awlock),
      .m_axi_awcache              (m_axi_awcache),
      .m_axi_awprot               (m_axi_awprot),
      .m_axi_awqos                (m_axi_awqos),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .m_axi_bvalid               (m_axi_bvalid),
      .m_axi_bready               (m_axi_bready),
      .m_axi_bid                  (m_axi_bid),
      .m_axi_bresp                (m_axi_bresp),
      .m_axi_arvalid              (m_axi_arvalid),
      .m_axi_arready              (m_axi_arready),
      .m_axi_arid                 (m_axi_arid),
      .m_axi_araddr               (m_axi_araddr),
      .m_axi_arlen                (m_axi_arlen),
      .m_axi_arsize               (m_axi_arsize),
      .m_axi_arburst              (m_axi_arburst),
      .m_axi_arlock               (m_axi_arlock),
      .m_axi_arcache              (m_axi_arcache),
      .m_axi_arprot               (m_axi_arprot),
      .m_axi_arqos                (m_axi_arqos),
      .m_axi_rvalid               (m_axi_rvalid),
      .m_axi_rready               (m_axi_rready),
      .m_axi_rid                  (m_axi_rid),
      .m_axi_rdata                (m_axi_rdata),
      .m_axi_rresp                (m_axi_rresp),
      .m_axi_rlast                (m_axi_rlast),
      .cmd_dma_read_valid         (cmd_dma_read_valid),
      .dma_cmd_read_ready         (dma_cmd_read_ready),
      .cmd_dma_read_cmd           (cmd_dma_read_cmd),
      .cmd_dma_write_valid        (cmd_dma_write_valid),
      .dma_cmd_write_ready        (dma_cmd_write_ready),
      .cmd_dma_write_cmd          (cmd_dma_write_cmd),
      .dma_cmd_read_done_valid    (dma_cmd_read_done_valid),
      .dma_cmd_read_done          (dma_cmd_read_done),
      .dma_cmd_write_done_valid   (dma_cmd_write_done_valid),
      .dma_cmd_write_done         (dma_cmd_write_done),
      .dma_cmd_desc_valid         (dma_cmd_desc_valid),
      .dma_cmd_desc_beat          (dma_cmd_desc_beat),
      .dma_cmd_sem_valid          (dma_cmd_sem_valid),
      .dma_cmd_sem_value          (dma_cmd_sem_value),
      .cmd_dma_cancel_valid       (cmd_dma_cancel_valid),
      .cmd_dma_cancel_seq         (cmd_dma_cancel_seq),
      .dma_cmd_idle               (dma_cmd_idle),
      .dma_gbuf_write_valid       (dma_gbuf_write_valid),
      .gbuf_dma_write_ready       (gbuf_dma_write_ready),
      .dma_gbuf_write_req         (dma_gbuf_write_req),
      .dma_gbuf_read_valid        (dma_gbuf_read_valid),
      .gbuf_dma_read_ready        (gbuf_dma_read_ready),
      .dma_gbuf_read_req          (dma_gbuf_read_req),
      .gbuf_dma_read_data_valid   (gbuf_dma_read_data_valid),
      .gbuf_dma_read_data         (gbuf_dma_read_data),
      .gbuf_dma_read_data_error   (gbuf_dma_read_data_error),
      .gbuf_dma_read_data_location(gbuf_dma_read_data_location),
      .dma_wpath_reserve_valid    (dma_wpath_reserve_valid),
      .wpath_dma_reserve_ready    (wpath_dma_reserve_ready),
      .dma_wpath_reserve_beats    (dma_wpath_reserve_beats),
      .wpath_dma_reserve_slot     (wpath_dma_reserve_slot),
      .dma_wpath_write_valid      (dma_wpath_write_valid),
      .dma_wpath_write_slot       (dma_wpath_write_slot),
      .dma_wpath_write_data       (dma_wpath_write_data)
  );

  // Buffer port map
  always_comb begin
    gbuf_port_req_valid = '0;
    gbuf_port_req       = '0;

    // Load writes and store reads
    for (int lane = 0; lane < 2; lane++) begin
      gbuf_port_req_valid[GB_PORT_DMA_WRITE0+lane] = dma_gbuf_write_valid[lane];
      gbuf_port_req[GB_PORT_DMA_WRITE0+lane]       = dma_gbuf_write_req[lane];
      gbuf_port_req_valid[GB_PORT_DMA_READ0+lane]  = dma_gbuf_read_valid[lane];
      gbuf_port_req[GB_PORT_DMA_READ0+lane]        = dma_gbuf_read_req[lane];
    end

    // Feeders
    for (int feeder = 0; feeder < NF; feeder++) begin
      gbuf_port_req_valid[gb_port_feeder(MESH_DIM, feeder)] = feeder_gbuf_valid[feeder];
      gbuf_port_req[gb_port_feeder(MESH_DIM, feeder)]       = feeder_gbuf_req[feeder];
    end

    // Psum spill writers and reload readers
    for (int row = 0; row < MESH_DIM; row++) begin
      gbuf_port_req_valid[gb_port_spill(row)]            = spill_gbuf_valid[row];
      gbuf_port_req[gb_port_spill(row)]                  = spill_gbuf_req[row];
      gbuf_port_req_valid[gb_port_reload(MESH_DIM, row)] = reload_gbuf_valid[row];
      gbuf_port_req[gb_port_reload(MESH_DIM, row)]       = reload_gbuf_req[row];
    end

    // Post-processing groups
    for (int group = 0; group < MESH_DIM; group++) begin
      gbuf_port_req_valid[gb_port_post_write(MESH_DIM, group)] = post_gbuf_write_valid[group];
      gbuf_port_req[gb_port_post_write(MESH_DIM, group)]       = post_gbuf_write_req[group];
      gbuf_port_req_valid[gb_port_post_read(MESH_DIM, group)]  = post_gbuf_read_valid[group];
      gbuf_port_req[gb_port_post_read(MESH_DIM, group)]        = post_gbuf_read_req[group];
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      gbuf_dma_write_ready[lane]        = gbuf_port_req_ready[GB_PORT_DMA_WRITE0+lane];
      gbuf_dma_read_ready[lane]         = gbuf_port_req_ready[GB_PORT_DMA_READ0+lane];
      gbuf_dma_read_data_valid[lane]    = gbuf_port_rsp_valid[GB_PORT_DMA_READ0+lane];
      gbuf_dma_read_data[lane]          = gbuf_port_rsp_data[GB_PORT_DMA_READ0+lane];
      gbuf_dma_read_data_error[lane]    = gbuf_port_rsp_error[GB_PORT_DMA_READ0+lane];
      gbuf_dma_read_data_location[lane] = gbuf_port_rsp_location[GB_PORT_DMA_READ0+lane];
    end
    for (int feeder = 0; feeder < NF; feeder++) begin
      gbuf_feeder_ready[feeder]        = gbuf_port_req_ready[gb_port_feeder(MESH_DIM, feeder)];
      gbuf_feeder_rsp_valid[feeder]    = gbuf_port_rsp_valid[gb_port_feeder(MESH_DIM, feeder)];
      gbuf_feeder_rsp_data[feeder]     = gbuf_port_rsp_data[gb_port_feeder(MESH_DIM, feeder)];
      gbuf_feeder_rsp_error[feeder]    = gbuf_port_rsp_error[gb_port_feeder(MESH_DIM, feeder)];
      gbuf_feeder_rsp_location[feeder] = gbuf_port_rsp_location[gb_port_feeder(MESH_DIM, feeder)];
    end
    for (int row = 0; row < MESH_DIM; row++) begin
      gbuf_spill_ready[row]         = gbuf_port_req_ready[gb_port_spill(row)];
      gbuf_reload_ready[row]        = gbuf_port_req_ready[gb_port_reload(MESH_DIM, row)];
      gbuf_reload_rsp_valid[row]    = gbuf_port_rsp_valid[gb_port_reload(MESH_DIM, row)];
      gbuf_reload_rsp_data[row]     = gbuf_port_rsp_data[gb_port_reload(MESH_DIM, row)];
      gbuf_reload_rsp_error[row]    = gbuf_port_rsp_error[gb_port_reload(MESH_DIM, row)];
      gbuf_reload_rsp_location[row] = gbuf_port_rsp_location[gb_port_reload(MESH_DIM, row)];
    end
    for (int group = 0; group < MESH_DIM; group++) begin
      gbuf_post_write_ready[group] = gbuf_port_req_ready[gb_port_post_write(MESH_DIM, group)];
      gbuf_post_read_ready[group]  = gbuf_port_req_ready[gb_port_post_read(MESH_DIM, group)];
      gbuf_post_rsp_valid[group]   = gbuf_port_rsp_valid[gb_port_post_read(MESH_DIM, group)];
      gbuf_post_rsp_data[group]    = gbuf_port_rsp_data[gb_port_post_read(MESH_DIM, group)];
      gbuf_post_rsp_error[group]   = gbuf_port_rsp_error[gb_port_post_read(MESH_DIM, group)];
      gbuf_post_rsp_location[group] = gbuf_port_rsp_location[gb_port_post_read(MESH_DIM, group)];
    end
  end

  // Global buffer
  hn_gbuf #(
      .PORTS(NP)
  ) u_gbuf (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .port_req_valid        (gbuf_port_req_valid),
      .port_req_ready        (gbuf_port_req_ready),
      .port_req              (gbuf_port_req),
      .port_rsp_valid        (gbuf_port_rsp_valid),
      .port_rsp_data         (gbuf_port_rsp_data),
      .port_rsp_error        (gbuf_port_rsp_error),
      .port_rsp_location     (gbuf_port_rsp_location),
      .regs_gbuf_ecc_enable  (regs_gbuf_ecc_enable),
      .regs_gbuf_inject_valid(regs_gbuf_inject_valid),
      .regs_gbuf_inject      (regs_gbuf_inject),
      .gbuf_regs_inject_taken(gbuf_regs_inject_taken),
      .gbuf_regs_ecc_event   (gbuf_regs_ecc_event),
      .gbuf_regs_clearing    (gbuf_regs_clearing),
      .power_gbuf_sleep_req  (power_gbuf_sleep_req),
      .gbuf_power_awake      (gbuf_power_awake),
      .gbuf_power_bank_demand(gbuf_power_bank_demand),
      .gbuf_regs_access_count(gbuf_regs_access_count)
  );

  // Weight staging ring and parser
  hn_wpath u_wpath (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .cmd_wpath_cfg_valid    (cmd_wpath_cfg_valid),
      .wpath_cmd_cfg_ready    (wpath_cmd_cfg_ready),
      .cmd_wpath_cfg          (cmd_wpath_cfg),
      .dma_wpath_reserve_valid(dma_wpath_reserve_valid),
      .wpath_dma_reserve_ready(wpath_dma_reserve_ready),
      .dma_wpath_reserve_beats(dma_wpath_reserve_beats),
      .wpath_dma_reserve_slot (wpath_dma_reserve_slot),
      .dma_wpath_write_valid  (dma_wpath_write_valid),
      .dma_wpath_write_slot   (dma_wpath_write_slot),
      .dma_wpath_write_data   (dma_wpath_write_data),
      .wpath_mesh_valid       (wpath_mesh_valid),
      .mesh_wpath_ready       (mesh_wpath_ready),
      .wpath_mesh_flit        (wpath_mesh_flit),
      .wpath_cmd_done         (wpath_cmd_done),
      .cmd_sources_stop       (cmd_sources_stop),
      .cmd_flush              (cmd_flush)
  );

  // Activation feeders
  hn_feeders #(
      .MESH_DIM(MESH_DIM)
  ) u_feeders (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .cmd_feeder_cfg_valid    (cmd_feeder_cfg_valid),
      .feeder_cmd_cfg_ready    (feeder_cmd_cfg_ready),
      .cmd_feeder_cfg          (cmd_feeder_cfg),
      .feeder_cmd_done         (feeder_cmd_done),
      .feeder_gbuf_valid       (feeder_gbuf_valid),
      .gbuf_feeder_ready       (gbuf_feeder_ready),
      .feeder_gbuf_req         (feeder_gbuf_req),
      .gbuf_feeder_rsp_valid   (gbuf_feeder_rsp_valid),
      .gbuf_feeder_rsp_error   (gbuf_feeder_rsp_error),
      .gbuf_feeder_rsp_location(gbuf_feeder_rsp_location),
      .feeder_cmd_ecc_valid    (feeder_cmd_ecc_valid),
      .feeder_cmd_ecc          (feeder_cmd_ecc),
      .gbuf_feeder_rsp_data    (gbuf_feeder_rsp_data),
      .feeder_mesh_valid       (feeder_mesh_valid),
      .mesh_feeder_ready       (mesh_feeder_ready),
      .feeder_mesh_flit        (feeder_mesh_flit),
      .cmd_sources_stop        (cmd_sources_stop),
      .cmd_flush               (cmd_flush),
      .cmd_flush_next          (cmd_flush_next)
  );

  // Feeders at the mesh edges
  always_comb begin
    for (int row = 0; row < MESH_DIM; row++) begin
      act_mesh_west_valid[row]        = feeder_mesh_valid[row];
      act_mesh_west_flit[row]         = feeder_mesh_flit[row];
      act_mesh_east_valid[row]        = feeder_mesh_valid[MESH_DIM+row];
      act_mesh_east_flit[row]         = feeder_mesh_flit[MESH_DIM+row];
      mesh_feeder_ready[row]          = act_mesh_west_ready[row];
      mesh_feeder_ready[MESH_DIM+row] = act_mesh_east_ready[row];
    end
  end

  // Activation network
  hn_mesh #(
      .MESH_DIM   (MESH_DIM),
      .LOCAL_PORTS(2)
  ) u_act_mesh (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .cfg_valid  (cmd_act_mesh_cfg_valid),
      .cfg_ready  (act_mesh_cmd_cfg_ready),
      .cfg        (cmd_act_mesh_cfg),
      .west_valid (act_mesh_west_valid),
      .west_ready (act_mesh_west_ready),
      .west_flit  (act_mesh_west_flit),
      .east_valid (act_mesh_east_valid),
      .east_ready (act_mesh_east_ready),
      .east_flit  (act_mesh_east_flit),
      .local_valid(act_mesh_local_valid),
      .local_ready(act_mesh_local_ready),
      .local_flit (act_mesh_local_flit),
      .flush      (cmd_flush)
  );

  // Weight source at router (0,0) west
  always_comb begin
    weight_mesh_west_valid    = '0;
    weight_mesh_west_flit     = '0;
    weight_mesh_east_valid    = '0;
    weight_mesh_east_flit     = '0;
    weight_mesh_west_valid[0] = wpath_mesh_valid;
    weight_mesh_west_flit[0]  = wpath_mesh_flit;
    mesh_wpath_ready          = weight_mesh_west_ready[0];
  end

  // Weight network
  hn_mesh #(
      .MESH_DIM   (MESH_DIM),
      .LOCAL_PORTS(1)
  ) u_weight_mesh (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .cfg_valid  (cmd_weight_mesh_cfg_valid),
      .cfg_ready  (weight_mesh_cmd_cfg_ready),
      .cfg        (cmd_weight_mesh_cfg),
      .west_valid (weight_mesh_west_valid),
      .west_ready (weight_mesh_west_ready),
      .west_flit  (weight_mesh_west_flit),
      .east_valid (weight_mesh_east_valid),
      .east_ready (weight_mesh_east_ready),
      .east_flit  (weight_mesh_east_flit),
      .local_valid(weight_mesh_local_valid),
      .local_ready(weight_mesh_local_ready),
      .local_flit (weight_mesh_local_flit),
      .flush      (cmd_flush)
  );

  // Clusters used by the offered layer, read from the offered configuration, which holds while
  // any cluster's offer is pending
  always_comb begin
    for (int cluster = 0; cluster < NC; cluster++) begin
      cmd_cluster_used[cluster] = cmd_cluster_cfg[cluster].mapping.cluster_enable[
          (cluster/MESH_DIM)*MAX_MESH_DIM+cluster%MESH_DIM];
    end
  end

  // Clusters
  for (genvar cluster = 0; cluster < NC; cluster++) begin : g_cluster
    localparam int ROW = cluster / MESH_DIM;

    logic                            clk_on;
    logic                            cfg_ready;
    logic          [            1:0] act_ready;
    logic                            weight_ready;
    logic                            chain_ready;
    logic                            post_valid;
    logic                            chain_out_valid;
    logic                            chain_out_ready;

    logic                            reload_ready;
    logic                            spill_valid;

    // The bottom row has no chain below
    /* verilator lint_off UNUSEDSIGNAL */
    hn_psum_pair_t                   chain_out;
    /* verilator lint_on UNUSEDSIGNAL */
    logic          [MAC_COUNT_W-1:0] mac_lanes;
    logic                            busy;

    assign clk_on = power_cluster_clk_on[cluster];

    // Offer a layer only to the clusters it uses. A left-out cluster keeps its clock gated, and
    // its switch ports follow the published layers in order, so it takes the next layer that
    // uses it whatever its parity.
    logic cfg_offer;
    logic cfg_skip;

    assign cfg_offer = cmd_cluster_cfg_valid[cluster] & cmd_cluster_used[cluster];
    assign cfg_skip  = cmd_cluster_cfg_valid[cluster] & ~cmd_cluster_used[cluster];

    hn_cluster u_cluster (
        .clk            (power_cluster_clk[cluster]),
        .rst_n          (rst_n_sync),
        .cfg_valid      (cfg_offer & clk_on),
        .cfg_ready      (cfg_ready),
        .cfg            (cmd_cluster_cfg[cluster]),
        .act_valid      (act_mesh_local_valid[cluster] & {2{clk_on}}),
        .act_ready      (act_ready),
        .act_flit       (act_mesh_local_flit[cluster]),
        .weight_valid   (weight_mesh_local_valid[cluster][0] & clk_on),
        .weight_ready   (weight_ready),
        .weight_flit    (weight_mesh_local_flit[cluster][0]),
        .chain_in_valid (chain_in_valid[cluster] & clk_on),
        .chain_in_ready (chain_ready),
        .chain_in       (chain_in_psum[cluster]),
        .reload_valid   (psum_cluster_reload_valid[cluster] & clk_on),
        .reload_ready   (reload_ready),
        .reload         (psum_cluster_reload[cluster]),
        .post_valid     (post_valid),
        .post_ready     (post_cluster_ready[cluster] & clk_on),
        .post           (cluster_post_psum[cluster]),
        .chain_out_valid(chain_out_valid),
        .chain_out_ready(chain_out_ready & clk_on),
        .chain_out      (chain_out),
        .spill_valid    (spill_valid),
        .spill_ready    (psum_cluster_spill_ready[cluster] & clk_on),
        .spill          (cluster_psum_spill[cluster]),
        .mac_lanes      (mac_lanes),
        .busy           (busy),
        .flush          (cmd_flush)
    );

    // Qualify the boundary with the clock enable. A left-out cluster answers only a pending
    // offer, because the configuration it is read from is not reset.
    assign cluster_cmd_cfg_ready[cluster] = cfg_skip | (cfg_ready & clk_on);
    assign act_mesh_local_ready[cluster] = act_ready & {2{clk_on}};
    assign weight_mesh_local_ready[cluster][0] = weight_ready & clk_on;
    assign chain_in_ready[cluster] = chain_ready & clk_on;
    assign cluster_post_valid[cluster] = post_valid & clk_on;
    assign cluster_psum_spill_valid[cluster] = spill_valid & clk_on;
    assign cluster_psum_reload_ready[cluster] = reload_ready & clk_on;
    assign cluster_regs_mac_lanes[cluster] = clk_on ? mac_lanes : '0;
    assign cluster_power_busy[cluster] = busy & clk_on;
    assign port_power_waiting[cluster] = (|act_mesh_local_valid[cluster]) | weight_mesh_local_valid[cluster][0]
        | chain_in_valid[cluster] | psum_cluster_reload_valid[cluster] | post_valid
        | chain_out_valid | spill_valid;

    // Chain to the cluster below
    if (ROW + 1 < MESH_DIM) begin : g_chain_down
      assign chain_in_valid[cluster+MESH_DIM] = chain_out_valid & clk_on;
      assign chain_in_psum[cluster+MESH_DIM]  = chain_out;
      assign chain_out_ready                  = chain_in_ready[cluster+MESH_DIM];
    end else begin : g_chain_end
      assign chain_out_ready = 1'b0;
    end

    if (ROW == 0) begin : g_chain_top
      assign chain_in_valid[cluster] = 1'b0;
      assign chain_in_psum[cluster]  = '0;
    end
  end

  // Post-processing
  hn_post #(
      .MESH_DIM(MESH_DIM)
  ) u_post (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .cmd_post_cfg_valid    (cmd_post_cfg_valid),
      .post_cmd_cfg_ready    (post_cmd_cfg_ready),
      .cmd_post_cfg          (cmd_post_cfg),
      .cluster_post_valid    (cluster_post_valid),
      .post_cluster_ready    (post_cluster_ready),
      .cluster_post_psum     (cluster_post_psum),
      .post_gbuf_write_valid (post_gbuf_write_valid),
      .gbuf_post_write_ready (gbuf_post_write_ready),
      .post_gbuf_write_req   (post_gbuf_write_req),
      .post_gbuf_read_valid  (post_gbuf_read_valid),
      .gbuf_post_read_ready  (gbuf_post_read_ready),
      .post_gbuf_read_req    (post_gbuf_read_req),
      .gbuf_post_rsp_valid   (gbuf_post_rsp_valid),
      .gbuf_post_rsp_data    (gbuf_post_rsp_data),
      .gbuf_post_rsp_error   (gbuf_post_rsp_error),
      .gbuf_post_rsp_location(gbuf_post_rsp_location),
      .post_cmd_ecc_valid    (post_cmd_ecc_valid),
      .post_cmd_ecc          (post_cmd_ecc),
      .post_cmd_done         (post_cmd_done),
      .cmd_flush             (cmd_flush),
      .cmd_flush_next        (cmd_flush_next)
  );

  // Psum spill and reload
  hn_psum #(
      .MESH_DIM(MESH_DIM)
  ) u_psum (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .cmd_flush                (cmd_flush),
      .cmd_psum_cfg_valid       (cmd_psum_cfg_valid),
      .psum_cmd_cfg_ready       (psum_cmd_cfg_ready),
      .cmd_psum_cfg             (cmd_psum_cfg),
      .psum_cmd_done            (psum_cmd_done),
      .cluster_psum_spill_valid (cluster_psum_spill_valid),
      .psum_cluster_spill_ready (psum_cluster_spill_ready),
      .cluster_psum_spill       (cluster_psum_spill),
      .psum_cluster_reload_valid(psum_cluster_reload_valid),
      .cluster_psum_reload_ready(cluster_psum_reload_ready),
      .psum_cluster_reload      (psum_cluster_reload),
      .spill_gbuf_valid         (spill_gbuf_valid),
      .gbuf_spill_ready         (gbuf_spill_ready),
      .spill_gbuf_req           (spill_gbuf_req),
      .reload_gbuf_valid        (reload_gbuf_valid),
      .gbuf_reload_ready        (gbuf_reload_ready),
      .reload_gbuf_req          (reload_gbuf_req),
      .gbuf_reload_rsp_valid    (gbuf_reload_rsp_valid),
      .gbuf_reload_rsp_data     (gbuf_reload_rsp_data),
      .gbuf_reload_rsp_error    (gbuf_reload_rsp_error),
      .gbuf_reload_rsp_location (gbuf_reload_rsp_location),
      .psum_cmd_ecc_valid       (psum_cmd_ecc_valid),
      .psum_cmd_ecc             (psum_cmd_ecc)
  );

  // Power manager
  hn_power #(
      .MESH_DIM(MESH_DIM)
  ) u_power (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .cmd_power_cluster_hold (cmd_power_cluster_hold),
      .cluster_power_busy     (cluster_power_busy),
      .port_power_waiting     (port_power_waiting),
      .cmd_power_cluster_offer(cmd_cluster_cfg_valid),
      .cmd_power_cluster_used (cmd_cluster_used),
      .cmd_power_wake         (cmd_power_wake),
      .cmd_flush              (cmd_flush),
      .power_cluster_clk      (power_cluster_clk),
      .power_cluster_clk_on   (power_cluster_clk_on),
      .cmd_power_bank_hold    (cmd_power_bank_hold),
      .gbuf_power_bank_demand (gbuf_power_bank_demand),
      .power_gbuf_sleep_req   (power_gbuf_sleep_req),
      .gbuf_power_awake       (gbuf_power_awake),
      .power_regs_cluster_on  (power_regs_cluster_on),
      .power_regs_bank_awake  (power_regs_bank_awake)
  );

endmodule
