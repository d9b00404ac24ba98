// DMA engine

module hn_dma
  import hn_pkg::*;
  import hn_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Command processor
    input  logic                     cmd_dma_read_valid,
    output logic                     dma_cmd_read_ready,
    input  hn_dma_read_cmd_t         cmd_dma_read_cmd,
    input  logic                     cmd_dma_write_valid,
    output logic                     dma_cmd_write_ready,
    input  hn_dma_write_cmd_t        cmd_dma_write_cmd,
    output logic                     dma_cmd_read_done_valid,
    output hn_dma_rsp_t              dma_cmd_read_done,
    output logic                     dma_cmd_write_done_valid,
    output hn_dma_rsp_t              dma_cmd_write_done,
    output logic                     dma_cmd_desc_valid,
    output hn_desc_beat_t            dma_cmd_desc_beat,
    output logic                     dma_cmd_sem_valid,
    output logic              [31:0] dma_cmd_sem_value,
    input  logic                     cmd_dma_cancel_valid,
    input  hn_seq_t                  cmd_dma_cancel_seq,
    output logic                     dma_cmd_idle,

    // Buffer ports
    output logic            [1:0]             dma_gbuf_write_valid,
    input  logic            [1:0]             gbuf_dma_write_ready,
    output hn_gb_req_t      [1:0]             dma_gbuf_write_req,
    output logic            [1:0]             dma_gbuf_read_valid,
    input  logic            [1:0]             gbuf_dma_read_ready,
    output hn_gb_req_t      [1:0]             dma_gbuf_read_req,
    input  logic            [1:0]             gbuf_dma_read_data_valid,
    input  logic            [1:0][WORD_W-1:0] gbuf_dma_read_data,
    input  logic            [1:0]             gbuf_dma_read_data_error,
    input  hn_gb_location_t [1:0]             gbuf_dma_read_data_location,

    // Weight ring
    output logic                    dma_wpath_reserve_valid,
    input  logic                    wpath_dma_reserve_ready,
    output logic [             4:0] dma_wpath_reserve_beats,
    input  logic [WRING_SLOT_W-1:0] wpath_dma_reserve_slot,
    output logic                    dma_wpath_write_valid,
    output logic [WRING_SLOT_W-1:0] dma_wpath_write_slot,
    output logic [  AXI_DATA_W-1:0] dma_wpath_write_data
);

  logic                                             land_beat_valid;
  logic                                             land_beat_pending;
  logic                                             land_beat_ready;
  hn_dma_land_op_t                                  land_beat_op;
  logic                                             land_pad_valid;
  logic                                             land_pad_ready;
  hn_dma_land_op_t                                  land_pad_op;
  hn_region_t         [  DMA_READ_SLOTS-1:0]        read_slot_region;
  logic               [  DMA_READ_SLOTS-1:0]        read_slot_cancelled;
  logic                                             land_retire_valid;
  logic               [ DMA_READ_SLOT_W-1:0]        land_retire_slot;
  logic                                             land_empty;
  logic                                             read_idle;

  logic                                             wburst_valid;
  logic                                             wburst_ready;
  hn_dma_wburst_t                                   wburst;
  hn_dma_write_kind_e [ DMA_WRITE_SLOTS-1:0]        write_slot_kind;
  hn_region_t         [ DMA_WRITE_SLOTS-1:0]        write_slot_region;
  logic               [ DMA_WRITE_SLOTS-1:0][255:0] write_slot_payload;
  logic               [ DMA_WRITE_SLOTS-1:0]        write_slot_cancelled;
  logic                                             store_ecc_valid;
  logic               [DMA_WRITE_SLOT_W-1:0]        store_ecc_slot;
  hn_gb_location_t                                  store_ecc_location;
  logic                                             wdata_empty;
  logic                                             write_idle;

  // Drive fixed AXI attributes
  assign m_axi_awsize  = DMA_AXI_SIZE;
  assign m_axi_awburst = DMA_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = DMA_AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_arsize  = DMA_AXI_SIZE;
  assign m_axi_arburst = DMA_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = DMA_AXI_CACHE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  // Reads
  hn_dma_read u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_dma_read_valid     (cmd_dma_read_valid),
      .dma_cmd_read_ready     (dma_cmd_read_ready),
      .cmd_dma_read_cmd       (cmd_dma_read_cmd),
      .dma_cmd_read_done_valid(dma_cmd_read_done_valid),
      .dma_cmd_read_done      (dma_cmd_read_done),
      .dma_cmd_desc_valid     (dma_cmd_desc_valid),
      .dma_cmd_desc_beat      (dma_cmd_desc_beat),
      .dma_cmd_sem_valid      (dma_cmd_sem_valid),
      .dma_cmd_sem_value      (dma_cmd_sem_value),
      .cmd_dma_cancel_valid   (cmd_dma_cancel_valid),
      .cmd_dma_cancel_seq     (cmd_dma_cancel_seq),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .land_beat_valid        (land_beat_valid),
      .land_beat_pending      (land_beat_pending),
      .land_beat_ready        (land_beat_ready),
      .land_beat_op           (land_beat_op),
      .land_pad_valid         (land_pad_valid),
      .land_pad_ready         (land_pad_ready),
      .land_pad_op            (land_pad_op),
      .slot_region            (read_slot_region),
      .slot_cancelled         (read_slot_cancelled),
      .land_retire_valid      (land_retire_valid),
      .land_retire_slot       (land_retire_slot),
      .dma_wpath_reserve_valid(dma_wpath_reserve_valid),
      .wpath_dma_reserve_ready(wpath_dma_reserve_ready),
      .dma_wpath_reserve_beats(dma_wpath_reserve_beats),
      .wpath_dma_reserve_slot (wpath_dma_reserve_slot),
      .dma_wpath_write_valid  (dma_wpath_write_valid),
      .dma_wpath_write_slot   (dma_wpath_write_slot),
      .dma_wpath_write_data   (dma_wpath_write_data),
      .read_idle              (read_idle)
  );

  // Load landing
  hn_dma_land u_land (
      .clk                 (clk),
      .rst_n               (rst_n),
      .beat_valid          (land_beat_valid),
      .beat_pending        (land_beat_pending),
      .beat_ready          (land_beat_ready),
      .beat_op             (land_beat_op),
      .pad_valid           (land_pad_valid),
      .pad_ready           (land_pad_ready),
      .pad_op              (land_pad_op),
      .slot_region         (read_slot_region),
      .slot_cancelled      (read_slot_cancelled),
      .dma_gbuf_write_valid(dma_gbuf_write_valid),
      .gbuf_dma_write_ready(gbuf_dma_write_ready),
      .dma_gbuf_write_req  (dma_gbuf_write_req),
      .retire_valid        (land_retire_valid),
      .retire_slot         (land_retire_slot),
      .land_empty          (land_empty)
  );

  // Writes
  hn_dma_write u_write (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cmd_dma_write_valid     (cmd_dma_write_valid),
      .dma_cmd_write_ready     (dma_cmd_write_ready),
      .cmd_dma_write_cmd       (cmd_dma_write_cmd),
      .dma_cmd_write_done_valid(dma_cmd_write_done_valid),
      .dma_cmd_write_done      (dma_cmd_write_done),
      .cmd_dma_cancel_valid    (cmd_dma_cancel_valid),
      .cmd_dma_cancel_seq      (cmd_dma_cancel_seq),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_bid               (m_axi_bid),
      .m_axi_bresp             (m_axi_bresp),
      .wburst_valid            (wburst_valid),
      .wburst_ready            (wburst_ready),
      .wburst                  (wburst),
      .slot_kind               (write_slot_kind),
      .slot_region             (write_slot_region),
      .slot_payload            (write_slot_payload),
      .slot_cancelled          (write_slot_cancelled),
      .ecc_valid               (store_ecc_valid),
      .ecc_slot                (store_ecc_slot),
      .ecc_location            (store_ecc_location),
      .write_idle              (write_idle)
  );

  // Store data
  hn_dma_wdata u_wdata (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .wburst_valid               (wburst_valid),
      .wburst_ready               (wburst_ready),
      .wburst                     (wburst),
      .slot_kind                  (write_slot_kind),
      .slot_region                (write_slot_region),
      .slot_payload               (write_slot_payload),
      .slot_cancelled             (write_slot_cancelled),
      .dma_gbuf_read_valid        (dma_gbuf_read_valid),
      .gbuf_dma_read_ready        (gbuf_dma_read_ready),
      .dma_gbuf_read_req          (dma_gbuf_read_req),
      .gbuf_dma_read_data_valid   (gbuf_dma_read_data_valid),
      .gbuf_dma_read_data         (gbuf_dma_read_data),
      .gbuf_dma_read_data_error   (gbuf_dma_read_data_error),
      .gbuf_dma_read_data_location(gbuf_dma_read_data_location),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .ecc_valid                  (store_ecc_valid),
      .ecc_slot                   (store_ecc_slot),
      .ecc_location               (store_ecc_location),
      .wdata_empty                (wdata_empty)
  );

  // Report idle from registered state, counting a command taken this cycle as busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_idle <= 1'b0;
    end else begin
      dma_cmd_idle <= read_idle && write_idle && land_empty && wdata_empty
          && !(cmd_dma_read_valid && dma_cmd_read_ready) && !(cmd_dma_write_valid && dma_cmd_write_ready);
    end
  end

endmodule
