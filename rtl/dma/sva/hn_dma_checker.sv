// DMA checker

module hn_dma_checker
  import hn_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic       [  AXI_ID_W-1:0] m_axi_awid,
    input logic       [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic       [           7:0] m_axi_awlen,
    input logic       [           2:0] m_axi_awsize,
    input logic       [           1:0] m_axi_awburst,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic       [AXI_DATA_W-1:0] m_axi_wdata,
    input logic       [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                        m_axi_wlast,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,
    input logic       [  AXI_ID_W-1:0] m_axi_bid,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic       [  AXI_ID_W-1:0] m_axi_arid,
    input logic       [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic       [           7:0] m_axi_arlen,
    input logic       [           2:0] m_axi_arsize,
    input logic       [           1:0] m_axi_arburst,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic       [  AXI_ID_W-1:0] m_axi_rid,
    input logic                        m_axi_rlast,
    input logic                        dma_cmd_read_ready,
    input logic                        dma_cmd_write_ready,
    input logic                        dma_cmd_idle,
    input logic       [           1:0] dma_gbuf_write_valid,
    input logic       [           1:0] gbuf_dma_write_ready,
    input hn_gb_req_t [           1:0] dma_gbuf_write_req,
    input logic       [           1:0] dma_gbuf_read_valid,
    input logic       [           1:0] gbuf_dma_read_ready,
    input hn_gb_req_t [           1:0] dma_gbuf_read_req,
    input logic       [           1:0] gbuf_dma_read_data_valid,
    input logic       [           1:0] gbuf_dma_read_data_error,
    input logic                        dma_wpath_reserve_valid,
    input logic                        wpath_dma_reserve_ready,
    input logic       [           4:0] dma_wpath_reserve_beats,
    input logic                        cmd_dma_cancel_valid
);

  localparam int ReadIds = 1 << AXI_ID_W;
  localparam int PairQueue = 32;
  localparam int PairQueueW = $clog2(PairQueue);

  logic                ar_take;
  logic                r_take;
  logic                aw_take;
  logic                w_take;
  logic                w_close;
  logic                b_take;
  logic [ ReadIds-1:0] read_busy_q;
  logic [ ReadIds-1:0] write_busy_q;
  logic [PairQueueW:0] aw_count_q;
  logic [PairQueueW:0] w_count_q;
  logic [PairQueueW:0] pair_level;
  logic                aw_leads;
  logic                w_leads;
  logic [         7:0] aw_len_q          [PairQueue];
  logic [         7:0] w_last_beat_q     [PairQueue];
  logic [         8:0] w_beat_q;
  logic [         7:0] aw_pair_last_beat;
  logic                w_len_known;
  logic [         7:0] w_len;
  logic                cancel_seen_q;
  logic                flag_seen_q;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;
  assign b_take  = m_axi_bvalid && m_axi_bready;

  // Track IDs in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      for (int id = 0; id < ReadIds; id++) begin
        if (ar_take && m_axi_arid == AXI_ID_W'(id)) begin
          read_busy_q[id] <= 1'b1;
        end else if (r_take && m_axi_rlast && m_axi_rid == AXI_ID_W'(id)) begin
          read_busy_q[id] <= 1'b0;
        end
        if (aw_take && m_axi_awid == AXI_ID_W'(id)) begin
          write_busy_q[id] <= 1'b1;
        end else if (b_take && m_axi_bid == AXI_ID_W'(id)) begin
          write_busy_q[id] <= 1'b0;
        end
      end
    end
  end

  // Pair the n-th write burst with the n-th accepted address, whichever comes first. Each side
  // queues its own record by burst number, so only the side that leads holds live entries.
  assign w_close = w_take && m_axi_wlast;
  assign pair_level = aw_count_q - w_count_q;
  assign aw_leads = !pair_level[PairQueueW] && (pair_level != '0);
  assign w_leads = pair_level[PairQueueW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      if (aw_take) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (w_close) begin
        w_count_q <= w_count_q + 1'b1;
        w_beat_q  <= '0;
      end else if (w_take) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_len_q[aw_count_q[PairQueueW-1:0]] <= m_axi_awlen;
    end
    if (w_close) begin
      w_last_beat_q[w_count_q[PairQueueW-1:0]] <= w_beat_q[7:0];
    end
  end

  // Find the length of the open write burst once its address is taken
  assign w_len_known = aw_leads || (aw_take && pair_level == '0);
  assign w_len = aw_leads ? aw_len_q[w_count_q[PairQueueW-1:0]] : m_axi_awlen;

  // Find the last beat of the burst that a late address closes
  assign aw_pair_last_beat = w_last_beat_q[aw_count_q[PairQueueW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_seen_q <= 1'b0;
    end else if (cmd_dma_cancel_valid) begin
      cancel_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_seen_q <= 1'b0;
    end else if ((gbuf_dma_read_data_valid & gbuf_dma_read_data_error) != '0) begin
      flag_seen_q <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check read address channel
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("hn_dma: AR changed while waiting");

  a_ar_burst :
  assert property (m_axi_arvalid |-> m_axi_arlen < 8'(DMA_READ_MAX_BEATS) && m_axi_arsize == 3'd4
      && m_axi_arburst == 2'b01 && m_axi_araddr[3:0] == 4'd0)
  else $error("hn_dma: AR burst shape len %0d", m_axi_arlen);

  a_ar_4k :
  assert property (m_axi_arvalid |-> (13'(m_axi_araddr[11:0]) + ((13'(m_axi_arlen) + 13'd1) << 4)) <= 13'd4096)
  else $error("hn_dma: AR crosses 4 KB at %h len %0d", m_axi_araddr, m_axi_arlen);

  a_ar_id_free :
  assert property (ar_take |-> !read_busy_q[m_axi_arid])
  else $error("hn_dma: ARID %0d reused while outstanding", m_axi_arid);

  a_r_id_known :
  assert property (r_take |-> read_busy_q[m_axi_rid])
  else $error("hn_dma: read data for idle ID %0d", m_axi_rid);

  // Check write address channel
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("hn_dma: AW changed while waiting");

  a_aw_burst :
  assert property (m_axi_awvalid |-> m_axi_awlen < 8'(DMA_WRITE_MAX_BEATS) && m_axi_awsize == 3'd4
      && m_axi_awburst == 2'b01 && m_axi_awaddr[3:0] == 4'd0 && m_axi_awid < AXI_ID_W'(DMA_WRITE_TAGS))
  else $error("hn_dma: AW burst shape len %0d id %0d", m_axi_awlen, m_axi_awid);

  a_aw_4k :
  assert property (m_axi_awvalid |-> (13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 4)) <= 13'd4096)
  else $error("hn_dma: AW crosses 4 KB at %h len %0d", m_axi_awaddr, m_axi_awlen);

  a_aw_id_free :
  assert property (aw_take |-> !write_busy_q[m_axi_awid])
  else $error("hn_dma: AWID %0d reused while outstanding", m_axi_awid);

  a_b_id_known :
  assert property (b_take |-> write_busy_q[m_axi_bid])
  else $error("hn_dma: write response for idle ID %0d", m_axi_bid);

  // Check write data channel
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("hn_dma: W changed while waiting");

  // Check write bursts against their addresses in order
  a_w_last :
  assert property (w_take && w_len_known |-> m_axi_wlast == (w_beat_q == 9'(w_len)))
  else $error("hn_dma: WLAST %0d at beat %0d of len %0d", m_axi_wlast, w_beat_q, w_len);

  a_w_early_length :
  assert property (w_take && !w_len_known |-> w_beat_q < 9'(DMA_WRITE_MAX_BEATS))
  else $error("hn_dma: write burst of more than %0d beats before its address", DMA_WRITE_MAX_BEATS);

  a_aw_after_burst :
  assert property (aw_take && w_leads |-> m_axi_awlen == aw_pair_last_beat)
  else
    $error(
        "hn_dma: AW len %0d after a write burst ending at beat %0d", m_axi_awlen, aw_pair_last_beat
    );

  a_aw_in_burst :
  assert property (aw_take && pair_level == '0 |-> w_beat_q <= 9'(m_axi_awlen))
  else $error("hn_dma: AW len %0d after %0d beats of its burst", m_axi_awlen, w_beat_q);

  a_pair_room :
  assert property (pair_level != {1'b1, PairQueueW'(0)})
  else $error("hn_dma: write addresses and bursts %0d apart", PairQueue);

  a_w_strobe_cancel :
  assert property (w_take && !cancel_seen_q && !flag_seen_q |-> m_axi_wstrb != '0)
  else $error("hn_dma: empty write strobe without a cancel or an uncorrectable word");

  a_b_ready :
  assert property ($past(rst_n) |-> m_axi_bready)
  else $error("hn_dma: BREADY low");

  // Check buffer requests hold until taken, unless a cancel withdraws a load word
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_write_hold :
    assert property (dma_gbuf_write_valid[lane] && !gbuf_dma_write_ready[lane] && !cmd_dma_cancel_valid
        |=> dma_gbuf_write_valid[lane] && $stable(
        dma_gbuf_write_req[lane]
    ))
    else $error("hn_dma: buffer write %0d withdrawn", lane);

    a_read_hold :
    assert property (dma_gbuf_read_valid[lane] && !gbuf_dma_read_ready[lane]
        |=> dma_gbuf_read_valid[lane] && $stable(
        dma_gbuf_read_req[lane]
    ))
    else $error("hn_dma: buffer read %0d withdrawn", lane);

    a_write_kind :
    assert property (dma_gbuf_write_valid[lane] |-> dma_gbuf_write_req[lane].write)
    else $error("hn_dma: load port %0d issued a read", lane);

    a_read_kind :
    assert property (dma_gbuf_read_valid[lane] |-> !dma_gbuf_read_req[lane].write)
    else $error("hn_dma: store port %0d issued a write", lane);
  end

  // Check the ring reservation size
  a_reserve_beats :
  assert property (dma_wpath_reserve_valid |-> dma_wpath_reserve_beats inside {[5'd1 : 5'(DMA_READ_MAX_BEATS)]})
  else $error("hn_dma: reserve of %0d beats", dma_wpath_reserve_beats);

  a_reserve_hold :
  assert property (dma_wpath_reserve_valid && !wpath_dma_reserve_ready && !cmd_dma_cancel_valid
      |=> dma_wpath_reserve_valid && $stable(
      dma_wpath_reserve_beats
  ))
  else $error("hn_dma: ring reservation withdrawn");

  // Check idle means nothing is in flight
  a_idle_quiet :
  assert property (dma_cmd_idle |-> read_busy_q == '0 && write_busy_q == '0 && !m_axi_arvalid
      && !m_axi_awvalid && !m_axi_wvalid)
  else $error("hn_dma: idle with traffic in flight");

  a_idle_paired :
  assert property (dma_cmd_idle |-> pair_level == '0 && w_beat_q == '0)
  else $error("hn_dma: idle with %0d write bursts unpaired", $signed(pair_level));

  // Check no port accepts while reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready &&
      !dma_cmd_read_ready && !dma_cmd_write_ready && dma_gbuf_write_valid == '0 &&
      dma_gbuf_read_valid == '0 && !dma_wpath_reserve_valid)
  else $error("hn_dma: port active during reset");

endmodule
