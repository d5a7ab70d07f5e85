`include "cnr_defs.vh"

module cnr_eq #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer FF_TAPS = 8
) (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [  `CNR_SHIFT_W-1:0] cfg_lms_mu_train,
    input wire [  `CNR_SHIFT_W-1:0] cfg_lms_mu_dd,
    input wire [              15:0] cfg_train_thr,
    input wire [              15:0] cfg_freeze_hi,
    input wire [              15:0] cfg_freeze_lo,
    input wire [`CNR_TIMEOUT_W-1:0] cfg_train_timeout,

    // timing record
    input wire                           tm_valid,
    input wire [         `CNR_CAR_W-1:0] tm_carrier,
    input wire [                    1:0] tm_count,
    input wire [      `CNR_SAMPLE_W-1:0] tm_i0,
    input wire [      `CNR_SAMPLE_W-1:0] tm_q0,
    input wire [      `CNR_SAMPLE_W-1:0] tm_i1,
    input wire [      `CNR_SAMPLE_W-1:0] tm_q1,
    input wire                           tm_sym,
    input wire                           tm_sym_sel,
    input wire [        `CNR_KIND_W-1:0] tm_kind,
    input wire                           tm_known,
    input wire                           tm_pre_end,
    input wire                           tm_last,
    input wire [         `CNR_BST_W-1:0] tm_state,
    input wire                           tm_launch,
    input wire                           tm_abort,
    input wire [        `CNR_QIDX_W-1:0] tm_qidx,
    input wire [         `CNR_MOD_W-1:0] tm_mod,
    input wire [         `CNR_PAY_W-1:0] tm_payload,
    input wire                           tm_gap,
    input wire                           tm_end,
    input wire [        `CNR_QIDX_W-1:0] tm_end_qidx,
    input wire [         `CNR_OUT_W-1:0] tm_outcome,
    input wire [         `CNR_RSN_W-1:0] tm_reason,
    input wire                           tm_tlock,
    input wire [    `CNR_FRAME_LO_W-1:0] tm_arrival_lo,
    input wire [`CNR_ARRIVAL_FRAC_W-1:0] tm_arrival_frac,

    // rotation from the carrier unit
    input wire [`CNR_SAMPLE_W-1:0] rot_cos,
    input wire [`CNR_SAMPLE_W-1:0] rot_sin,

    // centre sample of the emitted symbol before the rotation, to the carrier unit
    output wire                     eqc_preamble,
    output wire                     eqc_known,
    output wire                     eqc_launch,
    output wire [`CNR_SAMPLE_W-1:0] eqc_x_i,
    output wire [`CNR_SAMPLE_W-1:0] eqc_x_q,

    // equalized record to the carrier unit
    output reg                           eqo_valid,
    output reg [         `CNR_CAR_W-1:0] eqo_carrier,
    output reg                           eqo_sym,
    output reg [      `CNR_SAMPLE_W-1:0] eqo_z_i,
    output reg [      `CNR_SAMPLE_W-1:0] eqo_z_q,
    output reg [                    2:0] eqo_decision,
    output reg [        `CNR_KIND_W-1:0] eqo_kind,
    output reg                           eqo_known,
    output reg                           eqo_pre_end,
    output reg                           eqo_last,
    output reg [         `CNR_BST_W-1:0] eqo_state,
    output reg                           eqo_launch,
    output reg                           eqo_abort,
    output reg [        `CNR_QIDX_W-1:0] eqo_qidx,
    output reg [         `CNR_MOD_W-1:0] eqo_mod,
    output reg [         `CNR_PAY_W-1:0] eqo_payload,
    output reg                           eqo_gap,
    output reg                           eqo_end,
    output reg [        `CNR_QIDX_W-1:0] eqo_end_qidx,
    output reg [         `CNR_OUT_W-1:0] eqo_outcome,
    output reg [         `CNR_RSN_W-1:0] eqo_reason,
    output reg                           eqo_tlock,
    output reg                           eqo_frozen,
    output reg                           eqo_trained,
    output reg [    `CNR_FRAME_LO_W-1:0] eqo_arrival_lo,
    output reg [`CNR_ARRIVAL_FRAC_W-1:0] eqo_arrival_frac
);

  localparam integer CTX_AW = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer CW = 2 * SW;
  localparam integer TAP_W = 24;
  localparam integer CTAP_W = 2 * TAP_W;
  localparam integer CENTRE = 2;
  localparam integer DFE_TAPS = 2;

  // pipeline stages, cycles after the timing record
  localparam integer READ_STAGE = 0;
  localparam integer ROT_STAGE = 5;
  localparam integer OUT_STAGE = 9;
  localparam integer TAP_WRITE_STAGE = 14;

  // unit radius, tap 1.0 and error power 1.0
  localparam signed [SW-1:0] UNIT = `CNR_UNIT;
  localparam signed [SW-1:0] DIAG = 16'sd2896;
  localparam [TAP_W-1:0] TAP_ONE = 24'd4194304;
  localparam [15:0] POWER_ONE = 16'd16384;

  generate
    if (TAP_WRITE_STAGE - READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_loop
      cnr_elab_error_eq_loop_span u_error ();
    end
    if (FF_TAPS < 4 || FF_TAPS > 8) begin : g_bad_taps
      cnr_elab_error_eq_ff_taps u_error ();
    end
  endgenerate

  // late context: taps, decisions and error power
  localparam integer L_TAPS = 0;
  localparam integer L_DFE = L_TAPS + FF_TAPS * CTAP_W;
  localparam integer L_D1V = L_DFE + DFE_TAPS * CTAP_W;
  localparam integer L_D1P = L_D1V + 1;
  localparam integer L_D2V = L_D1P + 3;
  localparam integer L_D2P = L_D2V + 1;
  localparam integer L_POW = L_D2P + 3;
  localparam integer L_FRZ = L_POW + 16;
  localparam integer L_EVER = L_FRZ + 1;
  localparam integer L_TRND = L_EVER + 1;
  localparam integer L_W = L_TRND + 1;

  // record carried beside the datapath up to the output
  localparam integer R_VALID = 0;
  localparam integer R_CAR = R_VALID + 1;
  localparam integer R_SYM = R_CAR + `CNR_CAR_W;
  localparam integer R_KIND = R_SYM + 1;
  localparam integer R_KNOWN = R_KIND + `CNR_KIND_W;
  localparam integer R_PRE = R_KNOWN + 1;
  localparam integer R_LAST = R_PRE + 1;
  localparam integer R_STATE = R_LAST + 1;
  localparam integer R_LAUNCH = R_STATE + `CNR_BST_W;
  localparam integer R_ABORT = R_LAUNCH + 1;
  localparam integer R_QIDX = R_ABORT + 1;
  localparam integer R_MOD = R_QIDX + `CNR_QIDX_W;
  localparam integer R_PAY = R_MOD + `CNR_MOD_W;
  localparam integer R_GAP = R_PAY + `CNR_PAY_W;
  localparam integer R_END = R_GAP + 1;
  localparam integer R_EQIDX = R_END + 1;
  localparam integer R_OUTC = R_EQIDX + `CNR_QIDX_W;
  localparam integer R_RSN = R_OUTC + `CNR_OUT_W;
  localparam integer R_TLOCK = R_RSN + `CNR_RSN_W;
  localparam integer R_FROZEN = R_TLOCK + 1;
  localparam integer R_ARRLO = R_FROZEN + 1;
  localparam integer R_ARRFR = R_ARRLO + `CNR_FRAME_LO_W;
  localparam integer R_SMODE = R_ARRFR + `CNR_ARRIVAL_FRAC_W;
  localparam integer R_W = R_SMODE + 2;

  // control carried to the late write
  localparam integer C_VALID = 0;
  localparam integer C_CAR = C_VALID + 1;
  localparam integer C_INIT = C_CAR + CTX_AW;
  localparam integer C_DEC = C_INIT + 1;
  localparam integer C_LMS = C_DEC + 1;
  localparam integer C_POW = C_LMS + 1;
  localparam integer C_PAYLOAD = C_POW + 1;
  localparam integer C_TRAIN = C_PAYLOAD + 1;
  localparam integer C_MU = C_TRAIN + 1;
  localparam integer C_W = C_MU + `CNR_SHIFT_W;

  // constellation point at position k pi/4, unit 4096
  function [CW-1:0] point;
    input [2:0] position;
    begin
      case (position)
        3'd0: point = {16'sd0, UNIT};
        3'd1: point = {DIAG, DIAG};
        3'd2: point = {UNIT, 16'sd0};
        3'd3: point = {DIAG, -DIAG};
        3'd4: point = {16'sd0, -UNIT};
        3'd5: point = {-DIAG, -DIAG};
        3'd6: point = {-UNIT, 16'sd0};
        default: point = {-DIAG, DIAG};
      endcase
    end
  endfunction

  integer k;

  wire [L_W-1:0] late_rd;

  // stages 0 and 1: T/2 line and symbol bookkeeping
  wire rec_valid;
  wire [CTX_AW-1:0] rec_ctx;
  wire [`CNR_CAR_W-1:0] rec_carrier;
  wire [`CNR_QIDX_W-1:0] rec_qidx;
  wire [`CNR_MOD_W-1:0] rec_mod;
  wire [`CNR_PAY_W-1:0] rec_payload;
  wire [`CNR_MOD_W-1:0] burst_mod_ctx;
  wire [FF_TAPS*CW-1:0] window;
  wire emit;
  wire emit_sym;
  wire [`CNR_KIND_W-1:0] emit_kind;
  wire emit_known;
  wire emit_last;
  wire emit_pre_end;
  wire [`CNR_BST_W-1:0] out_state;
  wire launch_now;
  wire out_abort;
  wire out_gap;
  wire out_end;
  wire [`CNR_QIDX_W-1:0] out_end_qidx;
  wire [`CNR_OUT_W-1:0] out_outcome;
  wire [`CNR_RSN_W-1:0] out_reason;
  wire out_tlock;
  wire [`CNR_FRAME_LO_W-1:0] out_arr_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] out_arr_frac;
  wire training;
  wire lms_on;
  wire power_on;

  cnr_eq_symbol #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .FF_TAPS     (FF_TAPS),
      .CTX_AW      (CTX_AW)
  ) u_symbol (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_train_timeout(cfg_train_timeout),
      .tm_valid         (tm_valid),
      .tm_carrier       (tm_carrier),
      .tm_count         (tm_count),
      .tm_i0            (tm_i0),
      .tm_q0            (tm_q0),
      .tm_i1            (tm_i1),
      .tm_q1            (tm_q1),
      .tm_sym           (tm_sym),
      .tm_sym_sel       (tm_sym_sel),
      .tm_kind          (tm_kind),
      .tm_known         (tm_known),
      .tm_pre_end       (tm_pre_end),
      .tm_last          (tm_last),
      .tm_state         (tm_state),
      .tm_launch        (tm_launch),
      .tm_abort         (tm_abort),
      .tm_qidx          (tm_qidx),
      .tm_mod           (tm_mod),
      .tm_payload       (tm_payload),
      .tm_gap           (tm_gap),
      .tm_end           (tm_end),
      .tm_end_qidx      (tm_end_qidx),
      .tm_outcome       (tm_outcome),
      .tm_reason        (tm_reason),
      .tm_tlock         (tm_tlock),
      .tm_arrival_lo    (tm_arrival_lo),
      .tm_arrival_frac  (tm_arrival_frac),
      .trained          (late_rd[L_TRND]),
      .frozen           (late_rd[L_FRZ]),
      .rec_valid        (rec_valid),
      .rec_ctx          (rec_ctx),
      .rec_carrier      (rec_carrier),
      .rec_qidx         (rec_qidx),
      .rec_mod          (rec_mod),
      .rec_payload      (rec_payload),
      .burst_mod_ctx    (burst_mod_ctx),
      .window           (window),
      .emit             (emit),
      .emit_sym         (emit_sym),
      .emit_kind        (emit_kind),
      .emit_known       (emit_known),
      .emit_last        (emit_last),
      .emit_pre_end     (emit_pre_end),
      .out_state        (out_state),
      .launch_now       (launch_now),
      .out_abort        (out_abort),
      .out_gap          (out_gap),
      .out_end          (out_end),
      .out_end_qidx     (out_end_qidx),
      .out_outcome      (out_outcome),
      .out_reason       (out_reason),
      .out_tlock        (out_tlock),
      .out_arr_lo       (out_arr_lo),
      .out_arr_frac     (out_arr_frac),
      .training         (training),
      .lms_on           (lms_on),
      .power_on         (power_on)
  );

  // late context
  reg              late_wr_en_reg;
  reg [CTX_AW-1:0] late_wr_ctx_reg;
  reg [   L_W-1:0] late_wr_reg;

  cnr_context_ram #(
      .WIDTH       (L_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_late_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (tm_valid),
      .rd_carrier(tm_carrier[CTX_AW-1:0]),
      .rd_data   (late_rd),
      .wr_en     (late_wr_en_reg),
      .wr_carrier(late_wr_ctx_reg),
      .wr_data   (late_wr_reg)
  );

  // side records
  reg [R_W-1:0] record;
  reg [C_W-1:0] control;
  reg [R_W-1:0] record_pipe   [      2:OUT_STAGE-1];
  reg [C_W-1:0] control_pipe  [2:TAP_WRITE_STAGE-1];
  reg [    2:0] known_pos_pipe[      2:OUT_STAGE-1];

  always @(*) begin
    record                               = {R_W{1'b0}};
    record[R_VALID]                      = rec_valid;
    record[R_CAR+:`CNR_CAR_W]            = rec_carrier;
    record[R_SYM]                        = emit_sym;
    record[R_KIND+:`CNR_KIND_W]          = emit_kind;
    record[R_KNOWN]                      = emit_known;
    record[R_PRE]                        = emit_pre_end;
    record[R_LAST]                       = emit_last;
    record[R_STATE+:`CNR_BST_W]          = out_state;
    record[R_LAUNCH]                     = launch_now;
    record[R_ABORT]                      = out_abort;
    record[R_QIDX+:`CNR_QIDX_W]          = rec_qidx;
    record[R_MOD+:`CNR_MOD_W]            = rec_mod;
    record[R_PAY+:`CNR_PAY_W]            = rec_payload;
    record[R_GAP]                        = out_gap;
    record[R_END]                        = out_end;
    record[R_EQIDX+:`CNR_QIDX_W]         = out_end_qidx;
    record[R_OUTC+:`CNR_OUT_W]           = out_outcome;
    record[R_RSN+:`CNR_RSN_W]            = out_reason;
    record[R_TLOCK]                      = out_tlock;
    record[R_FROZEN]                     = late_rd[L_EVER];
    record[R_ARRLO+:`CNR_FRAME_LO_W]     = out_arr_lo;
    record[R_ARRFR+:`CNR_ARRIVAL_FRAC_W] = out_arr_frac;
    record[R_SMODE+:2]                   = burst_mod_ctx;
  end

  always @(*) begin
    control = {C_W{1'b0}};
    control[C_VALID] = rec_valid && (emit || launch_now);
    control[C_CAR+:CTX_AW] = rec_ctx;
    control[C_INIT] = launch_now;
    control[C_DEC] = emit_sym;
    control[C_LMS] = lms_on;
    control[C_POW] = power_on;
    control[C_PAYLOAD] = emit_kind != `CNR_KIND_PREAMBLE;
    control[C_TRAIN] = training;
    control[C_MU+:`CNR_SHIFT_W]  = (emit_kind == `CNR_KIND_PREAMBLE) ? cfg_lms_mu_train : cfg_lms_mu_dd;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 2; k < OUT_STAGE; k = k + 1) begin
        record_pipe[k][R_VALID] <= 1'b0;
      end
      for (k = 2; k < TAP_WRITE_STAGE; k = k + 1) begin
        control_pipe[k][C_VALID] <= 1'b0;
      end
    end else begin
      record_pipe[2][R_VALID] <= record[R_VALID];
      for (k = 3; k < OUT_STAGE; k = k + 1) begin
        record_pipe[k][R_VALID] <= record_pipe[k-1][R_VALID];
      end
      control_pipe[2][C_VALID] <= control[C_VALID];
      for (k = 3; k < TAP_WRITE_STAGE; k = k + 1) begin
        control_pipe[k][C_VALID] <= control_pipe[k-1][C_VALID];
      end
    end
  end

  always @(posedge clk) begin
    record_pipe[2][R_W-1:1]  <= record[R_W-1:1];
    control_pipe[2][C_W-1:1] <= control[C_W-1:1];
    known_pos_pipe[2]        <= emit_known ? 3'd4 : 3'd0;
    for (k = 3; k < OUT_STAGE; k = k + 1) begin
      record_pipe[k][R_W-1:1] <= record_pipe[k-1][R_W-1:1];
      known_pos_pipe[k]       <= known_pos_pipe[k-1];
    end
    for (k = 3; k < TAP_WRITE_STAGE; k = k + 1) begin
      control_pipe[k][C_W-1:1] <= control_pipe[k-1][C_W-1:1];
    end
  end

  // stage 2: datapath side pipes
  reg [ FF_TAPS*CW-1:0] window_pipe[          2:12];
  reg [        L_W-1:0] state_pipe [          2:13];
  reg [DFE_TAPS*CW-1:0] past_pipe  [          2:10];
  reg [         CW-1:0] rot_pipe   [ROT_STAGE+1:10];

  always @(posedge clk) begin
    window_pipe[2] <= window;
    state_pipe[2] <= late_rd;
    past_pipe[2] <= {
      late_rd[L_D2V] ? point(late_rd[L_D2P+:3]) : {CW{1'b0}},
      late_rd[L_D1V] ? point(late_rd[L_D1P+:3]) : {CW{1'b0}}
    };
    for (k = 3; k <= 12; k = k + 1) begin
      window_pipe[k] <= window_pipe[k-1];
    end
    for (k = 3; k <= 13; k = k + 1) begin
      state_pipe[k] <= state_pipe[k-1];
    end
    for (k = 3; k <= 10; k = k + 1) begin
      past_pipe[k] <= past_pipe[k-1];
    end
    rot_pipe[ROT_STAGE+1] <= {rot_sin, rot_cos};
    for (k = ROT_STAGE + 2; k <= 10; k = k + 1) begin
      rot_pipe[k] <= rot_pipe[k-1];
    end
  end

  // stages 2 to 8: feed-forward sum, rotation, feedback and slicer
  wire [SW-1:0] z_re_out;
  wire [SW-1:0] z_im_out;
  wire [   2:0] slice_position;

  cnr_eq_ffsum #(
      .FF_TAPS (FF_TAPS),
      .DFE_TAPS(DFE_TAPS),
      .TAP_W   (TAP_W)
  ) u_ffsum (
      .clk       (clk),
      .window    (window_pipe[2]),
      .ff_taps   (state_pipe[2][L_TAPS+:FF_TAPS*CTAP_W]),
      .fb_taps   (state_pipe[2][L_DFE+:DFE_TAPS*CTAP_W]),
      .past      (past_pipe[2]),
      .rot_cos   (rot_cos),
      .rot_sin   (rot_sin),
      .slice_mode(record_pipe[7][R_SMODE+:2]),
      .z_re      (z_re_out),
      .z_im      (z_im_out),
      .position  (slice_position)
  );

  // stage 2: centre sample and labels of the emitted symbol
  assign eqc_preamble = record_pipe[2][R_VALID] && record_pipe[2][R_SYM] &&
      record_pipe[2][R_KIND+:`CNR_KIND_W] == `CNR_KIND_PREAMBLE;
  assign eqc_known = record_pipe[2][R_KNOWN];
  assign eqc_launch = record_pipe[2][R_VALID] && record_pipe[2][R_LAUNCH];
  assign eqc_x_i = window_pipe[2][CENTRE*CW+:SW];
  assign eqc_x_q = window_pipe[2][CENTRE*CW+SW+:SW];

  wire [R_W-1:0] out_record = record_pipe[OUT_STAGE-1];
  wire           out_known_kind = out_record[R_KIND+:`CNR_KIND_W] != `CNR_KIND_DATA;

  // the record's flags clear with its valid, so that none outlives a one-cycle reset
  always @(posedge clk) begin
    if (!rst_n) begin
      eqo_valid  <= 1'b0;
      eqo_sym    <= 1'b0;
      eqo_launch <= 1'b0;
      eqo_abort  <= 1'b0;
      eqo_end    <= 1'b0;
    end else begin
      eqo_valid  <= out_record[R_VALID];
      eqo_sym    <= out_record[R_VALID] && out_record[R_SYM];
      eqo_launch <= out_record[R_VALID] && out_record[R_LAUNCH];
      eqo_abort  <= out_record[R_VALID] && out_record[R_ABORT];
      eqo_end    <= out_record[R_VALID] && out_record[R_END];
    end
  end

  always @(posedge clk) begin
    eqo_carrier      <= out_record[R_CAR+:`CNR_CAR_W];
    eqo_z_i          <= z_re_out;
    eqo_z_q          <= z_im_out;
    eqo_decision     <= out_known_kind ? known_pos_pipe[OUT_STAGE-1] : slice_position;
    eqo_kind         <= out_record[R_KIND+:`CNR_KIND_W];
    eqo_known        <= out_record[R_KNOWN];
    eqo_pre_end      <= out_record[R_PRE];
    eqo_last         <= out_record[R_LAST];
    eqo_state        <= out_record[R_STATE+:`CNR_BST_W];
    eqo_qidx         <= out_record[R_QIDX+:`CNR_QIDX_W];
    eqo_mod          <= out_record[R_MOD+:`CNR_MOD_W];
    eqo_payload      <= out_record[R_PAY+:`CNR_PAY_W];
    eqo_gap          <= out_record[R_GAP];
    eqo_end_qidx     <= out_record[R_EQIDX+:`CNR_QIDX_W];
    eqo_outcome      <= out_record[R_OUTC+:`CNR_OUT_W];
    eqo_reason       <= out_record[R_RSN+:`CNR_RSN_W];
    eqo_tlock        <= out_record[R_TLOCK];
    eqo_frozen       <= out_record[R_FROZEN];
    eqo_arrival_lo   <= out_record[R_ARRLO+:`CNR_FRAME_LO_W];
    eqo_arrival_frac <= out_record[R_ARRFR+:`CNR_ARRIVAL_FRAC_W];
  end

  // stages 9 to 13: LMS update
  wire [C_W-1:0] control13 = control_pipe[13];
  wire [L_W-1:0] state13 = state_pipe[13];
  wire [FF_TAPS*CTAP_W-1:0] ff_taps_next;
  wire [DFE_TAPS*CTAP_W-1:0] fb_taps_next;
  wire [15:0] power_next;
  wire frozen_next;
  wire trained_next;
  wire [2:0] decision_next;

  cnr_eq_lms #(
      .FF_TAPS (FF_TAPS),
      .DFE_TAPS(DFE_TAPS),
      .TAP_W   (TAP_W),
      .CENTRE  (CENTRE)
  ) u_lms (
      .clk          (clk),
      .cfg_train_thr(cfg_train_thr),
      .cfg_freeze_hi(cfg_freeze_hi),
      .cfg_freeze_lo(cfg_freeze_lo),
      .decision     (eqo_decision),
      .z_i          (eqo_z_i),
      .z_q          (eqo_z_q),
      .rot_cos      (rot_pipe[10][SW-1:0]),
      .rot_sin      (rot_pipe[10][CW-1:SW]),
      .past         (past_pipe[10]),
      .window       (window_pipe[12]),
      .fb_update    (control_pipe[12][C_LMS]),
      .power_update (control_pipe[12][C_POW]),
      .fb_mu        (control_pipe[12][C_MU+:`CNR_SHIFT_W]),
      .power        (state_pipe[12][L_POW+:16]),
      .fb_taps      (state_pipe[12][L_DFE+:DFE_TAPS*CTAP_W]),
      .ff_update    (control13[C_LMS]),
      .power_check  (control13[C_POW]),
      .payload      (control13[C_PAYLOAD]),
      .training     (control13[C_TRAIN]),
      .ff_mu        (control13[C_MU+:`CNR_SHIFT_W]),
      .ff_taps      (state13[L_TAPS+:FF_TAPS*CTAP_W]),
      .frozen       (state13[L_FRZ]),
      .trained      (state13[L_TRND]),
      .ff_taps_next (ff_taps_next),
      .fb_taps_next (fb_taps_next),
      .power_next   (power_next),
      .frozen_next  (frozen_next),
      .trained_next (trained_next),
      .decision_next(decision_next)
  );

  // stage 13: late context word
  reg [L_W-1:0] late_next;

  always @(*) begin
    late_next = state13;
    late_next[L_TAPS+:FF_TAPS*CTAP_W] = ff_taps_next;
    late_next[L_DFE+:DFE_TAPS*CTAP_W] = fb_taps_next;

    if (control13[C_DEC]) begin
      late_next[L_D2V]    = state13[L_D1V];
      late_next[L_D2P+:3] = state13[L_D1P+:3];
      late_next[L_D1V]    = 1'b1;
      late_next[L_D1P+:3] = decision_next;
    end

    late_next[L_POW+:16] = power_next;
    late_next[L_FRZ]     = frozen_next;
    late_next[L_EVER]    = state13[L_EVER] || frozen_next;
    late_next[L_TRND]    = trained_next;

    // launch: centre tap at 1.0, everything else cleared
    if (control13[C_INIT]) begin
      late_next                              = {L_W{1'b0}};
      late_next[L_TAPS+CENTRE*CTAP_W+:TAP_W] = TAP_ONE;
      late_next[L_POW+:16]                   = POWER_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      late_wr_en_reg <= 1'b0;
    end else begin
      late_wr_en_reg <= control13[C_VALID];
    end
  end

  // trained flag after the symbol's own power update, for the carrier unit's check at the end of
  // the preamble; a launch on the record leaves the ending burst's flag
  always @(posedge clk) begin
    late_wr_ctx_reg <= control13[C_CAR+:CTX_AW];
    late_wr_reg     <= late_next;
    eqo_trained     <= trained_next;
  end

endmodule
