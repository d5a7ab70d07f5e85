`include "cnr_defs.vh"

module cnr_eq_symbol #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer FF_TAPS = 8,
    parameter integer CTX_AW = 5
) (
    input wire clk,
    input wire rst_n,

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

    // late context, stage 1
    input wire trained,
    input wire frozen,

    // stage 1 results
    output wire                               rec_valid,
    output wire [                 CTX_AW-1:0] rec_ctx,
    output wire [             `CNR_CAR_W-1:0] rec_carrier,
    output wire [            `CNR_QIDX_W-1:0] rec_qidx,
    output wire [             `CNR_MOD_W-1:0] rec_mod,
    output wire [             `CNR_PAY_W-1:0] rec_payload,
    output wire [             `CNR_MOD_W-1:0] burst_mod_ctx,
    output reg  [FF_TAPS*2*`CNR_SAMPLE_W-1:0] window,
    output reg                                emit,
    output reg                                emit_sym,
    output reg  [            `CNR_KIND_W-1:0] emit_kind,
    output reg                                emit_known,
    output reg                                emit_last,
    output reg                                emit_pre_end,
    output reg  [             `CNR_BST_W-1:0] out_state,
    output reg                                launch_now,
    output reg                                out_abort,
    output reg                                out_gap,
    output reg                                out_end,
    output reg  [            `CNR_QIDX_W-1:0] out_end_qidx,
    output reg  [             `CNR_OUT_W-1:0] out_outcome,
    output reg  [             `CNR_RSN_W-1:0] out_reason,
    output reg                                out_tlock,
    output reg  [        `CNR_FRAME_LO_W-1:0] out_arr_lo,
    output reg  [    `CNR_ARRIVAL_FRAC_W-1:0] out_arr_frac,
    output wire                               training,
    output reg                                lms_on,
    output reg                                power_on
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer CW = 2 * SW;
  localparam integer LINE_N = FF_TAPS - 1;

  // the line is read at stage 0 and written at stage 2
  localparam integer READ_STAGE = 0;
  localparam integer LINE_WRITE_STAGE = 2;

  generate
    if (LINE_WRITE_STAGE - READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_loop
      cnr_elab_error_eq_line_span u_error ();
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

  integer                           j;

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
  reg [E_W-1:0] early_wr;
  reg [1:0] emit_ahead;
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
  reg launch_held;
  reg abort_now;
  reg abort_owed;

  wire ctx_pend = early_rd[E_PEND];
  wire ctx_hold = early_rd[E_HOLD];
  wire ctx_dead = early_rd[E_DEAD];
  wire ctx_lheld = early_rd[E_LHELD];
  wire [1:0] ctx_ahead = {1'b0, early_rd[E_AHEAD]};
  wire [`CNR_TIMEOUT_W-1:0] ctx_train_count = early_rd[E_TCNT+:`CNR_TIMEOUT_W];
  assign training = s1_state_reg == `CNR_BST_TRAINING;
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

    // training timeout, and the timing lock at the end of the preamble. Training may still end on
    // the last preamble symbol by its own error power, which the carrier unit's end-of-preamble
    // check takes from the LMS stage, so a burst still in training is not ended here.
    if (emit && !ctx_hold && training && !trained && emit_kind == `CNR_KIND_PREAMBLE) begin
      train_count = ctx_train_count + 1'b1;
      if (train_count >= cfg_train_timeout) begin
        own_end = 1'b1;
      end
    end
    if (emit && !ctx_hold && emit_pre_end && !timing_locked) begin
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

    // a flush drops whatever the burst still owes. A held last symbol was formed before the flush,
    // so it still leaves with its end
    if (abort_now) begin
      emit        = ctx_hold;
      emit_sym    = ctx_hold;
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

  // early context
  reg              early_wr_en_reg;
  reg [CTX_AW-1:0] early_wr_ctx_reg;
  reg [   E_W-1:0] early_wr_reg;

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

  assign rec_valid     = s1_valid_reg;
  assign rec_ctx       = s1_ctx_reg;
  assign rec_carrier   = s1_carrier_reg;
  assign rec_qidx      = s1_qidx_reg;
  assign rec_mod       = s1_mod_reg;
  assign rec_payload   = s1_payload_reg;
  assign burst_mod_ctx = early_rd[E_MOD+:`CNR_MOD_W];

endmodule
