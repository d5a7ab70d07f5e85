`include "cnr_defs.vh"

module cnr_rx_cover (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_axis_cmd_tvalid,
    input wire                        s_axis_cmd_tready,
    input wire                        m_axis_soft_tvalid,
    input wire                        m_axis_soft_tready,
    input wire                        m_axis_soft_tlast,
    input wire                        m_axis_desc_tvalid,
    input wire                        m_axis_desc_tready,
    input wire [      `CNR_OUT_W-1:0] desc_outcome,
    input wire                        desc_overflow,
    input wire                        desc_truncated,
    input wire [                 3:0] desc_slips,
    input wire                        s_axil_awvalid,
    input wire [`CNR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_arvalid,
    input wire [`CNR_AXIL_ADDR_W-1:0] s_axil_araddr
);

  wire desc_taken = m_axis_desc_tvalid && m_axis_desc_tready;
  wire soft_taken = m_axis_soft_tvalid && m_axis_soft_tready;

  // descriptor outcomes and flags
  cover_found :
  cover property (@(posedge clk) disable iff (!rst_n) desc_taken && desc_outcome == `CNR_OUT_FOUND);
  cover_missed :
  cover property (@(posedge clk) disable iff (!rst_n) desc_taken && desc_outcome == `CNR_OUT_MISSED);
  cover_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) desc_taken && desc_outcome == `CNR_OUT_ABORTED);
  cover_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) desc_taken && desc_overflow);
  cover_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) desc_taken && desc_truncated);
  cover_slip :
  cover property (@(posedge clk) disable iff (!rst_n) desc_taken && desc_slips != 0);

  // backpressure at every stream
  cover_soft_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_soft_tvalid && !m_axis_soft_tready);
  cover_desc_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_desc_tvalid && !m_axis_desc_tready);
  cover_cmd_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_cmd_tvalid && !s_axis_cmd_tready);

  // a descriptor taken in the cycle after its burst's last soft beat
  cover_desc_after_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) soft_taken && m_axis_soft_tlast ##1 desc_taken);

  // register write and read meeting on one address
  cover_axil_same_address :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_wvalid && s_axil_arvalid && s_axil_awaddr == s_axil_araddr);

  // reset while soft symbols are offered
  cover_reset_mid_traffic :
  cover property (@(posedge clk) m_axis_soft_tvalid ##1 !rst_n);

endmodule

bind cnr_rx cnr_rx_cover cover_points (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_cmd_tvalid (s_axis_cmd_tvalid),
    .s_axis_cmd_tready (s_axis_cmd_tready),
    .m_axis_soft_tvalid(m_axis_soft_tvalid),
    .m_axis_soft_tready(m_axis_soft_tready),
    .m_axis_soft_tlast (m_axis_soft_tlast),
    .m_axis_desc_tvalid(m_axis_desc_tvalid),
    .m_axis_desc_tready(m_axis_desc_tready),
    .desc_outcome      (m_axis_desc_tdata[`CNR_DESC_OUTCOME]),
    .desc_overflow     (m_axis_desc_tdata[`CNR_DESC_OVERFLOW]),
    .desc_truncated    (m_axis_desc_tdata[`CNR_DESC_TRUNC]),
    .desc_slips        (m_axis_desc_tdata[`CNR_DESC_SLIPS]),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_araddr     (s_axil_araddr)
);
