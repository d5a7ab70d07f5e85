`include "cnr_defs.vh"

module cnr_timing #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128
) (
    input wire clk,
    input wire rst_n,

    // preamble table and configuration
    input wire                                     pre_wr_en,
    input wire [                   `CNR_CAR_W-1:0] pre_wr_carrier,
    input wire [                              2:0] pre_wr_word,
    input wire [                             31:0] pre_wr_data,
    input wire [`CNR_PILOT_PAT_W*NUM_CARRIERS-1:0] cfg_pilot_pat,
    input wire [              `CNR_GAIN_CFG_W-1:0] cfg_tm_kp_acq,
    input wire [              `CNR_GAIN_CFG_W-1:0] cfg_tm_ki_acq,
    input wire [              `CNR_GAIN_CFG_W-1:0] cfg_tm_kp_trk,
    input wire [              `CNR_GAIN_CFG_W-1:0] cfg_tm_ki_trk,
    input wire [                             15:0] cfg_tm_lock_thr,
    input wire [               `CNR_TIMEOUT_W-1:0] cfg_tm_timeout,

    // replay record
    input wire                       rp_valid,
    input wire [     `CNR_CAR_W-1:0] rp_carrier,
    input wire                       rp_sample_valid,
    input wire                       rp_gap,
    input wire [`CNR_FRAME_LO_W-1:0] rp_frame_lo,
    input wire [  `CNR_SAMPLE_W-1:0] rp_i,
    input wire [  `CNR_SAMPLE_W-1:0] rp_q,
    input wire                       rp_launch,
    input wire                       rp_abort,
    input wire [    `CNR_QIDX_W-1:0] rp_qidx,
    input wire [     `CNR_MOD_W-1:0] rp_mod,
    input wire [     `CNR_SEG_W-1:0] rp_segments,
    input wire [     `CNR_PAY_W-1:0] rp_payload,
    input wire [    `CNR_PLEN_W-1:0] rp_pilot_len,
    input wire [  `CNR_PSPACE_W-1:0] rp_pilot_space,
    input wire [    `CNR_FRAC_W-1:0] rp_frac,
    input wire [   `CNR_PHASE_W-1:0] rp_freq,

    // timing record
    output reg                            tm_valid,
    output reg  [         `CNR_CAR_W-1:0] tm_carrier,
    output reg  [                    1:0] tm_count,
    output reg  [      `CNR_SAMPLE_W-1:0] tm_i0,
    output reg  [      `CNR_SAMPLE_W-1:0] tm_q0,
    output reg  [      `CNR_SAMPLE_W-1:0] tm_i1,
    output reg  [      `CNR_SAMPLE_W-1:0] tm_q1,
    output reg                            tm_sym,
    output reg                            tm_sym_sel,
    output reg  [        `CNR_KIND_W-1:0] tm_kind,
    output reg                            tm_known,
    output reg                            tm_pre_end,
    output reg                            tm_last,
    output reg  [         `CNR_BST_W-1:0] tm_state,
    output reg                            tm_launch,
    output reg                            tm_abort,
    output reg  [        `CNR_QIDX_W-1:0] tm_qidx,
    output reg  [         `CNR_MOD_W-1:0] tm_mod,
    output reg  [         `CNR_PAY_W-1:0] tm_payload,
    output reg  [       `CNR_PHASE_W-1:0] tm_freq,
    output reg                            tm_gap,
    output reg                            tm_end,
    output reg  [        `CNR_QIDX_W-1:0] tm_end_qidx,
    output reg  [         `CNR_OUT_W-1:0] tm_outcome,
    output reg  [         `CNR_RSN_W-1:0] tm_reason,
    output reg                            tm_tlock,
    output wire [    `CNR_FRAME_LO_W-1:0] tm_arrival_lo,
    output wire [`CNR_ARRIVAL_FRAC_W-1:0] tm_arrival_frac
);

  // sizes
  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer CTX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer PRE_WORDS = MAX_PREAMBLE / 32;
  localparam integer WORD_BITS = (PRE_WORDS > 1) ? $clog2(PRE_WORDS) : 1;
  localparam integer MU_W = 15;
  localparam integer PHASE_F = 28;
  localparam integer STEP_W = 27;
  localparam integer OMEGA_W = 24;
  localparam integer KPRE_W = 9;
  localparam integer SYMS_W = `CNR_TIMEOUT_W;

  // pipeline stages of the per-carrier loops
  localparam integer READ_STAGE = 0;
  localparam integer LINE_WRITE_STAGE = 2;
  localparam integer SEQ_WRITE_STAGE = 4;
  localparam integer LOOP_WRITE_STAGE = 13;
  localparam integer LOOP_SPAN = LOOP_WRITE_STAGE - READ_STAGE;
  localparam integer TAIL_LATENCY = 23;
  localparam integer OUT_STAGE = LOOP_WRITE_STAGE + TAIL_LATENCY;

  generate
    if (LOOP_SPAN > `CNR_LOOP_SPAN || SEQ_WRITE_STAGE > LOOP_WRITE_STAGE) begin : g_bad_span
      cnr_elab_error_timing_span u_error ();
    end
    if (MAX_PREAMBLE > 256 || MAX_PREAMBLE % 32 != 0) begin : g_bad_preamble
      cnr_elab_error_timing_preamble u_error ();
    end
  endgenerate

  // configuration
  reg [`CNR_TIMEOUT_W-1:0] timeout_reg;

  always @(posedge clk) begin
    timeout_reg <= cfg_tm_timeout;
  end

  // record through the early stages
  reg [OUT_STAGE:1] valid_pipe;
  reg [`CNR_CAR_W-1:0] carrier_pipe[1:13];
  reg [3:1] sample_valid_pipe;
  reg [3:1] launch_pipe;
  reg [3:1] abort_pipe;
  reg [3:1] gap_pipe;
  reg [`CNR_PHASE_W-1:0] freq_pipe[1:3];
  reg [`CNR_QIDX_W-1:0] qidx_pipe[1:3];
  reg [`CNR_MOD_W-1:0] mod_pipe[1:3];
  reg [`CNR_SEG_W-1:0] segments_pipe[1:3];
  reg [`CNR_PAY_W-1:0] payload_pipe[1:3];
  reg [`CNR_PLEN_W-1:0] pilot_len_pipe[1:3];
  reg [`CNR_PSPACE_W-1:0] pilot_space_pipe[1:3];

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= {OUT_STAGE{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[OUT_STAGE-1:1], rp_valid};
    end
  end

  always @(posedge clk) begin
    carrier_pipe[1] <= rp_carrier;
    for (k = 2; k <= 13; k = k + 1) begin
      carrier_pipe[k] <= carrier_pipe[k-1];
    end
    sample_valid_pipe <= {sample_valid_pipe[2:1], rp_sample_valid};
    launch_pipe <= {launch_pipe[2:1], rp_launch};
    abort_pipe <= {abort_pipe[2:1], rp_abort};
    gap_pipe <= {gap_pipe[2:1], rp_gap};
    freq_pipe[1] <= rp_freq;
    qidx_pipe[1] <= rp_qidx;
    mod_pipe[1] <= rp_mod;
    segments_pipe[1] <= rp_segments;
    payload_pipe[1] <= rp_payload;
    pilot_len_pipe[1] <= rp_pilot_len;
    pilot_space_pipe[1] <= rp_pilot_space;
    for (k = 2; k <= 3; k = k + 1) begin
      freq_pipe[k] <= freq_pipe[k-1];
      qidx_pipe[k] <= qidx_pipe[k-1];
      mod_pipe[k] <= mod_pipe[k-1];
      segments_pipe[k] <= segments_pipe[k-1];
      payload_pipe[k] <= payload_pipe[k-1];
      pilot_len_pipe[k] <= pilot_len_pipe[k-1];
      pilot_space_pipe[k] <= pilot_space_pipe[k-1];
    end
  end

  // sample line and preamble table
  wire [8*2*SW-1:0] s2_samples;
  wire [4*`CNR_FRAME_LO_W-1:0] s2_frames;
  wire [31:0] s3_pre_word;
  wire [WORD_BITS-1:0] s1_pre_word_index;

  cnr_timing_line #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .WORD_BITS   (WORD_BITS)
  ) u_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .pre_wr_en      (pre_wr_en),
      .pre_wr_carrier (pre_wr_carrier),
      .pre_wr_word    (pre_wr_word),
      .pre_wr_data    (pre_wr_data),
      .in_valid       (rp_valid),
      .in_carrier     (rp_carrier[CTX_W-1:0]),
      .in_i           (rp_i),
      .in_q           (rp_q),
      .in_frame_lo    (rp_frame_lo),
      .s1_valid       (valid_pipe[1]),
      .s1_carrier     (carrier_pipe[1][CTX_W-1:0]),
      .s1_sample_valid(sample_valid_pipe[1]),
      .s1_word_index  (s1_pre_word_index),
      .wr_en          (valid_pipe[LINE_WRITE_STAGE]),
      .wr_carrier     (carrier_pipe[LINE_WRITE_STAGE][CTX_W-1:0]),
      .out_samples    (s2_samples),
      .out_frames     (s2_frames),
      .out_pre_word   (s3_pre_word)
  );

  // interpolation NCO
  wire signed [STEP_W-1:0] s1_step;
  wire [1:0] nco_count;
  wire nco_first_sym;
  wire [MU_W-1:0] nco_mu0;
  wire [MU_W-1:0] nco_mu1;
  // positions and state are observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire nco_valid;
  wire [`CNR_CAR_W-1:0] nco_carrier;
  wire [PHASE_F+1:0] nco_pos0;
  wire [PHASE_F+1:0] nco_pos1;
  wire [PHASE_F+1:0] nco_phase;
  wire nco_pending;
  wire nco_running;
  wire nco_sample_valid;
  wire nco_launch;
  /* verilator lint_on UNUSEDSIGNAL */

  cnr_timing_nco #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (`CNR_CAR_W),
      .PHASE_F     (PHASE_F),
      .STEP_W      (STEP_W),
      .MU_W        (MU_W)
  ) u_nco (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (rp_valid),
      .in_carrier      (rp_carrier),
      .in_sample_valid (rp_sample_valid),
      .in_launch       (rp_launch),
      .in_frac         (rp_frac),
      .in_step         (s1_step),
      .out_valid       (nco_valid),
      .out_carrier     (nco_carrier),
      .out_count       (nco_count),
      .out_first_sym   (nco_first_sym),
      .out_mu0         (nco_mu0),
      .out_mu1         (nco_mu1),
      .out_pos0        (nco_pos0),
      .out_pos1        (nco_pos1),
      .out_phase       (nco_phase),
      .out_pending     (nco_pending),
      .out_running     (nco_running),
      .out_sample_valid(nco_sample_valid),
      .out_launch      (nco_launch)
  );

  // cubic interpolants on base-1 .. base+2
  reg [4*2*SW-1:0] s3_samples_reg;
  wire signed [SW-1:0] y0_i;
  wire signed [SW-1:0] y0_q;
  wire signed [SW-1:0] y1_i;
  wire signed [SW-1:0] y1_q;

  always @(posedge clk) begin
    s3_samples_reg <= s2_samples[8*2*SW-1:4*2*SW];
  end

  cnr_farrow #(
      .MU_W(MU_W)
  ) u_farrow (
      .clk      (clk),
      .in_window(s3_samples_reg),
      .in_mu0   (nco_mu0),
      .in_mu1   (nco_mu1),
      .out_i0   (y0_i),
      .out_q0   (y0_q),
      .out_i1   (y1_i),
      .out_q1   (y1_q)
  );

  // stage 3: sequencer
  wire s3_lock;
  wire has_strobe;
  wire sym_here;
  wire sym_sel;
  wire [MU_W-1:0] mu_sym;
  wire pre_sym;
  wire pre_first;
  wire block_end;
  wire pre_bit;
  wire [1:0] emit_count;
  wire emit_sym;
  wire [`CNR_KIND_W-1:0] kind;
  wire known;
  wire pre_end;
  wire last_sym;
  wire end_now;
  wire [`CNR_OUT_W-1:0] outcome;
  wire [`CNR_RSN_W-1:0] reason;
  wire [`CNR_BST_W-1:0] state;
  wire gardner_en;
  wire [`CNR_QIDX_W-1:0] s3_qidx;
  wire [`CNR_MOD_W-1:0] s3_mod;
  wire [`CNR_PAY_W-1:0] s3_payload;
  wire [`CNR_SEG_W-1:0] s3_segments;
  wire launch3;
  wire abort3;

  assign launch3 = launch_pipe[3];
  assign abort3  = abort_pipe[3];

  cnr_timing_seq #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W),
      .WORD_BITS   (WORD_BITS),
      .MU_W        (MU_W),
      .KPRE_W      (KPRE_W),
      .SYMS_W      (SYMS_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rp_valid),
      .in_carrier(rp_carrier[CTX_W-1:0]),
      .wr_en(valid_pipe[SEQ_WRITE_STAGE]),
      .wr_carrier(carrier_pipe[SEQ_WRITE_STAGE][CTX_W-1:0]),
      .s1_word_index(s1_pre_word_index),
      .in_lock(s3_lock),
      .nco_count(nco_count),
      .nco_first_sym(nco_first_sym),
      .nco_mu0(nco_mu0),
      .nco_mu1(nco_mu1),
      .pre_word(s3_pre_word),
      .pilot_pattern(cfg_pilot_pat[carrier_pipe[3][CTX_W-1:0]*`CNR_PILOT_PAT_W+:`CNR_PILOT_PAT_W]),
      .timeout(timeout_reg),
      .launch(launch3),
      .abort(abort3),
      .launch_qidx(qidx_pipe[3]),
      .launch_mod(mod_pipe[3]),
      .launch_segments(segments_pipe[3]),
      .launch_payload(payload_pipe[3]),
      .launch_pilot_len(pilot_len_pipe[3]),
      .launch_pilot_space(pilot_space_pipe[3]),
      .has_strobe(has_strobe),
      .sym_here(sym_here),
      .sym_sel(sym_sel),
      .mu_sym(mu_sym),
      .pre_sym(pre_sym),
      .pre_first(pre_first),
      .block_end(block_end),
      .pre_bit(pre_bit),
      .emit_count(emit_count),
      .emit_sym(emit_sym),
      .kind(kind),
      .known(known),
      .pre_end(pre_end),
      .last_sym(last_sym),
      .end_now(end_now),
      .outcome(outcome),
      .reason(reason),
      .state(state),
      .gardner_en(gardner_en),
      .burst_qidx(s3_qidx),
      .burst_mod(s3_mod),
      .burst_payload(s3_payload),
      .burst_segments(s3_segments)
  );

  // labels and loop flags, stage 4
  localparam integer F_SAMPLE = 0;
  localparam integer F_BLOCK_END = F_SAMPLE + 1;
  localparam integer F_PRE_BIT = F_BLOCK_END + 1;
  localparam integer F_PRE_SYM = F_PRE_BIT + 1;
  localparam integer F_SYM_SEL = F_PRE_SYM + 1;
  localparam integer F_SYM = F_SYM_SEL + 1;
  localparam integer F_FIRST_SYM = F_SYM + 1;
  localparam integer F_HAS1 = F_FIRST_SYM + 1;
  localparam integer F_HAS0 = F_HAS1 + 1;
  localparam integer F_GARDNER = F_HAS0 + 1;
  localparam integer F_LAUNCH = F_GARDNER + 1;
  localparam integer FLAG_W = F_LAUNCH + 1;

  localparam integer L_CARRIER = 0;
  localparam integer L_TLOCK = L_CARRIER + `CNR_CAR_W;
  localparam integer L_REASON = L_TLOCK + 1;
  localparam integer L_OUTCOME = L_REASON + `CNR_RSN_W;
  localparam integer L_END_QIDX = L_OUTCOME + `CNR_OUT_W;
  localparam integer L_END = L_END_QIDX + `CNR_QIDX_W;
  localparam integer L_GAP = L_END + 1;
  localparam integer L_FREQ = L_GAP + 1;
  localparam integer L_PAYLOAD = L_FREQ + `CNR_PHASE_W;
  localparam integer L_MOD = L_PAYLOAD + `CNR_PAY_W;
  localparam integer L_QIDX = L_MOD + `CNR_MOD_W;
  localparam integer L_ABORT = L_QIDX + `CNR_QIDX_W;
  localparam integer L_LAUNCH = L_ABORT + 1;
  localparam integer L_STATE = L_LAUNCH + 1;
  localparam integer L_LAST = L_STATE + `CNR_BST_W;
  localparam integer L_PRE_END = L_LAST + 1;
  localparam integer L_KNOWN = L_PRE_END + 1;
  localparam integer L_KIND = L_KNOWN + 1;
  localparam integer L_SYM_SEL = L_KIND + `CNR_KIND_W;
  localparam integer L_SYM = L_SYM_SEL + 1;
  localparam integer L_COUNT = L_SYM + 1;
  localparam integer LABEL_W = L_COUNT + 2;

  reg [LABEL_W-1:0] label3;
  reg [ FLAG_W-1:0] flags3;
  reg [LABEL_W-1:0] label_pipe[ 4:8];
  reg [ FLAG_W-1:0] flag_pipe [4:13];

  always @(*) begin
    label3 = {LABEL_W{1'b0}};
    label3[L_COUNT+:2] = emit_count;
    label3[L_SYM] = emit_sym;
    label3[L_SYM_SEL] = sym_sel;
    label3[L_KIND+:`CNR_KIND_W] = kind;
    label3[L_KNOWN] = known;
    label3[L_PRE_END] = pre_end;
    label3[L_LAST] = last_sym;
    label3[L_STATE+:`CNR_BST_W] = state;
    label3[L_LAUNCH] = launch3;
    label3[L_ABORT] = abort3;
    label3[L_QIDX+:`CNR_QIDX_W] = launch3 ? qidx_pipe[3] : s3_qidx;
    label3[L_MOD+:`CNR_MOD_W] = launch3 ? mod_pipe[3] : s3_mod;
    label3[L_PAYLOAD+:`CNR_PAY_W] = launch3 ? payload_pipe[3] : s3_payload;
    label3[L_FREQ+:`CNR_PHASE_W] = freq_pipe[3];
    label3[L_GAP] = gap_pipe[3];
    label3[L_END] = end_now;
    label3[L_END_QIDX+:`CNR_QIDX_W] = s3_qidx;
    label3[L_OUTCOME+:`CNR_OUT_W] = outcome;
    label3[L_REASON+:`CNR_RSN_W] = reason;
    label3[L_TLOCK] = s3_lock;
    label3[L_CARRIER+:`CNR_CAR_W] = carrier_pipe[3];

    flags3 = {FLAG_W{1'b0}};
    flags3[F_LAUNCH] = launch3;
    flags3[F_GARDNER] = gardner_en;
    flags3[F_HAS0] = has_strobe;
    flags3[F_HAS1] = has_strobe && nco_count == 2'd2;
    flags3[F_FIRST_SYM] = nco_first_sym;
    flags3[F_SYM] = sym_here;
    flags3[F_SYM_SEL] = sym_sel;
    flags3[F_PRE_SYM] = pre_sym;
    flags3[F_PRE_BIT] = pre_bit;
    flags3[F_BLOCK_END] = block_end;
    flags3[F_SAMPLE] = sample_valid_pipe[3];
  end

  always @(posedge clk) begin
    label_pipe[4] <= label3;
    for (k = 5; k <= 8; k = k + 1) begin
      label_pipe[k] <= label_pipe[k-1];
    end
    flag_pipe[4] <= flags3;
    for (k = 5; k <= 13; k = k + 1) begin
      flag_pipe[k] <= flag_pipe[k-1];
    end
  end

  // stage 8 to 13: Gardner detector, loop filter and lock detector
  wire signed [SW-1:0] ysym_i;
  wire signed [SW-1:0] ysym_q;

  cnr_timing_loop #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W),
      .STEP_W      (STEP_W),
      .OMEGA_W     (OMEGA_W)
  ) u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_kp_acq  (cfg_tm_kp_acq),
      .cfg_ki_acq  (cfg_tm_ki_acq),
      .cfg_kp_trk  (cfg_tm_kp_trk),
      .cfg_ki_trk  (cfg_tm_ki_trk),
      .cfg_lock_thr(cfg_tm_lock_thr),
      .in_valid    (rp_valid),
      .in_carrier  (rp_carrier[CTX_W-1:0]),
      .wr_en       (valid_pipe[LOOP_WRITE_STAGE]),
      .wr_carrier  (carrier_pipe[LOOP_WRITE_STAGE][CTX_W-1:0]),
      .out_step    (s1_step),
      .out_lock    (s3_lock),
      .in_y0_i     (y0_i),
      .in_y0_q     (y0_q),
      .in_y1_i     (y1_i),
      .in_y1_q     (y1_q),
      .sym_sel8    (flag_pipe[8][F_SYM_SEL]),
      .pre_sym8    (flag_pipe[8][F_PRE_SYM]),
      .pre_bit8    (flag_pipe[8][F_PRE_BIT]),
      .pre_sym9    (flag_pipe[9][F_PRE_SYM]),
      .block_end9  (flag_pipe[9][F_BLOCK_END]),
      .gardner13   (flag_pipe[13][F_GARDNER]),
      .sym13       (flag_pipe[13][F_SYM]),
      .has0_13     (flag_pipe[13][F_HAS0]),
      .has1_13     (flag_pipe[13][F_HAS1]),
      .first_sym13 (flag_pipe[13][F_FIRST_SYM]),
      .block_end13 (flag_pipe[13][F_BLOCK_END]),
      .launch13    (flag_pipe[13][F_LAUNCH]),
      .out_sym_i   (ysym_i),
      .out_sym_q   (ysym_q)
  );

  // preamble sums and the arrival estimate
  cnr_timing_estimator #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W),
      .MU_W        (MU_W)
  ) u_estimator (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (rp_valid),
      .in_carrier      (rp_carrier[CTX_W-1:0]),
      .wr_en           (valid_pipe[LOOP_WRITE_STAGE]),
      .wr_carrier      (carrier_pipe[LOOP_WRITE_STAGE][CTX_W-1:0]),
      .in_window       (s2_samples),
      .in_frames       (s2_frames),
      .sample3         (sample_valid_pipe[3]),
      .pre_first3      (pre_first),
      .pre_sym3        (pre_sym),
      .pre_bit3        (pre_bit),
      .mu_sym3         (mu_sym),
      .segments3       (s3_segments),
      .in_sym_i        (ysym_i),
      .in_sym_q        (ysym_q),
      .pre_sym8        (flag_pipe[8][F_PRE_SYM]),
      .pre_bit8        (flag_pipe[8][F_PRE_BIT]),
      .sample13        (flag_pipe[13][F_SAMPLE]),
      .pre_sym13       (flag_pipe[13][F_PRE_SYM]),
      .pre_bit13       (flag_pipe[13][F_PRE_BIT]),
      .launch13        (flag_pipe[13][F_LAUNCH]),
      .out_arrival_lo  (tm_arrival_lo),
      .out_arrival_frac(tm_arrival_frac)
  );

  // output record
  localparam integer R_I0 = 0;
  localparam integer R_Q0 = R_I0 + SW;
  localparam integer R_I1 = R_Q0 + SW;
  localparam integer R_Q1 = R_I1 + SW;
  localparam integer R_LABEL = R_Q1 + SW;
  localparam integer REC_W = R_LABEL + LABEL_W;

  reg [REC_W-1:0] rec_pipe[9:OUT_STAGE];
  reg [REC_W-1:0] rec8;
  wire [LABEL_W-1:0] out_label;
  wire [1:0] out_count;
  wire out_sym;
  wire out_sym_sel;
  wire [`CNR_KIND_W-1:0] out_kind;
  wire out_known;
  wire out_pre_end;
  wire out_last;
  wire [`CNR_BST_W-1:0] out_state;
  wire out_launch;
  wire out_abort;
  wire [`CNR_QIDX_W-1:0] out_qidx;
  wire [`CNR_MOD_W-1:0] out_mod;
  wire [`CNR_PAY_W-1:0] out_payload;
  wire [`CNR_PHASE_W-1:0] out_freq;
  wire out_gap;
  wire out_end;
  wire [`CNR_QIDX_W-1:0] out_end_qidx;
  wire [`CNR_OUT_W-1:0] out_outcome;
  wire [`CNR_RSN_W-1:0] out_reason;
  wire out_tlock;
  wire [`CNR_CAR_W-1:0] out_carrier;

  always @(*) begin
    rec8 = {REC_W{1'b0}};
    rec8[R_I0+:SW] = y0_i;
    rec8[R_Q0+:SW] = y0_q;
    rec8[R_I1+:SW] = y1_i;
    rec8[R_Q1+:SW] = y1_q;
    rec8[R_LABEL+:LABEL_W] = label_pipe[8];
  end

  always @(posedge clk) begin
    rec_pipe[9] <= rec8;
    for (k = 10; k <= OUT_STAGE; k = k + 1) begin
      rec_pipe[k] <= rec_pipe[k-1];
    end
  end

  assign out_label = rec_pipe[OUT_STAGE][R_LABEL+:LABEL_W];
  assign out_count = out_label[L_COUNT+:2];
  assign out_sym = out_label[L_SYM];
  assign out_sym_sel = out_label[L_SYM_SEL];
  assign out_kind = out_label[L_KIND+:`CNR_KIND_W];
  assign out_known = out_label[L_KNOWN];
  assign out_pre_end = out_label[L_PRE_END];
  assign out_last = out_label[L_LAST];
  assign out_state = out_label[L_STATE+:`CNR_BST_W];
  assign out_launch = out_label[L_LAUNCH];
  assign out_abort = out_label[L_ABORT];
  assign out_qidx = out_label[L_QIDX+:`CNR_QIDX_W];
  assign out_mod = out_label[L_MOD+:`CNR_MOD_W];
  assign out_payload = out_label[L_PAYLOAD+:`CNR_PAY_W];
  assign out_freq = out_label[L_FREQ+:`CNR_PHASE_W];
  assign out_gap = out_label[L_GAP];
  assign out_end = out_label[L_END];
  assign out_end_qidx = out_label[L_END_QIDX+:`CNR_QIDX_W];
  assign out_outcome = out_label[L_OUTCOME+:`CNR_OUT_W];
  assign out_reason = out_label[L_REASON+:`CNR_RSN_W];
  assign out_tlock = out_label[L_TLOCK];
  assign out_carrier = out_label[L_CARRIER+:`CNR_CAR_W];

  // control fields read as idle between records, so they are known straight after reset
  always @(*) begin
    tm_valid = valid_pipe[OUT_STAGE];
    tm_carrier = out_carrier;
    tm_count = tm_valid ? out_count : 2'd0;
    tm_i0 = rec_pipe[OUT_STAGE][R_I0+:SW];
    tm_q0 = rec_pipe[OUT_STAGE][R_Q0+:SW];
    tm_i1 = rec_pipe[OUT_STAGE][R_I1+:SW];
    tm_q1 = rec_pipe[OUT_STAGE][R_Q1+:SW];
    tm_sym = tm_valid && out_sym;
    tm_sym_sel = tm_valid && out_sym_sel;
    tm_kind = tm_valid ? out_kind : `CNR_KIND_PREAMBLE;
    tm_known = tm_valid && out_known;
    tm_pre_end = tm_valid && out_pre_end;
    tm_last = tm_valid && out_last;
    tm_state = tm_valid ? out_state : `CNR_BST_IDLE;
    tm_launch = tm_valid && out_launch;
    tm_abort = tm_valid && out_abort;
    tm_qidx = out_qidx;
    tm_mod = out_mod;
    tm_payload = out_payload;
    tm_freq = out_freq;
    tm_gap = tm_valid && out_gap;
    tm_end = tm_valid && out_end;
    tm_end_qidx = out_end_qidx;
    tm_outcome = tm_valid ? out_outcome : `CNR_OUT_FOUND;
    tm_reason = tm_valid ? out_reason : `CNR_RSN_NONE;
    tm_tlock = tm_valid && out_tlock;
  end

endmodule
