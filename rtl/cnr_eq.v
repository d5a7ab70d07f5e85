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

    // equalized record to the carrier unit
    output reg                           eqo_valid,
    output reg [         `CNR_CAR_W-1:0] eqo_carrier,
    output reg                           eqo_sym,
    output reg [      `CNR_SAMPLE_W-1:0] eqo_z_i,
    output reg [      `CNR_SAMPLE_W-1:0] eqo_z_q,
    output reg [      `CNR_SAMPLE_W-1:0] eqo_x_i,
    output reg [      `CNR_SAMPLE_W-1:0] eqo_x_q,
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
    output reg [    `CNR_FRAME_LO_W-1:0] eqo_arrival_lo,
    output reg [`CNR_ARRIVAL_FRAC_W-1:0] eqo_arrival_frac
);

  localparam integer CTX_AW = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer CW = 2 * SW;
  localparam integer TAP_W = 24;
  localparam integer CTAP_W = 2 * TAP_W;
  localparam integer CENTRE = 2;
  localparam integer LINE_N = FF_TAPS - 1;
  localparam integer DFE_TAPS = 2;

  // pipeline stages, cycles after the timing record
  localparam integer READ_STAGE = 0;
  localparam integer LINE_WRITE_STAGE = 2;
  localparam integer ROT_STAGE = 5;
  localparam integer OUT_STAGE = 9;
  localparam integer TAP_WRITE_STAGE = 14;

  // unit radius, tap 1.0 and error power 1.0
  localparam signed [SW-1:0] UNIT = `CNR_UNIT;
  localparam signed [SW-1:0] DIAG = 16'sd2896;
  localparam [TAP_W-1:0] TAP_ONE = 24'd4194304;
  localparam [15:0] POWER_ONE = 16'd16384;

  generate
    if (TAP_WRITE_STAGE - READ_STAGE > `CNR_LOOP_SPAN || LINE_WRITE_STAGE - READ_STAGE > `CNR_LOOP_SPAN)
    begin : g_bad_loop
      cnr_elab_error_eq_loop_span u_error ();
    end
    if (FF_TAPS < 4 || FF_TAPS > 8) begin : g_bad_taps
      cnr_elab_error_eq_ff_taps u_error ();
    end
  endgenerate

  // early context: T/2 line and symbol bookkeeping
  localparam integer E_LINE = 0;
  localparam integer E_PEND = E_LINE + LINE_N * CW;
  localparam integer E_PKIND = E_PEND + 1;
  localparam integer E_PKNOWN = E_PKIND + `CNR_KIND_W;
  localparam integer E_PLAST = E_PKNOWN + 1;
  localparam integer E_PPRE = E_PLAST + 1;
  localparam integer E_AHEAD = E_PPRE + 1;
  localparam integer E_HOLD = E_AHEAD + 1;
  localparam integer E_HQIDX = E_HOLD + 1;
  localparam integer E_HTLOCK = E_HQIDX + `CNR_QIDX_W;
  localparam integer E_HARRLO = E_HTLOCK + 1;
  localparam integer E_HARRFR = E_HARRLO + `CNR_FRAME_LO_W;
  localparam integer E_MOD = E_HARRFR + `CNR_ARRIVAL_FRAC_W;
  localparam integer E_BQIDX = E_MOD + `CNR_MOD_W;
  localparam integer E_DEAD = E_BQIDX + `CNR_QIDX_W;
  localparam integer E_TCNT = E_DEAD + 1;
  localparam integer E_LHELD = E_TCNT + `CNR_TIMEOUT_W;
  localparam integer E_LGAP = E_LHELD + 1;
  localparam integer E_AOWED = E_LGAP + 1;
  localparam integer E_W = E_AOWED + 1;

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

  integer                           j;
  integer                           k;

  // stage 1
  reg                               s1_valid_reg;
  reg     [             CTX_AW-1:0] s1_ctx_reg;
  reg     [         `CNR_CAR_W-1:0] s1_carrier_reg;
  reg     [                    1:0] s1_count_reg;
  reg     [                 CW-1:0] s1_new0_reg;
  reg     [                 CW-1:0] s1_new1_reg;
  reg                               s1_sym_reg;
  reg                               s1_sel_reg;
  reg     [        `CNR_KIND_W-1:0] s1_kind_reg;
  reg                               s1_known_reg;
  reg                               s1_pre_end_reg;
  reg                               s1_last_reg;
  reg     [         `CNR_BST_W-1:0] s1_state_reg;
  reg                               s1_launch_reg;
  reg                               s1_abort_reg;
  reg     [        `CNR_QIDX_W-1:0] s1_qidx_reg;
  reg     [         `CNR_MOD_W-1:0] s1_mod_reg;
  reg     [         `CNR_PAY_W-1:0] s1_payload_reg;
  reg                               s1_gap_reg;
  reg                               s1_end_reg;
  reg     [        `CNR_QIDX_W-1:0] s1_end_qidx_reg;
  reg     [         `CNR_OUT_W-1:0] s1_outcome_reg;
  reg     [         `CNR_RSN_W-1:0] s1_reason_reg;
  reg                               s1_tlock_reg;
  reg     [    `CNR_FRAME_LO_W-1:0] s1_arr_lo_reg;
  reg     [`CNR_ARRIVAL_FRAC_W-1:0] s1_arr_frac_reg;

  wire    [                E_W-1:0] early_rd;
  wire    [                L_W-1:0] late_rd;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= tm_valid;
    end
  end

  always @(posedge clk) begin
    s1_ctx_reg      <= tm_carrier[CTX_AW-1:0];
    s1_carrier_reg  <= tm_carrier;
    s1_count_reg    <= tm_count;
    s1_new0_reg     <= {tm_q0, tm_i0};
    s1_new1_reg     <= {tm_q1, tm_i1};
    s1_sym_reg      <= tm_sym;
    s1_sel_reg      <= tm_sym_sel;
    s1_kind_reg     <= tm_kind;
    s1_known_reg    <= tm_known;
    s1_pre_end_reg  <= tm_pre_end;
    s1_last_reg     <= tm_last;
    s1_state_reg    <= tm_state;
    s1_launch_reg   <= tm_launch;
    s1_abort_reg    <= tm_abort;
    s1_qidx_reg     <= tm_qidx;
    s1_mod_reg      <= tm_mod;
    s1_payload_reg  <= tm_payload;
    s1_gap_reg      <= tm_gap;
    s1_end_reg      <= tm_end;
    s1_end_qidx_reg <= tm_end_qidx;
    s1_outcome_reg  <= tm_outcome;
    s1_reason_reg   <= tm_reason;
    s1_tlock_reg    <= tm_tlock;
    s1_arr_lo_reg   <= tm_arrival_lo;
    s1_arr_frac_reg <= tm_arrival_frac;
  end

  // symbol bookkeeping
  reg [(FF_TAPS+1)*CW-1:0] line_words;
  reg [(FF_TAPS+1)*CW-1:0] stream_words;
  reg [CW-1:0] stream[0:FF_TAPS];
  reg [CW-1:0] padded[0:FF_TAPS+2];
  reg [FF_TAPS*CW-1:0] window;
  reg [E_W-1:0] early_wr;
  reg emit;
  reg emit_sym;
  reg [1:0] emit_ahead;
  reg [`CNR_KIND_W-1:0] emit_kind;
  reg emit_known;
  reg emit_last;
  reg emit_pre_end;
  reg out_end;
  reg [`CNR_QIDX_W-1:0] out_end_qidx;
  reg [`CNR_OUT_W-1:0] out_outcome;
  reg [`CNR_RSN_W-1:0] out_reason;
  reg out_tlock;
  reg [`CNR_FRAME_LO_W-1:0] out_arr_lo;
  reg [`CNR_ARRIVAL_FRAC_W-1:0] out_arr_frac;
  reg out_abort;
  reg [`CNR_BST_W-1:0] out_state;
  reg pend_valid;
  reg [`CNR_KIND_W-1:0] pend_kind;
  reg pend_known;
  reg pend_last;
  reg pend_pre_end;
  reg [1:0] pend_ahead;
  reg hold;
  reg dead;
  reg [`CNR_QIDX_W-1:0] dead_qidx;
  reg [`CNR_TIMEOUT_W-1:0] train_count;
  reg [`CNR_MOD_W-1:0] burst_mod;
  reg [`CNR_QIDX_W-1:0] burst_qidx;
  reg swallow_end;
  reg own_end;
  reg [`CNR_RSN_W-1:0] own_reason;
  reg lms_on;
  reg power_on;
  reg launch_now;
  reg launch_held;
  reg abort_now;
  reg abort_owed;
  reg out_gap;

  wire trained = late_rd[L_TRND];
  wire frozen = late_rd[L_FRZ];
  wire ctx_pend = early_rd[E_PEND];
  wire ctx_hold = early_rd[E_HOLD];
  wire ctx_dead = early_rd[E_DEAD];
  wire ctx_lheld = early_rd[E_LHELD];
  wire [1:0] ctx_ahead = {1'b0, early_rd[E_AHEAD]};
  wire [`CNR_TIMEOUT_W-1:0] ctx_train_count = early_rd[E_TCNT+:`CNR_TIMEOUT_W];
  wire training = s1_state_reg == `CNR_BST_TRAINING;
  wire timing_locked = s1_state_reg != `CNR_BST_IDLE && s1_state_reg != `CNR_BST_TIMING;
  wire [1:0] strobe_ahead = s1_count_reg - 2'd1 - {1'b0, s1_sel_reg};

  // interpolants newest first, then the stored line
  // a record never carries three interpolants (a_count_range), so count 3 takes the arm of count 0
  always @(*) begin
    line_words = {{(2 * CW) {1'b0}}, early_rd[E_LINE+:LINE_N*CW]};
    case (s1_count_reg)
      2'd1: stream_words = {line_words[0+:FF_TAPS*CW], s1_new0_reg};
      2'd2: stream_words = {line_words[0+:LINE_N*CW], s1_new0_reg, s1_new1_reg};
      default: stream_words = line_words;
    endcase
    for (j = 0; j <= FF_TAPS; j = j + 1) begin
      stream[j] = stream_words[j*CW+:CW];
    end
    for (j = 0; j < FF_TAPS + 3; j = j + 1) begin
      padded[j] = (j < 2) ? {CW{1'b0}} : stream[j-2];
    end
  end

  // the pending symbol sits at the centre tap once two interpolants follow it;
  // a burst end flushes it earlier with zeros in place of the missing ones
  always @(*) begin
    emit         = 1'b0;
    emit_ahead   = 2'd0;
    emit_kind    = early_rd[E_PKIND+:`CNR_KIND_W];
    emit_known   = early_rd[E_PKNOWN];
    emit_last    = early_rd[E_PLAST];
    emit_pre_end = early_rd[E_PPRE];
    out_end      = 1'b0;
    out_end_qidx = s1_end_qidx_reg;
    out_outcome  = s1_outcome_reg;
    out_reason   = s1_reason_reg;
    out_tlock    = s1_tlock_reg;
    out_arr_lo   = s1_arr_lo_reg;
    out_arr_frac = s1_arr_frac_reg;
    out_abort    = s1_abort_reg;
    pend_valid   = ctx_pend && !ctx_dead;
    pend_kind    = early_rd[E_PKIND+:`CNR_KIND_W];
    pend_known   = early_rd[E_PKNOWN];
    pend_last    = early_rd[E_PLAST];
    pend_pre_end = early_rd[E_PPRE];
    pend_ahead   = ctx_ahead;
    hold         = 1'b0;
    dead         = ctx_dead;
    dead_qidx    = early_rd[E_BQIDX+:`CNR_QIDX_W];
    train_count  = ctx_train_count;
    burst_mod    = early_rd[E_MOD+:`CNR_MOD_W];
    burst_qidx   = early_rd[E_BQIDX+:`CNR_QIDX_W];
    swallow_end  = 1'b0;
    own_end      = 1'b0;
    own_reason   = `CNR_RSN_TRAINING;
    out_state    = (training && trained) ? `CNR_BST_TRACKING : s1_state_reg;
    launch_held  = 1'b0;
    out_gap      = s1_gap_reg || (ctx_lheld && early_rd[E_LGAP]);

    // a flush on the visit that completes a held launch belongs to the new burst, one visit later
    abort_owed   = s1_abort_reg && ctx_hold && ctx_lheld;
    abort_now    = (s1_abort_reg && !abort_owed) || early_rd[E_AOWED];

    // held end of a found burst: flush its last symbol
    if (ctx_hold) begin
      emit         = 1'b1;
      emit_ahead   = ctx_ahead + s1_count_reg;
      out_end      = 1'b1;
      out_end_qidx = early_rd[E_HQIDX+:`CNR_QIDX_W];
      out_outcome  = `CNR_OUT_FOUND;
      out_reason   = `CNR_RSN_NONE;
      out_tlock    = early_rd[E_HTLOCK];
      out_arr_lo   = early_rd[E_HARRLO+:`CNR_FRAME_LO_W];
      out_arr_frac = early_rd[E_HARRFR+:`CNR_ARRIVAL_FRAC_W];
      pend_valid   = 1'b0;
    end else if (pend_valid && ctx_ahead + s1_count_reg >= 2'd2) begin
      emit       = 1'b1;
      emit_ahead = ctx_ahead + s1_count_reg;
      pend_valid = 1'b0;
    end else if (pend_valid) begin
      pend_ahead = ctx_ahead + s1_count_reg;
    end

    // training timeout and handoff check at the end of the preamble
    if (emit && !ctx_hold && training && !trained) begin
      train_count = ctx_train_count + 1'b1;
      if (train_count >= cfg_train_timeout) begin
        own_end = 1'b1;
      end
    end
    if (emit && !ctx_hold && emit_pre_end && out_state != `CNR_BST_TRACKING) begin
      own_end = 1'b1;
    end
    if (!timing_locked) begin
      own_reason = `CNR_RSN_TIMING;
    end
    if (own_end && !s1_end_reg && !abort_now) begin
      out_end      = 1'b1;
      out_end_qidx = burst_qidx;
      out_outcome  = `CNR_OUT_MISSED;
      out_reason   = own_reason;
      out_tlock    = timing_locked;
      dead         = 1'b1;
      pend_valid   = 1'b0;
    end
    emit_sym = emit && !(own_end && !s1_end_reg);

    // end from the timing unit, swallowed for a burst this unit already ended
    if (s1_end_reg && dead) begin
      swallow_end = 1'b1;
      if (s1_end_qidx_reg == dead_qidx) begin
        dead = 1'b0;
      end
    end

    // the symbol of a launch record still belongs to the ending burst
    if (s1_sym_reg && !dead) begin
      pend_valid   = 1'b1;
      pend_kind    = s1_kind_reg;
      pend_known   = s1_known_reg;
      pend_last    = s1_last_reg;
      pend_pre_end = s1_pre_end_reg;
      pend_ahead   = strobe_ahead;
    end
    if (s1_end_reg && !swallow_end) begin
      if (s1_outcome_reg == `CNR_OUT_FOUND && pend_valid && !emit) begin
        emit         = 1'b1;
        emit_sym     = 1'b1;
        emit_ahead   = pend_ahead;
        emit_kind    = pend_kind;
        emit_known   = pend_known;
        emit_last    = pend_last;
        emit_pre_end = pend_pre_end;
        pend_valid   = 1'b0;
        out_end      = 1'b1;
      end else if (s1_outcome_reg == `CNR_OUT_FOUND && pend_valid) begin
        hold = 1'b1;
      end else begin
        pend_valid = 1'b0;
        out_end    = 1'b1;
      end
    end

    // the launch waits for a held last symbol, so it leaves after that symbol's end
    launch_held = s1_launch_reg && hold;
    launch_now  = (s1_launch_reg && !hold) || ctx_lheld;
    if (launch_now) begin
      pend_valid  = 1'b0;
      dead        = 1'b0;
      train_count = {`CNR_TIMEOUT_W{1'b0}};
      burst_mod   = s1_mod_reg;
      burst_qidx  = s1_qidx_reg;
    end

    // a flush drops whatever the burst still owes
    if (abort_now) begin
      emit        = 1'b0;
      emit_sym    = 1'b0;
      pend_valid  = 1'b0;
      hold        = 1'b0;
      launch_held = 1'b0;
      out_abort   = !ctx_dead || early_rd[E_AOWED];
      dead        = 1'b0;
    end else begin
      out_abort = 1'b0;
    end

    lms_on = emit_sym && !launch_now && timing_locked &&
        (emit_kind == `CNR_KIND_PREAMBLE || !frozen);
    power_on = emit_sym && !launch_now && timing_locked;
  end

  // window with the emitted symbol at the centre tap
  always @(*) begin
    for (j = 0; j < FF_TAPS; j = j + 1) begin
      case (emit_ahead)
        2'd0: window[j*CW+:CW] = padded[j];
        2'd1: window[j*CW+:CW] = padded[j+1];
        2'd2: window[j*CW+:CW] = padded[j+2];
        default: window[j*CW+:CW] = padded[j+3];
      endcase
    end
  end

  always @(*) begin
    early_wr = {E_W{1'b0}};
    for (j = 0; j < LINE_N; j = j + 1) begin
      early_wr[E_LINE+j*CW+:CW] = stream[j];
    end
    early_wr[E_PEND]                        = pend_valid;
    early_wr[E_PKIND+:`CNR_KIND_W]          = pend_kind;
    early_wr[E_PKNOWN]                      = pend_known;
    early_wr[E_PLAST]                       = pend_last;
    early_wr[E_PPRE]                        = pend_pre_end;
    early_wr[E_AHEAD]                       = pend_ahead[0];
    early_wr[E_HOLD]                        = hold;
    early_wr[E_HQIDX+:`CNR_QIDX_W]          = s1_end_qidx_reg;
    early_wr[E_HTLOCK]                      = s1_tlock_reg;
    early_wr[E_HARRLO+:`CNR_FRAME_LO_W]     = s1_arr_lo_reg;
    early_wr[E_HARRFR+:`CNR_ARRIVAL_FRAC_W] = s1_arr_frac_reg;
    early_wr[E_MOD+:`CNR_MOD_W]             = burst_mod;
    early_wr[E_BQIDX+:`CNR_QIDX_W]          = burst_qidx;
    early_wr[E_DEAD]                        = dead;
    early_wr[E_TCNT+:`CNR_TIMEOUT_W]        = train_count;
    early_wr[E_LHELD]                       = launch_held;
    early_wr[E_LGAP]                        = s1_gap_reg;
    early_wr[E_AOWED]                       = abort_owed;
  end

  // contexts
  reg              early_wr_en_reg;
  reg [CTX_AW-1:0] early_wr_ctx_reg;
  reg [   E_W-1:0] early_wr_reg;
  reg              late_wr_en_reg;
  reg [CTX_AW-1:0] late_wr_ctx_reg;
  reg [   L_W-1:0] late_wr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      early_wr_en_reg <= 1'b0;
    end else begin
      early_wr_en_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    early_wr_ctx_reg <= s1_ctx_reg;
    early_wr_reg     <= early_wr;
  end

  cnr_context_ram #(
      .WIDTH       (E_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_early_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (tm_valid),
      .rd_carrier(tm_carrier[CTX_AW-1:0]),
      .rd_data   (early_rd),
      .wr_en     (early_wr_en_reg),
      .wr_carrier(early_wr_ctx_reg),
      .wr_data   (early_wr_reg)
  );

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
    record[R_VALID]                      = s1_valid_reg;
    record[R_CAR+:`CNR_CAR_W]            = s1_carrier_reg;
    record[R_SYM]                        = emit_sym;
    record[R_KIND+:`CNR_KIND_W]          = emit_kind;
    record[R_KNOWN]                      = emit_known;
    record[R_PRE]                        = emit_pre_end;
    record[R_LAST]                       = emit_last;
    record[R_STATE+:`CNR_BST_W]          = out_state;
    record[R_LAUNCH]                     = launch_now;
    record[R_ABORT]                      = out_abort;
    record[R_QIDX+:`CNR_QIDX_W]          = s1_qidx_reg;
    record[R_MOD+:`CNR_MOD_W]            = s1_mod_reg;
    record[R_PAY+:`CNR_PAY_W]            = s1_payload_reg;
    record[R_GAP]                        = out_gap;
    record[R_END]                        = out_end;
    record[R_EQIDX+:`CNR_QIDX_W]         = out_end_qidx;
    record[R_OUTC+:`CNR_OUT_W]           = out_outcome;
    record[R_RSN+:`CNR_RSN_W]            = out_reason;
    record[R_TLOCK]                      = out_tlock;
    record[R_FROZEN]                     = late_rd[L_EVER];
    record[R_ARRLO+:`CNR_FRAME_LO_W]     = out_arr_lo;
    record[R_ARRFR+:`CNR_ARRIVAL_FRAC_W] = out_arr_frac;
    record[R_SMODE+:2]                   = early_rd[E_MOD+:`CNR_MOD_W];
  end

  always @(*) begin
    control = {C_W{1'b0}};
    control[C_VALID] = s1_valid_reg && (emit || launch_now);
    control[C_CAR+:CTX_AW] = s1_ctx_reg;
    control[C_INIT] = launch_now;
    control[C_DEC] = emit_sym;
    control[C_LMS] = lms_on;
    control[C_POW] = power_on;
    control[C_PAYLOAD] = emit_kind != `CNR_KIND_PREAMBLE;
    control[C_TRAIN] = training;
    control[C_MU+:`CNR_SHIFT_W]  = (emit_kind == `CNR_KIND_DATA) ? cfg_lms_mu_dd : cfg_lms_mu_train;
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
  wire [SW-1:0] centre_re_out;
  wire [SW-1:0] centre_im_out;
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
      .centre    (window_pipe[ROT_STAGE][CENTRE*CW+:CW]),
      .rot_cos   (rot_cos),
      .rot_sin   (rot_sin),
      .slice_mode(record_pipe[7][R_SMODE+:2]),
      .z_re      (z_re_out),
      .z_im      (z_im_out),
      .x_re      (centre_re_out),
      .x_im      (centre_im_out),
      .position  (slice_position)
  );

  wire [R_W-1:0] out_record = record_pipe[OUT_STAGE-1];
  wire           out_known_kind = out_record[R_KIND+:`CNR_KIND_W] != `CNR_KIND_DATA;

  always @(posedge clk) begin
    if (!rst_n) begin
      eqo_valid <= 1'b0;
    end else begin
      eqo_valid <= out_record[R_VALID];
    end
  end

  always @(posedge clk) begin
    eqo_carrier      <= out_record[R_CAR+:`CNR_CAR_W];
    eqo_sym          <= out_record[R_VALID] && out_record[R_SYM];
    eqo_z_i          <= z_re_out;
    eqo_z_q          <= z_im_out;
    eqo_x_i          <= centre_re_out;
    eqo_x_q          <= centre_im_out;
    eqo_decision     <= out_known_kind ? known_pos_pipe[OUT_STAGE-1] : slice_position;
    eqo_kind         <= out_record[R_KIND+:`CNR_KIND_W];
    eqo_known        <= out_record[R_KNOWN];
    eqo_pre_end      <= out_record[R_PRE];
    eqo_last         <= out_record[R_LAST];
    eqo_state        <= out_record[R_STATE+:`CNR_BST_W];
    eqo_launch       <= out_record[R_VALID] && out_record[R_LAUNCH];
    eqo_abort        <= out_record[R_VALID] && out_record[R_ABORT];
    eqo_qidx         <= out_record[R_QIDX+:`CNR_QIDX_W];
    eqo_mod          <= out_record[R_MOD+:`CNR_MOD_W];
    eqo_payload      <= out_record[R_PAY+:`CNR_PAY_W];
    eqo_gap          <= out_record[R_GAP];
    eqo_end          <= out_record[R_VALID] && out_record[R_END];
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

  always @(posedge clk) begin
    late_wr_ctx_reg <= control13[C_CAR+:CTX_AW];
    late_wr_reg     <= late_next;
  end

endmodule
