`include "cnr_defs.vh"

module cnr_reset_x_tb;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 64;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #0.833 clk = !clk;

  // inputs idle and known, outputs as the design drives them
  logic                        s_axis_sample_tvalid = 1'b0;
  logic [     2*`CNR_IN_W-1:0] s_axis_sample_tdata = '0;
  logic [      `CNR_CAR_W-1:0] s_axis_sample_tuser = '0;
  logic                        s_axis_cmd_tvalid = 1'b0;
  logic                        s_axis_cmd_tready;
  logic [      `CNR_CMD_W-1:0] s_axis_cmd_tdata = '0;
  logic                        m_axis_soft_tvalid;
  logic                        m_axis_soft_tready = 1'b1;
  logic [`CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata;
  logic [`CNR_SOFT_USER_W-1:0] m_axis_soft_tuser;
  logic                        m_axis_soft_tlast;
  logic                        m_axis_desc_tvalid;
  logic                        m_axis_desc_tready = 1'b1;
  logic [     `CNR_DESC_W-1:0] m_axis_desc_tdata;
  logic                        s_axil_awvalid = 1'b0;
  logic                        s_axil_awready;
  logic [`CNR_AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic                        s_axil_wvalid = 1'b0;
  logic                        s_axil_wready;
  logic [`CNR_AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [                 3:0] s_axil_wstrb = '0;
  logic                        s_axil_bvalid;
  logic                        s_axil_bready = 1'b1;
  logic [                 1:0] s_axil_bresp;
  logic                        s_axil_arvalid = 1'b0;
  logic                        s_axil_arready;
  logic [`CNR_AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic                        s_axil_rvalid;
  logic                        s_axil_rready = 1'b1;
  logic [`CNR_AXIL_DATA_W-1:0] s_axil_rdata;
  logic [                 1:0] s_axil_rresp;

  cnr_rx dut (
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

  // every control output of the block, by name
  wire [7:0] controls = {
    s_axis_cmd_tready,
    m_axis_soft_tvalid,
    m_axis_desc_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };
  localparam string ControlNames[8] = '{
    "s_axis_cmd_tready",
    "m_axis_soft_tvalid",
    "m_axis_desc_tvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid"
  };

  int unknown_samples;
  int busy_samples;

  // the ports are quiet in reset and in the first cycle after it
  task automatic check_controls(input string phase, input int cycle, input bit quiet);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if ($isunknown(controls[7-bit_index])) begin
        unknown_samples++;
        if (unknown_samples <= 20) begin
          $display("MISMATCH %s unknown | %s cycle %0d | expected 0 or 1 | seen %b",
                   ControlNames[bit_index], phase, cycle, controls[7-bit_index]);
        end
      end else if (quiet && controls[7-bit_index]) begin
        busy_samples++;
        if (busy_samples <= 20) begin
          $display("MISMATCH %s high | %s cycle %0d | expected 0 | seen 1", ControlNames[bit_index],
                   phase, cycle);
        end
      end
    end
  endtask

  // reset from an unknown start, then idle ports
  initial begin
    unknown_samples = 0;
    busy_samples = 0;
    rst_n = 1'bx;
    repeat (4) @(posedge clk);
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.1 check_controls("last reset", 0, 1'b1);
    rst_n = 1'b1;
    #0.1 check_controls("after reset", 1, 1'b1);
    for (int cycle = 2; cycle <= CheckCycles; cycle++) begin
      @(posedge clk);
      #0.1 check_controls("after reset", cycle, 1'b0);
    end
    if (unknown_samples == 0 && busy_samples == 0) begin
      $display("PASS cnr_reset_x: every control output known from the last reset cycle to %0d cycles after, %s",
               CheckCycles, "and low in the last reset cycle and the first after it");
    end else begin
      $error("FAIL cnr_reset_x: %0d unknown and %0d high control samples", unknown_samples, busy_samples);
    end
    $finish;
  end

endmodule
