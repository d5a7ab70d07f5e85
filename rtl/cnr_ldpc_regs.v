`include "cnr_ldpc_defs.vh"

module cnr_ldpc_regs #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer NUM_ENGINES = 2,
    parameter integer CMD_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire                             s_axil_awvalid,
    output wire                             s_axil_awready,
    input  wire [`CNR_LDPC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                             s_axil_wvalid,
    output wire                             s_axil_wready,
    input  wire [`CNR_LDPC_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                      3:0] s_axil_wstrb,
    output wire                             s_axil_bvalid,
    input  wire                             s_axil_bready,
    output wire [                      1:0] s_axil_bresp,
    input  wire                             s_axil_arvalid,
    output wire                             s_axil_arready,
    input  wire [`CNR_LDPC_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                             s_axil_rvalid,
    input  wire                             s_axil_rready,
    output wire [`CNR_LDPC_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                      1:0] s_axil_rresp,

    // counter events
    input wire       stat_burst,
    input wire       stat_codeword,
    input wire       stat_failure,
    input wire       stat_orphan,
    input wire       stat_skipped,
    input wire [1:0] stat_dropped_bits,
    input wire       stat_rejected,
    input wire       idle,

    // settings
    output wire [ `CNR_LDPC_ITER_W-1:0] max_iter,
    output wire [`CNR_LDPC_SCALE_W-1:0] scale_bpsk,
    output wire [`CNR_LDPC_SCALE_W-1:0] scale_qpsk,
    output wire [`CNR_LDPC_SCALE_W-1:0] scale_8psk
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam integer NUM_COUNTERS = 7;
  localparam integer CNT_BURSTS = 0;
  localparam integer CNT_CODEWORDS = 1;
  localparam integer CNT_FAILURES = 2;
  localparam integer CNT_ORPHANS = 3;
  localparam integer CNT_SKIPPED = 4;
  localparam integer CNT_DROPPED = 5;
  localparam integer CNT_REJECTED = 6;

  integer n;

  // bus stages
  reg wr_pend_reg;
  reg [`CNR_LDPC_AXIL_ADDR_W-1:0] wr_addr_reg;
  reg [`CNR_LDPC_AXIL_DATA_W-1:0] wr_data_reg;
  reg wr_full_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;
  reg rd_pend_reg;
  reg [`CNR_LDPC_AXIL_ADDR_W-1:0] rd_addr_reg;
  reg rvalid_reg;
  reg [1:0] rresp_reg;
  reg [`CNR_LDPC_AXIL_DATA_W-1:0] rdata_reg;

  // registers
  reg [`CNR_LDPC_ITER_W-1:0] max_iter_reg;
  reg [`CNR_LDPC_SCALE_W-1:0] scale_bpsk_reg;
  reg [`CNR_LDPC_SCALE_W-1:0] scale_qpsk_reg;
  reg [`CNR_LDPC_SCALE_W-1:0] scale_8psk_reg;
  reg [31:0] counter_reg[0:NUM_COUNTERS-1];
  reg idle_reg;

  reg wr_ok;
  reg rd_ok;
  reg [31:0] rd_value;
  reg [31:0] increment[0:NUM_COUNTERS-1];
  reg [NUM_COUNTERS-2:0] event_reg;
  reg [1:0] dropped_reg;

  wire wr_accept;
  wire rd_accept;
  wire apply;
  wire clear;

  // handshakes, held off during reset
  assign wr_accept = rst_n && !wr_pend_reg && !bvalid_reg && s_axil_awvalid && s_axil_wvalid;
  assign rd_accept = rst_n && !rd_pend_reg && !rvalid_reg && s_axil_arvalid;

  assign s_axil_awready = wr_accept;
  assign s_axil_wready = wr_accept;
  assign s_axil_bvalid = rst_n && bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = rd_accept;
  assign s_axil_rvalid = rst_n && rvalid_reg;
  assign s_axil_rresp = rresp_reg;
  assign s_axil_rdata = rdata_reg;

  always @(posedge clk) begin
    if (wr_accept) begin
      wr_addr_reg <= s_axil_awaddr;
      wr_data_reg <= s_axil_wdata;
      wr_full_reg <= (s_axil_wstrb == 4'hF);
    end
    if (rd_accept) begin
      rd_addr_reg <= s_axil_araddr;
    end
  end

  // write decode
  always @(*) begin
    case (wr_addr_reg)
      `CNR_LDPC_REG_CONTROL: wr_ok = 1'b1;
      `CNR_LDPC_REG_MAX_ITER: wr_ok = (wr_data_reg[31:5] == 27'd0) && (wr_data_reg[4:0] != 5'd0);
      `CNR_LDPC_REG_SCALE_BPSK, `CNR_LDPC_REG_SCALE_QPSK, `CNR_LDPC_REG_SCALE_8PSK:
      wr_ok = (wr_data_reg[31:12] == 20'd0);
      default: wr_ok = 1'b0;
    endcase
    if (!wr_full_reg) begin
      wr_ok = 1'b0;
    end
  end

  assign apply = wr_pend_reg && wr_ok;
  assign clear = apply && (wr_addr_reg == `CNR_LDPC_REG_CONTROL) && wr_data_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pend_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= RESP_OKAY;
      max_iter_reg <= `CNR_LDPC_MAX_ITER_DEFAULT;
      scale_bpsk_reg <= `CNR_LDPC_SCALE_BPSK_RESET;
      scale_qpsk_reg <= `CNR_LDPC_SCALE_QPSK_RESET;
      scale_8psk_reg <= `CNR_LDPC_SCALE_8PSK_RESET;
    end else begin
      if (wr_accept) begin
        wr_pend_reg <= 1'b1;
      end else if (wr_pend_reg) begin
        wr_pend_reg <= 1'b0;
        bvalid_reg  <= 1'b1;
        bresp_reg   <= wr_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (bvalid_reg && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end

      if (apply) begin
        case (wr_addr_reg)
          `CNR_LDPC_REG_MAX_ITER: max_iter_reg <= wr_data_reg[`CNR_LDPC_ITER_W-1:0];
          `CNR_LDPC_REG_SCALE_BPSK: scale_bpsk_reg <= wr_data_reg[`CNR_LDPC_SCALE_W-1:0];
          `CNR_LDPC_REG_SCALE_QPSK: scale_qpsk_reg <= wr_data_reg[`CNR_LDPC_SCALE_W-1:0];
          `CNR_LDPC_REG_SCALE_8PSK: scale_8psk_reg <= wr_data_reg[`CNR_LDPC_SCALE_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // events are registered first, because some come straight from a port handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg   <= {(NUM_COUNTERS - 1) {1'b0}};
      dropped_reg <= 2'd0;
    end else begin
      event_reg   <= {stat_rejected, stat_skipped, stat_orphan, stat_failure, stat_codeword, stat_burst};
      dropped_reg <= stat_dropped_bits;
    end
  end

  // counters wrap, and an event in the apply cycle of a clear is lost
  always @(*) begin
    for (n = 0; n < NUM_COUNTERS; n = n + 1) begin
      increment[n] = 32'd0;
    end
    increment[CNT_BURSTS] = {31'd0, event_reg[0]};
    increment[CNT_CODEWORDS] = {31'd0, event_reg[1]};
    increment[CNT_FAILURES] = {31'd0, event_reg[2]};
    increment[CNT_ORPHANS] = {31'd0, event_reg[3]};
    increment[CNT_SKIPPED] = {31'd0, event_reg[4]};
    increment[CNT_DROPPED] = {30'd0, dropped_reg};
    increment[CNT_REJECTED] = {31'd0, event_reg[5]};
  end

  always @(posedge clk) begin
    for (n = 0; n < NUM_COUNTERS; n = n + 1) begin
      if (!rst_n || clear) begin
        counter_reg[n] <= 32'd0;
      end else begin
        counter_reg[n] <= counter_reg[n] + increment[n];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= idle;
    end
  end

  // read decode
  always @(*) begin
    rd_ok = 1'b1;
    rd_value = 32'd0;
    case (rd_addr_reg)
      `CNR_LDPC_REG_ID: rd_value = `CNR_LDPC_ID;
      `CNR_LDPC_REG_PARAMS: begin
        rd_value[7:0]   = NUM_CARRIERS[7:0];
        rd_value[11:8]  = NUM_ENGINES[3:0];
        rd_value[23:16] = CMD_DEPTH[7:0];
      end
      `CNR_LDPC_REG_STATUS: rd_value = {31'd0, idle_reg};
      `CNR_LDPC_REG_CONTROL: rd_value = 32'd0;
      `CNR_LDPC_REG_MAX_ITER: rd_value = {27'd0, max_iter_reg};
      `CNR_LDPC_REG_SCALE_BPSK: rd_value = {20'd0, scale_bpsk_reg};
      `CNR_LDPC_REG_SCALE_QPSK: rd_value = {20'd0, scale_qpsk_reg};
      `CNR_LDPC_REG_SCALE_8PSK: rd_value = {20'd0, scale_8psk_reg};
      `CNR_LDPC_REG_BURSTS: rd_value = counter_reg[CNT_BURSTS];
      `CNR_LDPC_REG_CODEWORDS: rd_value = counter_reg[CNT_CODEWORDS];
      `CNR_LDPC_REG_FAILURES: rd_value = counter_reg[CNT_FAILURES];
      `CNR_LDPC_REG_ORPHANS: rd_value = counter_reg[CNT_ORPHANS];
      `CNR_LDPC_REG_SKIPPED: rd_value = counter_reg[CNT_SKIPPED];
      `CNR_LDPC_REG_DROPPED: rd_value = counter_reg[CNT_DROPPED];
      `CNR_LDPC_REG_REJECTED: rd_value = counter_reg[CNT_REJECTED];
      default: rd_ok = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pend_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
      rresp_reg   <= RESP_OKAY;
      rdata_reg   <= 32'd0;
    end else begin
      if (rd_accept) begin
        rd_pend_reg <= 1'b1;
      end else if (rd_pend_reg) begin
        rd_pend_reg <= 1'b0;
        rvalid_reg  <= 1'b1;
        rresp_reg   <= rd_ok ? RESP_OKAY : RESP_SLVERR;
        rdata_reg   <= rd_ok ? rd_value : 32'd0;
      end else if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  assign max_iter   = max_iter_reg;
  assign scale_bpsk = scale_bpsk_reg;
  assign scale_qpsk = scale_qpsk_reg;
  assign scale_8psk = scale_8psk_reg;

endmodule
