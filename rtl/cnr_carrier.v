`include "cnr_defs.vh"

module cnr_carrier #(
    parameter integer NUM_CARRIERS = 32
) (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_trk,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_trk,
    input wire [               15:0] cfg_cr_lock_thr,
    input wire [   `CNR_PHASE_W-1:0] cfg_capture_limit,

    // timing record head
    input wire                    tm_valid,
    // the context index takes the low bits, the slot index never exceeds the carrier count
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `CNR_CAR_W-1:0] tm_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    tm_launch,
    input wire [`CNR_PHASE_W-1:0] tm_freq,

    // rotation to the equalizer
    output reg [`CNR_SAMPLE_W-1:0] rot_cos,
    output reg [`CNR_SAMPLE_W-1:0] rot_sin,

    // equalized record
    input wire                           eqo_valid,
    input wire [         `CNR_CAR_W-1:0] eqo_carrier,
    input wire                           eqo_sym,
    input wire [      `CNR_SAMPLE_W-1:0] eqo_z_i,
    input wire [      `CNR_SAMPLE_W-1:0] eqo_z_q,
    input wire [                    2:0] eqo_decision,
    input wire [        `CNR_KIND_W-1:0] eqo_kind,
    input wire                           eqo_known,
    input wire                           eqo_pre_end,
    input wire                           eqo_last,
    input wire [         `CNR_BST_W-1:0] eqo_state,
    input wire                           eqo_launch,
    input wire                           eqo_abort,
    input wire [        `CNR_QIDX_W-1:0] eqo_qidx,
    input wire [         `CNR_MOD_W-1:0] eqo_mod,
    input wire [         `CNR_PAY_W-1:0] eqo_payload,
    input wire                           eqo_gap,
    input wire                           eqo_end,
    input wire [        `CNR_QIDX_W-1:0] eqo_end_qidx,
    input wire [         `CNR_OUT_W-1:0] eqo_outcome,
    input wire [         `CNR_RSN_W-1:0] eqo_reason,
    input wire                           eqo_tlock,
    input wire                           eqo_frozen,
    input wire [    `CNR_FRAME_LO_W-1:0] eqo_arrival_lo,
    input wire [`CNR_ARRIVAL_FRAC_W-1:0] eqo_arrival_frac,

    // symbol record to the output unit
    output reg                           sym_valid,
    output reg [         `CNR_CAR_W-1:0] sym_carrier,
    output reg                           sym_strobe,
    output reg [        `CNR_KIND_W-1:0] sym_kind,
    output reg [      `CNR_SAMPLE_W-1:0] sym_i,
    output reg [      `CNR_SAMPLE_W-1:0] sym_q,
    output reg                           sym_last,
    output reg                           sym_launch,
    output reg                           sym_abort,
    output reg [        `CNR_QIDX_W-1:0] sym_qidx,
    output reg [         `CNR_PAY_W-1:0] sym_payload,
    output reg                           sym_gap,
    output reg                           sym_end,
    output reg [        `CNR_QIDX_W-1:0] sym_end_qidx,
    output reg [         `CNR_OUT_W-1:0] sym_outcome,
    output reg [         `CNR_RSN_W-1:0] sym_reason,
    output reg                           sym_tlock,
    output reg                           sym_clock,
    output reg                           sym_frozen,
    output reg [        `CNR_SLIP_W-1:0] sym_slips,
    output reg [       `CNR_PHASE_W-1:0] sym_fine_freq,
    output reg [    `CNR_FRAME_LO_W-1:0] sym_arrival_lo,
    output reg [`CNR_ARRIVAL_FRAC_W-1:0] sym_arrival_frac
);

  localparam integer CTX_AW = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer WIDE = 40;
  localparam integer THETA_W = 24;
  localparam integer FREQ_W = 24;
  localparam integer UNWRAP_W = 28;
  localparam integer FIT_N_W = 9;
  localparam integer SUM_W = 24;
  localparam integer TRI_W = 32;
  localparam integer AMB_W = 24;
  localparam integer PIL_W = 18;
  localparam integer ERR_W = 17;

  // pipeline stages, cycles after the timing record
  localparam integer THETA_READ_STAGE = 0;
  localparam integer IN_STAGE = 9;
  localparam integer LOOP_READ_STAGE = IN_STAGE - 1;
  localparam integer LOOP_WRITE_STAGE = 14;
  localparam integer STATUS_READ_STAGE = 19;
  localparam integer STATUS_WRITE_STAGE = 21;
  localparam integer FREQ_READ_STAGE = 11;
  localparam integer OUT_STAGE = 21;

  generate
    if (LOOP_WRITE_STAGE - THETA_READ_STAGE > `CNR_LOOP_SPAN ||
        LOOP_WRITE_STAGE - LOOP_READ_STAGE > `CNR_LOOP_SPAN ||
        STATUS_WRITE_STAGE - STATUS_READ_STAGE > `CNR_LOOP_SPAN ||
        STATUS_WRITE_STAGE - FREQ_READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_loop
      cnr_elab_error_carrier_loop_span u_error ();
    end
  endgenerate

  // cos(pi/4) * 4096
  localparam signed [15:0] DIAG = 16'sd2896;

  // loop context beside the phase
  `include "cnr_carrier_ctx.vh"

  // status context, written after the end-of-preamble checks
  localparam integer S_DEAD = 0;
  localparam integer S_QIDX = S_DEAD + 1;
  localparam integer S_FINE = S_QIDX + `CNR_QIDX_W;
  localparam integer S_W = S_FINE + `CNR_PHASE_W;

  integer k;

  function [ERR_W-1:0] sat_error;
    input signed [WIDE-1:0] value;
    begin
      if (value > 40'sd65535) begin
        sat_error = 17'h0ffff;
      end else if (value < -40'sd65536) begin
        sat_error = 17'h10000;
      end else begin
        sat_error = value[ERR_W-1:0];
      end
    end
  endfunction

  // head of the record
  reg                    head_valid_pipe [       1:OUT_STAGE-1];
  reg [      CTX_AW-1:0] head_ctx_pipe   [1:LOOP_WRITE_STAGE-1];
  reg                    head_launch_pipe[1:LOOP_WRITE_STAGE-1];
  reg [`CNR_PHASE_W-1:0] head_freq_pipe  [1:LOOP_WRITE_STAGE-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 1; k < OUT_STAGE; k = k + 1) begin
        head_valid_pipe[k] <= 1'b0;
      end
    end else begin
      head_valid_pipe[1] <= tm_valid;
      for (k = 2; k < OUT_STAGE; k = k + 1) begin
        head_valid_pipe[k] <= head_valid_pipe[k-1];
      end
    end
  end

  always @(posedge clk) begin
    head_ctx_pipe[1]    <= tm_carrier[CTX_AW-1:0];
    head_launch_pipe[1] <= tm_launch;
    head_freq_pipe[1]   <= tm_freq;
    for (k = 2; k < LOOP_WRITE_STAGE; k = k + 1) begin
      head_ctx_pipe[k]    <= head_ctx_pipe[k-1];
      head_launch_pipe[k] <= head_launch_pipe[k-1];
      head_freq_pipe[k]   <= head_freq_pipe[k-1];
    end
  end

  // phase and rotation
  wire [THETA_W-1:0] theta_rd;
  reg  [THETA_W-1:0] theta_pipe[1:12];
  wire [     SW-1:0] table_cos;
  wire [     SW-1:0] table_sin;

  cnr_carrier_sincos u_sincos (
      .clk    (clk),
      .phase  (theta_rd[THETA_W-1-:11]),
      .cos_out(table_cos),
      .sin_out(table_sin)
  );

  always @(posedge clk) begin
    rot_cos       <= table_cos;
    rot_sin       <= table_sin;
    theta_pipe[2] <= theta_rd;
    for (k = 3; k <= 12; k = k + 1) begin
      theta_pipe[k] <= theta_pipe[k-1];
    end
  end

  // stage 9: detector inputs
  wire        [  M_W-1:0] loop_rd;

  wire signed [     SW:0] zi = {eqo_z_q[SW-1], eqo_z_q};
  wire signed [     SW:0] zr = {eqo_z_i[SW-1], eqo_z_i};
  wire        [      2:0] block_count = loop_rd[M_NPIL+:3];

  reg signed  [ERR_W-1:0] axis_err_reg;
  reg signed  [ERR_W-1:0] diag_err_reg;
  reg                     diagonal_reg;
  reg         [PIL_W-1:0] block_re_reg;
  reg         [PIL_W-1:0] block_im_reg;
  reg         [AMB_W-1:0] amb_re_reg;
  reg         [AMB_W-1:0] amb_im_reg;
  reg signed  [PIL_W-1:0] block_re;
  reg signed  [PIL_W-1:0] block_im;
  reg signed  [AMB_W-1:0] amb_re;
  reg signed  [AMB_W-1:0] amb_im;
  reg         [  M_W-1:0] loop10_reg;

  // axis references give the error without a multiply
  always @(*) begin
    block_re = {PIL_W{1'b0}};
    block_im = {PIL_W{1'b0}};
    if (block_count != 3'd0) begin
      block_re = loop_rd[M_BR+:PIL_W];
      block_im = loop_rd[M_BI+:PIL_W];
    end
    if (eqo_known) begin
      block_re = block_re - {{(PIL_W - SW) {eqo_z_i[SW-1]}}, eqo_z_i};
      block_im = block_im - {{(PIL_W - SW) {eqo_z_q[SW-1]}}, eqo_z_q};
    end else begin
      block_re = block_re + {{(PIL_W - SW) {eqo_z_i[SW-1]}}, eqo_z_i};
      block_im = block_im + {{(PIL_W - SW) {eqo_z_q[SW-1]}}, eqo_z_q};
    end
    amb_re = loop_rd[M_AR+:AMB_W];
    amb_im = loop_rd[M_AI+:AMB_W];
    if (eqo_known) begin
      amb_re = amb_re - {{(AMB_W - SW) {eqo_z_i[SW-1]}}, eqo_z_i};
      amb_im = amb_im - {{(AMB_W - SW) {eqo_z_q[SW-1]}}, eqo_z_q};
    end else begin
      amb_re = amb_re + {{(AMB_W - SW) {eqo_z_i[SW-1]}}, eqo_z_i};
      amb_im = amb_im + {{(AMB_W - SW) {eqo_z_q[SW-1]}}, eqo_z_q};
    end
  end

  always @(posedge clk) begin
    case (eqo_decision)
      3'd0: axis_err_reg <= zi;
      3'd2: axis_err_reg <= -zr;
      3'd4: axis_err_reg <= -zi;
      default: axis_err_reg <= zr;
    endcase
    case (eqo_decision)
      3'd1: diag_err_reg <= zi - zr;
      3'd3: diag_err_reg <= -zi - zr;
      3'd5: diag_err_reg <= zr - zi;
      default: diag_err_reg <= zi + zr;
    endcase
    diagonal_reg <= eqo_decision[0];
    block_re_reg <= block_re;
    block_im_reg <= block_im;
    amb_re_reg   <= amb_re;
    amb_im_reg   <= amb_im;
    loop10_reg   <= loop_rd;
  end

  // record beside the loop
  localparam integer R_VALID = 0;
  localparam integer R_CAR = R_VALID + 1;
  localparam integer R_SYM = R_CAR + `CNR_CAR_W;
  localparam integer R_ZI = R_SYM + 1;
  localparam integer R_ZQ = R_ZI + SW;
  localparam integer R_KIND = R_ZQ + SW;
  localparam integer R_KNOWN = R_KIND + `CNR_KIND_W;
  localparam integer R_PRE = R_KNOWN + 1;
  localparam integer R_LAST = R_PRE + 1;
  localparam integer R_LAUNCH = R_LAST + 1;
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
  localparam integer R_W = R_ARRFR + `CNR_ARRIVAL_FRAC_W;

  reg [R_W-1:0] record;
  reg [R_W-1:0] record_pipe[10:OUT_STAGE-1];

  always @(*) begin
    record                               = {R_W{1'b0}};
    record[R_VALID]                      = eqo_valid;
    record[R_CAR+:`CNR_CAR_W]            = eqo_carrier;
    record[R_SYM]                        = eqo_sym;
    record[R_ZI+:SW]                     = eqo_z_i;
    record[R_ZQ+:SW]                     = eqo_z_q;
    record[R_KIND+:`CNR_KIND_W]          = eqo_kind;
    record[R_KNOWN]                      = eqo_known;
    record[R_PRE]                        = eqo_pre_end;
    record[R_LAST]                       = eqo_last;
    record[R_LAUNCH]                     = eqo_launch;
    record[R_ABORT]                      = eqo_abort;
    record[R_QIDX+:`CNR_QIDX_W]          = eqo_qidx;
    record[R_MOD+:`CNR_MOD_W]            = eqo_mod;
    record[R_PAY+:`CNR_PAY_W]            = eqo_payload;
    record[R_GAP]                        = eqo_gap;
    record[R_END]                        = eqo_end;
    record[R_EQIDX+:`CNR_QIDX_W]         = eqo_end_qidx;
    record[R_OUTC+:`CNR_OUT_W]           = eqo_outcome;
    record[R_RSN+:`CNR_RSN_W]            = eqo_reason;
    record[R_TLOCK]                      = eqo_tlock;
    record[R_FROZEN]                     = eqo_frozen;
    record[R_ARRLO+:`CNR_FRAME_LO_W]     = eqo_arrival_lo;
    record[R_ARRFR+:`CNR_ARRIVAL_FRAC_W] = eqo_arrival_frac;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 10; k < OUT_STAGE; k = k + 1) begin
        record_pipe[k][R_VALID] <= 1'b0;
      end
    end else begin
      record_pipe[10][R_VALID] <= record[R_VALID];
      for (k = 11; k < OUT_STAGE; k = k + 1) begin
        record_pipe[k][R_VALID] <= record_pipe[k-1][R_VALID];
      end
    end
  end

  always @(posedge clk) begin
    record_pipe[10][R_W-1:1] <= record[R_W-1:1];
    for (k = 11; k < OUT_STAGE; k = k + 1) begin
      record_pipe[k][R_W-1:1] <= record_pipe[k-1][R_W-1:1];
    end
  end

  // stage 10: phase error, sectors
  reg signed [ WIDE-1:0] diag_prod;
  reg signed [ERR_W-1:0] err_reg;
  reg        [      1:0] sector_mode;
  // the known preamble fixes the absolute phase, so the seed and the ambiguity check both use 1/8-cycle
  // sectors whatever the modulation
  wire       [      1:0] amb_mode = 2'd2;
  wire       [      2:0] block_position;
  wire       [      2:0] amb_position;

  always @(*) begin
    diag_prod = ($signed(diag_err_reg) * DIAG + 40'sd2048) >>> 12;
    case (loop10_reg[M_MOD+:`CNR_MOD_W])
      `CNR_MOD_BPSK: sector_mode = 2'd0;
      `CNR_MOD_QPSK: sector_mode = 2'd3;
      default:       sector_mode = 2'd2;
    endcase
  end

  always @(posedge clk) begin
    err_reg <= diagonal_reg ? sat_error(diag_prod) : axis_err_reg;
  end

  cnr_eq_slicer #(
      .WIDTH(SW)
  ) u_block_sector (
      .clk     (clk),
      .mode    (sector_mode),
      .in_i    (block_re_reg[PIL_W-1-:SW]),
      .in_q    (block_im_reg[PIL_W-1-:SW]),
      .position(block_position)
  );

  cnr_eq_slicer #(
      .WIDTH(SW)
  ) u_amb_sector (
      .clk     (clk),
      .mode    (amb_mode),
      .in_i    (amb_re_reg[AMB_W-1-:SW]),
      .in_q    (amb_im_reg[AMB_W-1-:SW]),
      .position(amb_position)
  );

  // stages 11 to 13: loop filter, slips, lock and fit sums
  wire [FREQ_W:0] freq_load_rd;
  wire [M_W-1:0] loop_next;
  wire [THETA_W-1:0] theta_next;
  wire [`CNR_SLIP_W-1:0] slips_next;
  wire [2:0] amb_position13;
  wire freq_used;

  cnr_carrier_loop #(
      .THETA_W (THETA_W),
      .FREQ_W  (FREQ_W),
      .UNWRAP_W(UNWRAP_W),
      .FIT_N_W (FIT_N_W),
      .SUM_W   (SUM_W),
      .TRI_W   (TRI_W),
      .AMB_W   (AMB_W),
      .PIL_W   (PIL_W),
      .ERR_W   (ERR_W),
      .LOOP_W  (M_W)
  ) u_loop (
      .clk            (clk),
      .cfg_cr_kp_acq  (cfg_cr_kp_acq),
      .cfg_cr_ki_acq  (cfg_cr_ki_acq),
      .cfg_cr_kp_trk  (cfg_cr_kp_trk),
      .cfg_cr_ki_trk  (cfg_cr_ki_trk),
      .cfg_cr_lock_thr(cfg_cr_lock_thr),
      .loop_state     (loop10_reg),
      .block_re       (block_re_reg),
      .block_im       (block_im_reg),
      .amb_re         (amb_re_reg),
      .amb_im         (amb_im_reg),
      .err            (err_reg),
      .block_position (block_position),
      .amb_position   (amb_position),
      .sym11          (record_pipe[11][R_SYM]),
      .kind11         (record_pipe[11][R_KIND+:`CNR_KIND_W]),
      .sym12          (record_pipe[12][R_SYM]),
      .theta          (theta_pipe[12]),
      .freq_load_rd   (freq_load_rd),
      .sym13          (record_pipe[13][R_SYM]),
      .kind13         (record_pipe[13][R_KIND+:`CNR_KIND_W]),
      .mod13          (record_pipe[13][R_MOD+:`CNR_MOD_W]),
      .launch         (record_pipe[13][R_LAUNCH]),
      .coarse_valid   (head_launch_pipe[13]),
      .coarse         (head_freq_pipe[13]),
      .loop_next      (loop_next),
      .theta_next     (theta_next),
      .slips_next     (slips_next),
      .amb_position13 (amb_position13),
      .freq_used      (freq_used)
  );

  reg [FREQ_W:0] freq_load_reg;
  reg [FREQ_W:0] freq_load_pipe[13:19];

  always @(posedge clk) begin
    freq_load_pipe[13] <= freq_load_rd;
    for (k = 14; k <= 19; k = k + 1) begin
      freq_load_pipe[k] <= freq_load_pipe[k-1];
    end
    freq_load_reg <= freq_load_pipe[19];
  end

  reg                   amb_pass_pipe   [14:20];
  reg                   lock13_pipe     [14:20];
  reg [`CNR_SLIP_W-1:0] slips_pipe      [14:20];
  reg [     CTX_AW-1:0] status_ctx_pipe [14:20];
  reg                   launch_pipe     [14:20];
  reg                   freq_used_pipe  [14:20];

  reg                   loop_wr_en_reg;
  reg [     CTX_AW-1:0] loop_wr_ctx_reg;
  reg [        M_W-1:0] loop_wr_reg;
  reg [    THETA_W-1:0] theta_wr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_wr_en_reg <= 1'b0;
    end else begin
      loop_wr_en_reg <= head_valid_pipe[13] &&
          (record_pipe[13][R_SYM] || record_pipe[13][R_LAUNCH] || head_launch_pipe[13]);
    end
  end

  always @(posedge clk) begin
    loop_wr_ctx_reg <= head_ctx_pipe[13];
    loop_wr_reg <= loop_next;
    theta_wr_reg <= theta_next;
    amb_pass_pipe[14] <= amb_position13 == 3'd0;
    lock13_pipe[14] <= loop_next[M_LOCKED];
    slips_pipe[14] <= slips_next;
    status_ctx_pipe[14] <= head_ctx_pipe[13];
    launch_pipe[14] <= record_pipe[13][R_LAUNCH];
  end

  cnr_context_ram #(
      .WIDTH       (THETA_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_theta_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (tm_valid),
      .rd_carrier(tm_carrier[CTX_AW-1:0]),
      .rd_data   (theta_rd),
      .wr_en     (loop_wr_en_reg),
      .wr_carrier(loop_wr_ctx_reg),
      .wr_data   (theta_wr_reg)
  );

  cnr_context_ram #(
      .WIDTH       (M_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_loop_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (head_valid_pipe[LOOP_READ_STAGE]),
      .rd_carrier(head_ctx_pipe[LOOP_READ_STAGE]),
      .rd_data   (loop_rd),
      .wr_en     (loop_wr_en_reg),
      .wr_carrier(loop_wr_ctx_reg),
      .wr_data   (loop_wr_reg)
  );

  // stages 14 to 19: fine frequency and capture range
  wire [`CNR_PHASE_W-1:0] fine;
  wire freq_pass;
  wire lock_pass;

  cnr_carrier_fit #(
      .FIT_N_W(FIT_N_W),
      .SUM_W  (SUM_W),
      .TRI_W  (TRI_W)
  ) u_fit (
      .clk              (clk),
      .cfg_capture_limit(cfg_capture_limit),
      .fit_n            (loop_wr_reg[M_NFIT+:FIT_N_W]),
      .fit_r            (loop_wr_reg[M_R+:SUM_W]),
      .fit_t            (loop_wr_reg[M_T+:TRI_W]),
      .coarse           (loop_wr_reg[M_COARSE+:`CNR_PHASE_W]),
      .locked           (loop_wr_reg[M_LOCKED]),
      .fine             (fine),
      .freq_pass        (freq_pass),
      .lock_pass        (lock_pass)
  );

  // stage 20: end-of-preamble decision
  wire [       S_W-1:0] status_rd;
  wire [       R_W-1:0] rec20 = record_pipe[OUT_STAGE-1];
  reg                   status_wr_en_reg;
  reg  [    CTX_AW-1:0] status_wr_ctx_reg;
  reg  [       S_W-1:0] status_wr_reg;
  reg  [       S_W-1:0] status_next;
  reg  [`CNR_BST_W-1:0] state_pipe                       [10:20];
  reg                   fail;
  reg  [`CNR_RSN_W-1:0] fail_reason;
  reg                   strobe;
  reg                   pass_end;
  reg                   pass_abort;
  reg  [      FREQ_W:0] freq_load_next;
  reg  [      FREQ_W:0] freq_load_wr_reg;

  always @(posedge clk) begin
    state_pipe[10] <= eqo_state;
    for (k = 11; k <= 20; k = k + 1) begin
      state_pipe[k] <= state_pipe[k-1];
    end
  end

  always @(posedge clk) begin
    freq_used_pipe[14] <= freq_used;
    for (k = 15; k <= 20; k = k + 1) begin
      freq_used_pipe[k]  <= freq_used_pipe[k-1];
      lock13_pipe[k]     <= lock13_pipe[k-1];
      slips_pipe[k]      <= slips_pipe[k-1];
      status_ctx_pipe[k] <= status_ctx_pipe[k-1];
      launch_pipe[k]     <= launch_pipe[k-1];
      amb_pass_pipe[k]   <= amb_pass_pipe[k-1];
    end
  end

  always @(*) begin
    status_next = status_rd;
    fail        = 1'b0;
    fail_reason = `CNR_RSN_CARRIER;
    strobe      = rec20[R_SYM] && !status_rd[S_DEAD];
    pass_end    = rec20[R_END] && !status_rd[S_DEAD];
    pass_abort  = rec20[R_ABORT] && !status_rd[S_DEAD];

    if (rec20[R_END] && status_rd[S_DEAD] && rec20[R_EQIDX+:`CNR_QIDX_W] == status_rd[S_QIDX+:`CNR_QIDX_W]) begin
      status_next[S_DEAD] = 1'b0;
    end
    if (rec20[R_ABORT]) begin
      status_next[S_DEAD] = 1'b0;
    end

    if (strobe && rec20[R_PRE]) begin
      status_next[S_FINE+:`CNR_PHASE_W] = fine;
      if (state_pipe[20] != `CNR_BST_TRACKING) begin
        fail        = 1'b1;
        fail_reason = (state_pipe[20] == `CNR_BST_TRAINING) ? `CNR_RSN_TRAINING : `CNR_RSN_TIMING;
      end else if (!lock_pass) begin
        fail = 1'b1;
      end else if (!freq_pass) begin
        fail        = 1'b1;
        fail_reason = `CNR_RSN_FREQUENCY;
      end else if (!amb_pass_pipe[20]) begin
        fail        = 1'b1;
        fail_reason = `CNR_RSN_AMBIGUITY;
      end
    end
    if (fail) begin
      status_next[S_DEAD] = 1'b1;
      strobe              = 1'b0;
    end

    freq_load_next = {1'b0, freq_load_reg[FREQ_W-1:0]};

    if (!freq_used_pipe[20]) begin
      freq_load_next = freq_load_reg;
    end

    // cycles per sample * 2^16 to cycles per symbol * 2^24
    if (strobe && rec20[R_PRE]) begin
      if (fine[15] == fine[14]) begin
        freq_load_next = {1'b1, fine[14:0], 9'd0};
      end else begin
        freq_load_next = {1'b1, fine[15], {(FREQ_W - 1) {!fine[15]}}};
      end
    end

    if (fail) begin
      freq_load_next = {(FREQ_W + 1) {1'b0}};
    end

    if (launch_pipe[20]) begin
      status_next                      = {S_W{1'b0}};
      freq_load_next                   = {(FREQ_W + 1) {1'b0}};
      status_next[S_QIDX+:`CNR_QIDX_W] = rec20[R_QIDX+:`CNR_QIDX_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_valid        <= 1'b0;
      status_wr_en_reg <= 1'b0;
    end else begin
      sym_valid        <= rec20[R_VALID];
      status_wr_en_reg <= rec20[R_VALID];
    end
  end

  always @(posedge clk) begin
    status_wr_ctx_reg <= status_ctx_pipe[20];
    status_wr_reg     <= status_next;
    freq_load_wr_reg  <= freq_load_next;
    sym_carrier       <= rec20[R_CAR+:`CNR_CAR_W];
    sym_strobe        <= rec20[R_VALID] && strobe;
    sym_kind          <= rec20[R_KIND+:`CNR_KIND_W];
    sym_i             <= rec20[R_ZI+:SW];
    sym_q             <= rec20[R_ZQ+:SW];
    sym_last          <= rec20[R_VALID] && strobe && rec20[R_LAST];
    sym_launch        <= rec20[R_VALID] && rec20[R_LAUNCH];
    sym_abort         <= rec20[R_VALID] && pass_abort;
    sym_qidx          <= rec20[R_QIDX+:`CNR_QIDX_W];
    sym_payload       <= rec20[R_PAY+:`CNR_PAY_W];
    sym_gap           <= rec20[R_GAP];
    sym_end           <= rec20[R_VALID] && (pass_end || fail);
    sym_end_qidx      <= fail ? status_rd[S_QIDX+:`CNR_QIDX_W] : rec20[R_EQIDX+:`CNR_QIDX_W];
    sym_outcome       <= fail ? `CNR_OUT_MISSED : rec20[R_OUTC+:`CNR_OUT_W];
    sym_reason        <= fail ? fail_reason : rec20[R_RSN+:`CNR_RSN_W];
    sym_tlock         <= fail ? (state_pipe[20] != `CNR_BST_TIMING) : rec20[R_TLOCK];
    sym_clock         <= lock13_pipe[20];
    sym_frozen        <= rec20[R_FROZEN];
    sym_slips         <= slips_pipe[20];
    sym_fine_freq     <= status_next[S_FINE+:`CNR_PHASE_W];
    sym_arrival_lo    <= rec20[R_ARRLO+:`CNR_FRAME_LO_W];
    sym_arrival_frac  <= rec20[R_ARRFR+:`CNR_ARRIVAL_FRAC_W];
  end

  cnr_context_ram #(
      .WIDTH       (FREQ_W + 1),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_freq_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (head_valid_pipe[FREQ_READ_STAGE]),
      .rd_carrier(head_ctx_pipe[FREQ_READ_STAGE]),
      .rd_data   (freq_load_rd),
      .wr_en     (status_wr_en_reg),
      .wr_carrier(status_wr_ctx_reg),
      .wr_data   (freq_load_wr_reg)
  );

  cnr_context_ram #(
      .WIDTH       (S_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_status_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (head_valid_pipe[STATUS_READ_STAGE]),
      .rd_carrier(status_ctx_pipe[STATUS_READ_STAGE]),
      .rd_data   (status_rd),
      .wr_en     (status_wr_en_reg),
      .wr_carrier(status_wr_ctx_reg),
      .wr_data   (status_wr_reg)
  );

endmodule
