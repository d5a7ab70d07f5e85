`include "cnr_ldpc_defs.vh"

// The bank at 4 carriers with free command and soft-beat sources and free sinks. Commands and beats use
// tags 0 to 3, so that heads match and miss often. Soft values are zero. The register port is idle.
`ifndef CNR_LDPC_FORMAL_ENGINES
`define CNR_LDPC_FORMAL_ENGINES 1
`endif

module ldpc_bank_formal (
    input wire clk,
    input wire reset_free,

    // free command fields
    input wire       cmd_offer,
    input wire [2:0] cmd_carrier,
    input wire [1:0] cmd_mod,
    input wire [3:0] cmd_code,
    input wire [1:0] cmd_tag,
    input wire [1:0] cmd_count,

    // free beat fields
    input wire       soft_offer,
    input wire [2:0] soft_carrier,
    input wire [1:0] soft_tag,
    input wire [1:0] soft_kind,
    input wire       soft_last,

    input wire status_ready_free,
    input wire data_ready_free
);

  localparam integer NUM_CARRIERS = 4;
  localparam integer NUM_ENGINES = `CNR_LDPC_FORMAL_ENGINES;
  localparam integer CMD_DEPTH = 4;

  // reset for the first two cycles, and with CNR_LDPC_FORMAL_RESET at any later cycle
  reg [1:0] start_reg = 2'd0;
  reg rst_n;

  always @(posedge clk) begin
    if (start_reg != 2'd3) begin
      start_reg <= start_reg + 1'b1;
    end
  end

  always @(*) begin
`ifdef CNR_LDPC_FORMAL_RESET
    rst_n = start_reg == 2'd3 && !reset_free;
`else
    rst_n = start_reg == 2'd3;
`endif
  end

  // sources hold a beat until it is taken
  reg                        cmd_valid_reg;
  reg [`CNR_LDPC_CMD_W-1:0]  cmd_data_reg;
  reg                        soft_valid_reg;
  reg [`CNR_LDPC_SOFT_USER_W-1:0] soft_user_reg;
  reg                        soft_last_reg;
  wire                       cmd_ready;
  wire                       soft_ready;
  wire [`CNR_LDPC_CMD_W-1:0] cmd_word;
  wire [`CNR_LDPC_SOFT_USER_W-1:0] soft_word;
  wire                       soft_abort = soft_kind == 2'd2;
  wire                       soft_no_data = soft_kind == 2'd3;

  assign cmd_word = {27'd0, 3'd0, cmd_count, {14'd0, cmd_tag}, 2'd0, cmd_code, cmd_mod, {5'd0, cmd_carrier}};
  assign soft_word = {{14'd0, soft_tag}, soft_no_data, soft_abort, soft_kind == 2'd1, {3'd0, soft_carrier}};

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg  <= 1'b0;
      soft_valid_reg <= 1'b0;
    end else begin
      if (!cmd_valid_reg || cmd_ready) begin
        cmd_valid_reg <= cmd_offer;
        cmd_data_reg  <= cmd_word;
      end
      if (!soft_valid_reg || soft_ready) begin
        soft_valid_reg <= soft_offer;
        soft_user_reg  <= soft_word;
        soft_last_reg  <= soft_last || soft_abort || soft_no_data;
      end
    end
  end

  // sinks
  wire status_ready;
  wire data_ready;

`ifdef CNR_LDPC_FORMAL_FAIR
  assign status_ready = 1'b1;
  assign data_ready = 1'b1;
  wire unused_ready = status_ready_free ^ data_ready_free;
`else
  assign status_ready = status_ready_free;
  assign data_ready = data_ready_free;
`endif

  wire status_valid;
  wire [`CNR_LDPC_STATUS_W-1:0] status_data;
  wire data_valid;
  wire [`CNR_LDPC_DATA_W-1:0] data_data;
  wire [`CNR_LDPC_KEEP_W-1:0] data_keep;
  wire [`CNR_LDPC_DATA_USER_W-1:0] data_user;
  wire data_last;
  wire axil_awready;
  wire axil_wready;
  wire axil_bvalid;
  wire [1:0] axil_bresp;
  wire axil_arready;
  wire axil_rvalid;
  wire [`CNR_LDPC_AXIL_DATA_W-1:0] axil_rdata;
  wire [1:0] axil_rresp;

  cnr_ldpc #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENGINES (NUM_ENGINES),
      .CMD_DEPTH   (CMD_DEPTH)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_soft_tvalid  (soft_valid_reg),
      .s_axis_soft_tready  (soft_ready),
      .s_axis_soft_tdata   ({`CNR_LDPC_SOFT_DATA_W{1'b0}}),
      .s_axis_soft_tuser   (soft_user_reg),
      .s_axis_soft_tlast   (soft_last_reg),
      .s_axis_cmd_tvalid   (cmd_valid_reg),
      .s_axis_cmd_tready   (cmd_ready),
      .s_axis_cmd_tdata    (cmd_data_reg),
      .m_axis_status_tvalid(status_valid),
      .m_axis_status_tready(status_ready),
      .m_axis_status_tdata (status_data),
      .m_axis_data_tvalid  (data_valid),
      .m_axis_data_tready  (data_ready),
      .m_axis_data_tdata   (data_data),
      .m_axis_data_tkeep   (data_keep),
      .m_axis_data_tuser   (data_user),
      .m_axis_data_tlast   (data_last),
      .s_axil_awvalid      (1'b0),
      .s_axil_awready      (axil_awready),
      .s_axil_awaddr       ({`CNR_LDPC_AXIL_ADDR_W{1'b0}}),
      .s_axil_wvalid       (1'b0),
      .s_axil_wready       (axil_wready),
      .s_axil_wdata        ({`CNR_LDPC_AXIL_DATA_W{1'b0}}),
      .s_axil_wstrb        (4'h0),
      .s_axil_bvalid       (axil_bvalid),
      .s_axil_bready       (1'b1),
      .s_axil_bresp        (axil_bresp),
      .s_axil_arvalid      (1'b0),
      .s_axil_arready      (axil_arready),
      .s_axil_araddr       ({`CNR_LDPC_AXIL_ADDR_W{1'b0}}),
      .s_axil_rvalid       (axil_rvalid),
      .s_axil_rready       (1'b1),
      .s_axil_rdata        (axil_rdata),
      .s_axil_rresp        (axil_rresp)
  );

  // shortest traces to a handoff, a run and a decoded status beat, each as a failing assertion
`ifdef FORMAL
`ifdef CNR_LDPC_FORMAL_REACH
  always_comb begin
    if (rst_n) begin
`ifdef CNR_LDPC_FORMAL_REACH_STATUS
      f_reach_status : assert (!(status_valid && status_ready &&
                                 status_data[`CNR_LDPC_ST_OUTCOME] == `CNR_LDPC_DECODED));
`elsif CNR_LDPC_FORMAL_REACH_CLOSURE
      f_reach_closure : assert (!(status_valid && status_ready && status_data[7:0] < 8'd4));
`else
      f_reach_handoff : assert (!u_dut.cw_valid);
`endif
    end
  end
`endif
`endif

endmodule
