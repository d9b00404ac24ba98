// DMA write data checker bind

bind hn_dma_wdata hn_dma_wdata_checker u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dma_gbuf_read_valid     (dma_gbuf_read_valid),
    .gbuf_dma_read_ready     (gbuf_dma_read_ready),
    .gbuf_dma_read_data_valid(gbuf_dma_read_data_valid),
    .data_in_ready           ({g_lane[1].data_in_ready, g_lane[0].data_in_ready}),
    .beat_out_ready          (beat_out_ready),
    .beat_slot               (beat_out.slot),
    .beat_last               (beat_out.last),
    .data_pop                (data_pop),
    .data_error              ({data_out[1].error, data_out[0].error}),
    .data_location           ({data_out[1].location, data_out[0].location}),
    .slot_cancelled          (slot_cancelled),
    .w_in_valid              (w_in_valid),
    .w_in_ready              (w_in_ready),
    .w_in_strobe             (w_in_data[AXI_STRB_W:1]),
    .ecc_valid               (ecc_valid),
    .ecc_slot                (ecc_slot),
    .ecc_location            (ecc_location)
);
