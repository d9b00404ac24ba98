// AXI and AXI4-Lite handshake checks at the top-level ports

module hn_tb_axi_checker
  import hn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready
);

  // Hold ports closed during reset. The check starts at the second edge of a reset because the
  // simulator applies an asynchronous reset only on an edge of the reset net: a flop that starts
  // from a random value with the reset already low is cleared by its first clock edge.
  a_reset_closed :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);

  // Keep manager requests until accepted
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ));

  // Burst limits
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'(DMA_READ_MAX_BEATS));
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'(DMA_WRITE_MAX_BEATS));
  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid < AXI_ID_W'(DMA_WRITE_TAGS));

  // Keep subordinate responses until accepted
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp != 2'b01);
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp != 2'b01);

  // Pair write data bursts with write addresses in order, whichever comes first. AXI4 lets write
  // data lead its address (IHI 0022, section A3.3.1), so WLAST is checked once the length is known.
  int aw_lengths[$];
  int w_lengths[$];
  int w_open_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_open_beats = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lengths.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        w_open_beats++;
        if (m_axi_wlast) begin
          w_lengths.push_back(w_open_beats);
          w_open_beats = 0;
        end
      end

      // Match closed data bursts with their addresses
      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        int beats;
        int length;
        beats  = w_lengths.pop_front();
        length = aw_lengths.pop_front();
        a_wlast_length :
        assert (beats == length)
        else $error("write data burst of %0d beats for an address of %0d beats", beats, length);
      end

      // An open data burst whose address is known ends no later than its last beat
      if (w_lengths.size() == 0 && aw_lengths.size() > 0) begin
        a_wlast_missing :
        assert (w_open_beats < aw_lengths[0])
        else $error("no WLAST on beat %0d of a %0d-beat write burst", w_open_beats, aw_lengths[0]);
      end
    end
  end

  // Known handshakes out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axi_bready,
        m_axi_rready
      }
  ));

endmodule
