`include "cnr_defs.vh"

module cnr_regs_loop (
    input wire clk,
    input wire rst_n,

    // register stage of the bus
    input  wire                        wr_en,
    input  wire [`CNR_AXIL_ADDR_W-1:0] wr_addr,
    input  wire [                15:0] wr_data,
    input  wire [`CNR_AXIL_ADDR_W-1:0] rd_addr,
    output reg                         wr_hit,
    output reg                         rd_hit,
    output reg  [`CNR_AXIL_DATA_W-1:0] rd_value,

    // configuration
    output reg [   `CNR_SHIFT_W-1:0] cfg_dc_shift,
    output reg [   `CNR_SHIFT_W-1:0] cfg_hist_shift,
    output reg [               15:0] cfg_min_lead,
    output reg [   `CNR_PHASE_W-1:0] cfg_capture_limit,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_tm_kp_acq,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_tm_ki_acq,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_tm_kp_trk,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_tm_ki_trk,
    output reg [               15:0] cfg_tm_lock_thr,
    output reg [ `CNR_TIMEOUT_W-1:0] cfg_tm_timeout,
    output reg [   `CNR_SHIFT_W-1:0] cfg_lms_mu_train,
    output reg [   `CNR_SHIFT_W-1:0] cfg_lms_mu_dd,
    output reg [               15:0] cfg_train_thr,
    output reg [               15:0] cfg_freeze_hi,
    output reg [               15:0] cfg_freeze_lo,
    output reg [ `CNR_TIMEOUT_W-1:0] cfg_train_timeout,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_acq,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_acq,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_trk,
    output reg [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_trk,
    output reg [               15:0] cfg_cr_lock_thr
);

  // reset values of the loop parameters, in the register encodings
  localparam [`CNR_SHIFT_W-1:0] RESET_DC_SHIFT = 4'd12;
  localparam [`CNR_SHIFT_W-1:0] RESET_HIST_SHIFT = 4'd5;
  localparam [15:0] RESET_MIN_LEAD = 16'd16;
  localparam [`CNR_PHASE_W-1:0] RESET_CAPTURE = 16'd737;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_TM_KP_ACQ = 16'd1311;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_TM_KI_ACQ = 16'd1594;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_TM_KP_TRK = 16'd328;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_TM_KI_TRK = 16'd210;
  localparam [15:0] RESET_TM_LOCK = 16'd32768;
  localparam [`CNR_TIMEOUT_W-1:0] RESET_TM_TIMEOUT = 12'd48;
  localparam [`CNR_SHIFT_W-1:0] RESET_LMS_MU_TRAIN = 4'd7;
  localparam [`CNR_SHIFT_W-1:0] RESET_LMS_MU_DD = 4'd9;
  localparam [15:0] RESET_TRAIN_THR = 16'd16384;
  localparam [15:0] RESET_FREEZE_HI = 16'd19661;
  localparam [15:0] RESET_FREEZE_LO = 16'd16384;
  localparam [`CNR_TIMEOUT_W-1:0] RESET_TRAIN_TIMEOUT = 12'd128;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_CR_KP_ACQ = 16'd417;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_CR_KI_ACQ = 16'd1335;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_CR_KP_TRK = 16'd313;
  localparam [`CNR_GAIN_CFG_W-1:0] RESET_CR_KI_TRK = 16'd801;
  localparam [15:0] RESET_CR_LOCK = 16'd26214;

  // addresses
  localparam [15:0] ADDR_SHIFTS = 16'h0020;
  localparam [15:0] ADDR_MIN_LEAD = 16'h0024;
  localparam [15:0] ADDR_CAPTURE = 16'h0028;
  localparam [15:0] ADDR_TM_KP_ACQ = 16'h0030;
  localparam [15:0] ADDR_TM_KI_ACQ = 16'h0034;
  localparam [15:0] ADDR_TM_KP_TRK = 16'h0038;
  localparam [15:0] ADDR_TM_KI_TRK = 16'h003C;
  localparam [15:0] ADDR_TM_LOCK = 16'h0040;
  localparam [15:0] ADDR_TM_TIMEOUT = 16'h0044;
  localparam [15:0] ADDR_LMS_MU = 16'h0048;
  localparam [15:0] ADDR_TRAIN_THR = 16'h004C;
  localparam [15:0] ADDR_FREEZE_HI = 16'h0050;
  localparam [15:0] ADDR_FREEZE_LO = 16'h0054;
  localparam [15:0] ADDR_TRAIN_TIMEOUT = 16'h0058;
  localparam [15:0] ADDR_CR_KP_ACQ = 16'h0060;
  localparam [15:0] ADDR_CR_KI_ACQ = 16'h0064;
  localparam [15:0] ADDR_CR_KP_TRK = 16'h0068;
  localparam [15:0] ADDR_CR_KI_TRK = 16'h006C;
  localparam [15:0] ADDR_CR_LOCK = 16'h0070;

  // write decode
  always @(*) begin
    case (wr_addr)
      ADDR_SHIFTS, ADDR_MIN_LEAD, ADDR_CAPTURE: wr_hit = 1'b1;
      ADDR_TM_KP_ACQ, ADDR_TM_KI_ACQ, ADDR_TM_KP_TRK, ADDR_TM_KI_TRK: wr_hit = 1'b1;
      ADDR_TM_LOCK, ADDR_TM_TIMEOUT, ADDR_LMS_MU: wr_hit = 1'b1;
      ADDR_TRAIN_THR, ADDR_FREEZE_HI, ADDR_FREEZE_LO, ADDR_TRAIN_TIMEOUT: wr_hit = 1'b1;
      ADDR_CR_KP_ACQ, ADDR_CR_KI_ACQ, ADDR_CR_KP_TRK, ADDR_CR_KI_TRK, ADDR_CR_LOCK: wr_hit = 1'b1;
      default: wr_hit = 1'b0;
    endcase
  end

  // write stage
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_dc_shift <= RESET_DC_SHIFT;
      cfg_hist_shift <= RESET_HIST_SHIFT;
      cfg_min_lead <= RESET_MIN_LEAD;
      cfg_capture_limit <= RESET_CAPTURE;
      cfg_tm_kp_acq <= RESET_TM_KP_ACQ;
      cfg_tm_ki_acq <= RESET_TM_KI_ACQ;
      cfg_tm_kp_trk <= RESET_TM_KP_TRK;
      cfg_tm_ki_trk <= RESET_TM_KI_TRK;
      cfg_tm_lock_thr <= RESET_TM_LOCK;
      cfg_tm_timeout <= RESET_TM_TIMEOUT;
      cfg_lms_mu_train <= RESET_LMS_MU_TRAIN;
      cfg_lms_mu_dd <= RESET_LMS_MU_DD;
      cfg_train_thr <= RESET_TRAIN_THR;
      cfg_freeze_hi <= RESET_FREEZE_HI;
      cfg_freeze_lo <= RESET_FREEZE_LO;
      cfg_train_timeout <= RESET_TRAIN_TIMEOUT;
      cfg_cr_kp_acq <= RESET_CR_KP_ACQ;
      cfg_cr_ki_acq <= RESET_CR_KI_ACQ;
      cfg_cr_kp_trk <= RESET_CR_KP_TRK;
      cfg_cr_ki_trk <= RESET_CR_KI_TRK;
      cfg_cr_lock_thr <= RESET_CR_LOCK;
    end else if (wr_en) begin
      case (wr_addr)
        ADDR_SHIFTS: begin
          cfg_dc_shift   <= wr_data[3:0];
          cfg_hist_shift <= wr_data[11:8];
        end
        ADDR_MIN_LEAD: cfg_min_lead <= wr_data[15:0];
        ADDR_CAPTURE: cfg_capture_limit <= wr_data[15:0];
        ADDR_TM_KP_ACQ: cfg_tm_kp_acq <= wr_data[15:0];
        ADDR_TM_KI_ACQ: cfg_tm_ki_acq <= wr_data[15:0];
        ADDR_TM_KP_TRK: cfg_tm_kp_trk <= wr_data[15:0];
        ADDR_TM_KI_TRK: cfg_tm_ki_trk <= wr_data[15:0];
        ADDR_TM_LOCK: cfg_tm_lock_thr <= wr_data[15:0];
        ADDR_TM_TIMEOUT: cfg_tm_timeout <= wr_data[11:0];
        ADDR_LMS_MU: begin
          cfg_lms_mu_train <= wr_data[3:0];
          cfg_lms_mu_dd <= wr_data[11:8];
        end
        ADDR_TRAIN_THR: cfg_train_thr <= wr_data[15:0];
        ADDR_FREEZE_HI: cfg_freeze_hi <= wr_data[15:0];
        ADDR_FREEZE_LO: cfg_freeze_lo <= wr_data[15:0];
        ADDR_TRAIN_TIMEOUT: cfg_train_timeout <= wr_data[11:0];
        ADDR_CR_KP_ACQ: cfg_cr_kp_acq <= wr_data[15:0];
        ADDR_CR_KI_ACQ: cfg_cr_ki_acq <= wr_data[15:0];
        ADDR_CR_KP_TRK: cfg_cr_kp_trk <= wr_data[15:0];
        ADDR_CR_KI_TRK: cfg_cr_ki_trk <= wr_data[15:0];
        ADDR_CR_LOCK: cfg_cr_lock_thr <= wr_data[15:0];
        default: ;
      endcase
    end
  end

  // read decode
  always @(*) begin
    rd_hit = 1'b1;
    case (rd_addr)
      ADDR_SHIFTS: rd_value = {20'd0, cfg_hist_shift, 4'd0, cfg_dc_shift};
      ADDR_MIN_LEAD: rd_value = {16'd0, cfg_min_lead};
      ADDR_CAPTURE: rd_value = {16'd0, cfg_capture_limit};
      ADDR_TM_KP_ACQ: rd_value = {16'd0, cfg_tm_kp_acq};
      ADDR_TM_KI_ACQ: rd_value = {16'd0, cfg_tm_ki_acq};
      ADDR_TM_KP_TRK: rd_value = {16'd0, cfg_tm_kp_trk};
      ADDR_TM_KI_TRK: rd_value = {16'd0, cfg_tm_ki_trk};
      ADDR_TM_LOCK: rd_value = {16'd0, cfg_tm_lock_thr};
      ADDR_TM_TIMEOUT: rd_value = {20'd0, cfg_tm_timeout};
      ADDR_LMS_MU: rd_value = {20'd0, cfg_lms_mu_dd, 4'd0, cfg_lms_mu_train};
      ADDR_TRAIN_THR: rd_value = {16'd0, cfg_train_thr};
      ADDR_FREEZE_HI: rd_value = {16'd0, cfg_freeze_hi};
      ADDR_FREEZE_LO: rd_value = {16'd0, cfg_freeze_lo};
      ADDR_TRAIN_TIMEOUT: rd_value = {20'd0, cfg_train_timeout};
      ADDR_CR_KP_ACQ: rd_value = {16'd0, cfg_cr_kp_acq};
      ADDR_CR_KI_ACQ: rd_value = {16'd0, cfg_cr_ki_acq};
      ADDR_CR_KP_TRK: rd_value = {16'd0, cfg_cr_kp_trk};
      ADDR_CR_KI_TRK: rd_value = {16'd0, cfg_cr_ki_trk};
      ADDR_CR_LOCK: rd_value = {16'd0, cfg_cr_lock_thr};
      default: begin
        rd_hit   = 1'b0;
        rd_value = 32'd0;
      end
    endcase
  end

endmodule
