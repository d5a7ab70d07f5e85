`include "cnr_defs.vh"

module cnr_rx #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer FF_TAPS = 8
) (
    input wire clk,
    input wire rst_n,

    // channelizer samples
    input wire                       s_axis_sample_tvalid,
    input wire [2*`CNR_IN_W-1:0]     s_axis_sample_tdata,
    input wire [     `CNR_CAR_W-1:0] s_axis_sample_tuser,

    // burst commands
    input  wire                  s_axis_cmd_tvalid,
    output wire                  s_axis_cmd_tready,
    input  wire [`CNR_CMD_W-1:0] s_axis_cmd_tdata,

    // soft symbols
    output wire                        m_axis_soft_tvalid,
    input  wire                        m_axis_soft_tready,
    output wire [`CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata,
    output wire [`CNR_SOFT_USER_W-1:0] m_axis_soft_tuser,
    output wire                        m_axis_soft_tlast,

    // descriptors
    output wire                   m_axis_desc_tvalid,
    input  wire                   m_axis_desc_tready,
    output wire [`CNR_DESC_W-1:0] m_axis_desc_tdata,

    // registers
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`CNR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`CNR_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`CNR_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`CNR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp
);

  // the netlist is built at the default parameters only
  initial begin
    if (NUM_CARRIERS != 32 || MAX_PREAMBLE != 128 || FF_TAPS != 8) begin
      $fatal(1, "the netlist is built for NUM_CARRIERS 32, MAX_PREAMBLE 128 and FF_TAPS 8");
    end
  end

  cnr_rx_gates u_gates (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .s_axis_cmd_tvalid   (s_axis_cmd_tvalid),
      .s_axis_cmd_tready   (s_axis_cmd_tready),
      .s_axis_cmd_tdata    (s_axis_cmd_tdata),
      .m_axis_soft_tvalid  (m_axis_soft_tvalid),
      .m_axis_soft_tready  (m_axis_soft_tready),
      .m_axis_soft_tdata   (m_axis_soft_tdata),
      .m_axis_soft_tuser   (m_axis_soft_tuser),
      .m_axis_soft_tlast   (m_axis_soft_tlast),
      .m_axis_desc_tvalid  (m_axis_desc_tvalid),
      .m_axis_desc_tready  (m_axis_desc_tready),
      .m_axis_desc_tdata   (m_axis_desc_tdata),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp)
  );

endmodule
