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

  `include "cnr_farrow_tables.vh"

  // sizes
  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer LO_W = `CNR_FRAME_LO_W;
  localparam integer CTX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer PRE_WORDS = MAX_PREAMBLE / 32;
  localparam integer WORD_BITS = (PRE_WORDS > 1) ? $clog2(PRE_WORDS) : 1;
  localparam integer MU_W = 15;
  localparam integer PHASE_F = 28;
  localparam integer STEP_W = 27;
  localparam integer OMEGA_W = 24;
  localparam integer KPRE_W = 9;
  localparam integer SYMS_W = `CNR_TIMEOUT_W;
  localparam integer CB_W = SW + 5;
  localparam integer EB_W = 26;
  localparam integer C_W = SW + 8;
  localparam integer DER_W = 21;
  localparam integer D_W = 26;
  localparam integer ACC_W = 24;
  localparam integer RPOS_W = 24;
  localparam integer DEV_W = 16;
  localparam integer LINE_W = 8 * 2 * SW + 4 * LO_W;
  localparam integer SEQ_W = 1 + 2 + KPRE_W + 1 + `CNR_PLEN_W + `CNR_PAY_W + `CNR_PSPACE_W + SYMS_W + `CNR_SEG_W +
      `CNR_PAY_W + `CNR_PLEN_W + `CNR_PSPACE_W + `CNR_MOD_W + `CNR_QIDX_W;
  localparam integer LOOP_W = STEP_W + OMEGA_W + 4 * SW + 1 + 2 * CB_W + EB_W;
  localparam integer EVENT_W = 3 + MU_W;
  localparam integer KACC_W = 26;
  localparam integer KSUM_W = 13;
  localparam integer KF_BASE = 2 * C_W + 2 * D_W + ACC_W + RPOS_W + MU_W + 4 * LO_W + EVENT_W;
  localparam integer ARR_W = KF_BASE + 2 * KAPPA_LAGS + KACC_W;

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
  reg [`CNR_GAIN_CFG_W-1:0] kp_acq_reg;
  reg [`CNR_GAIN_CFG_W-1:0] ki_acq_reg;
  reg [`CNR_GAIN_CFG_W-1:0] kp_trk_reg;
  reg [`CNR_GAIN_CFG_W-1:0] ki_trk_reg;
  reg [15:0] lock_thr_reg;
  reg [`CNR_TIMEOUT_W-1:0] timeout_reg;

  always @(posedge clk) begin
    kp_acq_reg   <= cfg_tm_kp_acq;
    ki_acq_reg   <= cfg_tm_ki_acq;
    kp_trk_reg   <= cfg_tm_kp_trk;
    ki_trk_reg   <= cfg_tm_ki_trk;
    lock_thr_reg <= cfg_tm_lock_thr;
    timeout_reg  <= cfg_tm_timeout;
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
  reg [SW-1:0] s1_i_reg;
  reg [SW-1:0] s1_q_reg;
  reg [LO_W-1:0] s1_frame_lo_reg;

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
    s1_i_reg <= rp_i;
    s1_q_reg <= rp_q;
    s1_frame_lo_reg <= rp_frame_lo;
  end

  // per-carrier contexts, all read in stage 0
  wire [LINE_W-1:0] line_rd;
  wire [ SEQ_W-1:0] seq_rd;
  wire [LOOP_W-1:0] loop_rd;
  wire [ ARR_W-1:0] arr_rd;
  reg  [LINE_W-1:0] line_wr;
  reg  [ SEQ_W-1:0] seq_wr;
  reg  [LOOP_W-1:0] loop_wr;
  reg  [ ARR_W-1:0] arr_wr;

  cnr_context_ram #(
      .WIDTH       (LINE_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W)
  ) u_line_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (rp_valid),
      .rd_carrier(rp_carrier[CTX_W-1:0]),
      .rd_data   (line_rd),
      .wr_en     (valid_pipe[LINE_WRITE_STAGE]),
      .wr_carrier(carrier_pipe[LINE_WRITE_STAGE][CTX_W-1:0]),
      .wr_data   (line_wr)
  );

  cnr_context_ram #(
      .WIDTH       (SEQ_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W)
  ) u_seq_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (rp_valid),
      .rd_carrier(rp_carrier[CTX_W-1:0]),
      .rd_data   (seq_rd),
      .wr_en     (valid_pipe[SEQ_WRITE_STAGE]),
      .wr_carrier(carrier_pipe[SEQ_WRITE_STAGE][CTX_W-1:0]),
      .wr_data   (seq_wr)
  );

  cnr_context_ram #(
      .WIDTH       (LOOP_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W)
  ) u_loop_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (rp_valid),
      .rd_carrier(rp_carrier[CTX_W-1:0]),
      .rd_data   (loop_rd),
      .wr_en     (valid_pipe[LOOP_WRITE_STAGE]),
      .wr_carrier(carrier_pipe[LOOP_WRITE_STAGE][CTX_W-1:0]),
      .wr_data   (loop_wr)
  );

  cnr_context_ram #(
      .WIDTH       (ARR_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W)
  ) u_arr_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (rp_valid),
      .rd_carrier(rp_carrier[CTX_W-1:0]),
      .rd_data   (arr_rd),
      .wr_en     (valid_pipe[LOOP_WRITE_STAGE]),
      .wr_carrier(carrier_pipe[LOOP_WRITE_STAGE][CTX_W-1:0]),
      .wr_data   (arr_wr)
  );

  // context fields used before they are carried on
  wire signed [STEP_W-1:0] c1_step;
  wire c1_lock;
  wire [WORD_BITS-1:0] c1_pre_word_index;
  wire [`CNR_SEG_W-1:0] c1_segments;
  wire signed [ACC_W-1:0] c1_acc;
  wire signed [RPOS_W-1:0] c1_rpos;
  wire c1_ev_valid;
  wire [MU_W-1:0] c1_ev_mu;

  assign c1_step = loop_rd[LOOP_W-1-:STEP_W];
  assign c1_lock = loop_rd[2*CB_W+EB_W];
  assign c1_pre_word_index = seq_rd[SEQ_W-4-KPRE_W+1+5+:WORD_BITS];
  assign c1_segments = seq_rd[`CNR_PAY_W+`CNR_PLEN_W+`CNR_PSPACE_W+`CNR_MOD_W+`CNR_QIDX_W+:`CNR_SEG_W];
  assign c1_acc = arr_rd[RPOS_W+MU_W+4*LO_W+EVENT_W+:ACC_W];
  assign c1_rpos = arr_rd[MU_W+4*LO_W+EVENT_W+:RPOS_W];
  assign c1_ev_valid = arr_rd[MU_W+2];
  assign c1_ev_mu = arr_rd[MU_W-1:0];

  // stage 1: sample line and frame history
  wire [8*2*SW-1:0] c1_samples;
  wire [4*LO_W-1:0] c1_frames;
  reg  [8*2*SW-1:0] s2_samples_reg;
  reg  [4*LO_W-1:0] s2_frames_reg;

  assign {c1_frames, c1_samples} = line_rd;

  always @(posedge clk) begin
    if (sample_valid_pipe[1]) begin
      s2_samples_reg <= {s1_q_reg, s1_i_reg, c1_samples[8*2*SW-1:2*SW]};
      s2_frames_reg  <= {s1_frame_lo_reg, c1_frames[4*LO_W-1:LO_W]};
    end else begin
      s2_samples_reg <= c1_samples;
      s2_frames_reg  <= c1_frames;
    end
  end

  always @(*) begin
    line_wr = {s2_frames_reg, s2_samples_reg};
  end

  // interpolation NCO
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
      .in_step         (c1_step),
      .out_valid       (nco_valid),
      .out_carrier     (nco_carrier),
      .out_count       (nco_count),
      .out_first_sym   (nco_first_sym),
      .out_mu0         (nco_mu0),
      .out_mu1         (nco_mu1),
      .out_pos0        (nco_pos0),
      .out_pos1        (nco_pos1),
      .out_phase       (nco_phase),
      .out_running     (nco_running),
      .out_sample_valid(nco_sample_valid),
      .out_launch      (nco_launch)
  );

  // preamble table copy, one word of 32 symbols per carrier and word index
  wire [31:0] pre_word;
  wire pre_wr_ok;

  assign pre_wr_ok = pre_wr_en && ({1'b0, pre_wr_word} < PRE_WORDS[3:0]) &&
      ({1'b0, pre_wr_carrier} < NUM_CARRIERS[`CNR_CAR_W:0]);

  cnr_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (NUM_CARRIERS << WORD_BITS),
      .ADDR_W(CTX_W + WORD_BITS)
  ) u_pre_table (
      .clk    (clk),
      .rd_en  (valid_pipe[1]),
      .rd_addr({carrier_pipe[1][CTX_W-1:0], c1_pre_word_index}),
      .rd_data(pre_word),
      .wr_en  (pre_wr_ok),
      .wr_addr({pre_wr_carrier[CTX_W-1:0], pre_wr_word[WORD_BITS-1:0]}),
      .wr_data(pre_wr_data)
  );

  // stage 2: context fields carried to the sequencer
  reg [SEQ_W-1:0] s2_seq_reg;
  reg [SEQ_W-1:0] s3_seq_reg;
  reg s2_lock_reg;
  reg s3_lock_reg;
  reg signed [ACC_W-1:0] s2_acc_reg;
  reg signed [22:0] s2_length_omega_reg;
  reg signed [DEV_W-1:0] s2_omega_short_reg;
  reg signed [ACC_W-1:0] s3_final_acc_reg;
  reg [31:0] s3_pre_word_reg;
  reg [MU_W-1:0] s2_ev_mu_reg;

  wire signed [DEV_W-1:0] c1_omega_short;
  wire signed [OMEGA_W-9:0] c1_omega_shifted;

  // clock offset per interpolant in Q.20 for the extrapolation to symbol 0
  assign c1_omega_shifted = loop_rd[LOOP_W-1-STEP_W-:OMEGA_W-8];
  assign c1_omega_short   = c1_omega_shifted;

  always @(posedge clk) begin
    s2_seq_reg <= seq_rd;
    s3_seq_reg <= s2_seq_reg;
    s2_lock_reg <= c1_lock;
    s3_lock_reg <= s2_lock_reg;
    s2_acc_reg <= c1_acc;
    s2_length_omega_reg <= $signed({1'b0, c1_segments}) * c1_omega_short;
    s2_omega_short_reg <= c1_omega_short;
    s3_final_acc_reg <= s2_acc_reg - ({{(ACC_W - 23) {s2_length_omega_reg[22]}}, s2_length_omega_reg} <<< 3) +
        {{(ACC_W - DEV_W) {s2_omega_short_reg[DEV_W-1]}}, s2_omega_short_reg};
    s3_pre_word_reg <= pre_word;
    s2_ev_mu_reg <= c1_ev_mu;
  end

  // derivative for the preamble strobe of the previous sample, stage 12
  wire signed [DER_W-1:0] der_i;
  wire signed [DER_W-1:0] der_q;

  cnr_timing_diff #(
      .MU_W (MU_W),
      .OUT_W(DER_W)
  ) u_diff (
      .clk      (clk),
      .in_window(s2_samples_reg),
      .in_mu    (s2_ev_mu_reg),
      .out_i    (der_i),
      .out_q    (der_q)
  );

  // cubic interpolants on base-1 .. base+2
  reg [4*2*SW-1:0] s3_samples_reg;
  wire signed [SW-1:0] y0_i;
  wire signed [SW-1:0] y0_q;
  wire signed [SW-1:0] y1_i;
  wire signed [SW-1:0] y1_q;

  always @(posedge clk) begin
    s3_samples_reg <= s2_samples_reg[8*2*SW-1:4*2*SW];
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
  wire has_strobe;
  wire sym_here;
  wire sym_sel;
  wire [MU_W-1:0] mu_sym;
  wire pre_sym;
  wire f_pre_first;
  wire f_block_end;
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
  wire [SEQ_W-1:0] s4_seq;
  wire launch3;
  wire abort3;

  assign launch3 = launch_pipe[3];
  assign abort3  = abort_pipe[3];

  cnr_timing_seq #(
      .MU_W  (MU_W),
      .KPRE_W(KPRE_W),
      .SYMS_W(SYMS_W),
      .SEQ_W (SEQ_W)
  ) u_seq (
      .clk(clk),
      .in_seq(s3_seq_reg),
      .in_lock(s3_lock_reg),
      .nco_count(nco_count),
      .nco_first_sym(nco_first_sym),
      .nco_mu0(nco_mu0),
      .nco_mu1(nco_mu1),
      .pre_word(s3_pre_word_reg),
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
      .pre_first(f_pre_first),
      .block_end(f_block_end),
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
      .burst_segments(s3_segments),
      .out_seq(s4_seq)
  );

  always @(*) begin
    seq_wr = s4_seq;
  end

  // context words carried down the pipeline
  reg [LOOP_W-1:0] loop_pipe[2:13];
  reg [ ARR_W-1:0] arr_pipe [2:13];

  always @(posedge clk) begin
    loop_pipe[2] <= loop_rd;
    arr_pipe[2]  <= arr_rd;
    for (k = 3; k <= 13; k = k + 1) begin
      loop_pipe[k] <= loop_pipe[k-1];
    end
    for (k = 3; k <= 13; k = k + 1) begin
      arr_pipe[k] <= arr_pipe[k-1];
    end
  end

  wire [MU_W-1:0] arr_pipe3_mu0;
  wire [4*LO_W-1:0] arr_pipe3_anchor;
  wire arr_pipe3_ev_bit;
  wire arr_pipe3_ev_last;

  assign arr_pipe3_mu0 = arr_pipe[3][4*LO_W+EVENT_W+:MU_W];
  assign arr_pipe3_anchor = arr_pipe[3][EVENT_W+:4*LO_W];
  assign arr_pipe3_ev_bit = arr_pipe[3][MU_W+1];
  assign arr_pipe3_ev_last = arr_pipe[3][MU_W];

  // stage 3: position of the strobe against the nominal preamble grid, Q.15 samples
  localparam signed [RPOS_W-1:0] ONE_SAMPLE = 1 <<< MU_W;
  reg signed [RPOS_W-1:0] s2_rpos_reg;
  reg signed [RPOS_W-1:0] s3_rpos_reg;
  reg [4*LO_W-1:0] s3_frames_reg;
  reg s3_ev_valid_reg;
  reg s2_ev_valid_reg;
  reg signed [RPOS_W-1:0] s4_dev_reg;
  reg signed [RPOS_W-1:0] s4_rpos_reg;
  wire signed [RPOS_W-1:0] mu_sym_wide;

  assign mu_sym_wide = {{(RPOS_W - MU_W) {1'b0}}, mu_sym};

  always @(posedge clk) begin
    s2_rpos_reg <= c1_rpos;
    s3_rpos_reg <= s2_rpos_reg;
    s3_frames_reg <= s2_frames_reg;
    s2_ev_valid_reg <= c1_ev_valid;
    s3_ev_valid_reg <= s2_ev_valid_reg;

    if (f_pre_first) begin
      s4_dev_reg  <= {RPOS_W{1'b0}};
      s4_rpos_reg <= -mu_sym_wide - ONE_SAMPLE;
    end else begin
      s4_dev_reg <= s3_rpos_reg + mu_sym_wide;
      s4_rpos_reg <= s3_rpos_reg + (sample_valid_pipe[3] ? ONE_SAMPLE : {RPOS_W{1'b0}}) -
          (pre_sym ? (ONE_SAMPLE <<< 1) : {RPOS_W{1'b0}});
    end
  end

  // labels and loop flags, stage 4
  localparam integer LABEL_W = 2 + 1 + 1 + `CNR_KIND_W + 1 + 1 + 1 + `CNR_BST_W + 1 + 1 + `CNR_QIDX_W + `CNR_MOD_W +
      `CNR_PAY_W + `CNR_PHASE_W + 1 + 1 + `CNR_QIDX_W + `CNR_OUT_W + `CNR_RSN_W + 1 + `CNR_CAR_W;
  localparam integer FLAG_W = 15;
  localparam integer F_PRE_END = 14;
  localparam integer F_LAUNCH = 13;
  localparam integer F_GARDNER = 12;
  localparam integer F_HAS0 = 11;
  localparam integer F_HAS1 = 10;
  localparam integer F_FIRST_SYM = 9;
  localparam integer F_SYM = 8;
  localparam integer F_SYM_SEL = 7;
  localparam integer F_PRE_SYM = 6;
  localparam integer F_PRE_BIT = 5;
  localparam integer F_BLOCK_END = 4;
  localparam integer F_SAMPLE = 3;
  localparam integer F_EV_CONSUME = 2;
  localparam integer F_EV_BIT = 1;
  localparam integer F_FINISH = 0;

  reg [LABEL_W-1:0] label_pipe[4:8];
  reg [FLAG_W-1:0] flag_pipe[4:13];
  reg [MU_W-1:0] s4_mu_sym_reg;
  reg [MU_W-1:0] mu0_pipe[4:13];
  reg [4*LO_W-1:0] anchor_pipe[4:13];

  reg [MU_W-1:0] mu_sym_pipe[5:13];
  wire f_ev_consume;
  wire f_finish;

  assign f_ev_consume = s3_ev_valid_reg && sample_valid_pipe[3];
  assign f_finish = f_ev_consume && arr_pipe3_ev_last;

  always @(posedge clk) begin
    label_pipe[4] <= {
      emit_count,
      emit_sym,
      sym_sel,
      kind,
      known,
      pre_end,
      last_sym,
      state,
      launch3,
      abort3,
      launch3 ? qidx_pipe[3] : s3_qidx,
      launch3 ? mod_pipe[3] : s3_mod,
      launch3 ? payload_pipe[3] : s3_payload,
      freq_pipe[3],
      gap_pipe[3],
      end_now,
      s3_qidx,
      outcome,
      reason,
      s3_lock_reg,
      carrier_pipe[3]
    };
    for (k = 5; k <= 8; k = k + 1) begin
      label_pipe[k] <= label_pipe[k-1];
    end

    flag_pipe[4] <= {
      pre_end,
      launch3,
      gardner_en,
      has_strobe,
      has_strobe && nco_count == 2'd2,
      nco_first_sym,
      sym_here,
      sym_sel,
      pre_sym,
      pre_bit,
      f_block_end,
      sample_valid_pipe[3],
      f_ev_consume,
      arr_pipe3_ev_bit,
      f_finish
    };
    for (k = 5; k <= 13; k = k + 1) begin
      flag_pipe[k] <= flag_pipe[k-1];
    end

    s4_mu_sym_reg  <= mu_sym;
    mu_sym_pipe[5] <= s4_mu_sym_reg;
    for (k = 6; k <= 13; k = k + 1) begin
      mu_sym_pipe[k] <= mu_sym_pipe[k-1];
    end
    mu0_pipe[4] <= f_pre_first ? mu_sym : arr_pipe3_mu0;
    anchor_pipe[4] <= f_pre_first ? s3_frames_reg : arr_pipe3_anchor;
    for (k = 5; k <= 13; k = k + 1) begin
      mu0_pipe[k] <= mu0_pipe[k-1];
      anchor_pipe[k] <= anchor_pipe[k-1];
    end
  end

  // stage 4 to 6: mean deviation over the preamble, Q.20 samples
  localparam signed [RPOS_W-1:0] DEV_MAX = (1 <<< (DEV_W - 1)) - 1;
  localparam signed [RPOS_W-1:0] DEV_MIN = -(1 <<< (DEV_W - 1));
  reg signed [DEV_W-1:0] dev_short;
  reg signed [DEV_W+16:0] s5_dev_prod_reg;
  reg signed [ACC_W-1:0] s6_acc_reg;
  reg [15:0] s4_recip_reg;
  reg signed [ACC_W-1:0] acc_pipe[4:13];
  reg signed [RPOS_W-1:0] rpos_pipe[5:13];
  wire signed [ACC_W-1:0] c5_acc;
  // the product is scaled to Q.20 and the accumulator width bounds it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DEV_W+16:0] dev_term;
  /* verilator lint_on UNUSEDSIGNAL */

  assign c5_acc   = arr_pipe[5][RPOS_W+MU_W+4*LO_W+EVENT_W+:ACC_W];
  assign dev_term = s5_dev_prod_reg >>> (MU_W - 2 + RECIP_FRAC - 20);

  always @(*) begin
    if ((s4_dev_reg >>> 2) > DEV_MAX) begin
      dev_short = {1'b0, {(DEV_W - 1) {1'b1}}};
    end else if ((s4_dev_reg >>> 2) < DEV_MIN) begin
      dev_short = {1'b1, {(DEV_W - 1) {1'b0}}};
    end else begin
      dev_short = s4_dev_reg[DEV_W+1:2];
    end
  end

  always @(posedge clk) begin
    s4_recip_reg <= recip_length(s3_segments);
    s5_dev_prod_reg <= dev_short * $signed({1'b0, s4_recip_reg});
    s6_acc_reg <= c5_acc + dev_term[ACC_W-1:0];

    acc_pipe[4] <= s3_final_acc_reg;
    for (k = 5; k <= 13; k = k + 1) begin
      acc_pipe[k] <= acc_pipe[k-1];
    end
    rpos_pipe[5] <= s4_rpos_reg;
    for (k = 6; k <= 13; k = k + 1) begin
      rpos_pipe[k] <= rpos_pipe[k-1];
    end
  end

  reg signed [ACC_W-1:0] acc_new_pipe[7:13];

  always @(posedge clk) begin
    acc_new_pipe[7] <= s6_acc_reg;
    for (k = 8; k <= 13; k = k + 1) begin
      acc_new_pipe[k] <= acc_new_pipe[k-1];
    end
  end

  // stage 4 to 9: estimator gain over the preamble, sum of g(n) s_k s_k-n / L in Q.24
  reg [KAPPA_LAGS-1:0] s4_kflip_reg;
  reg [KAPPA_LAGS-1:0] s4_kvalid_reg;
  reg signed [KSUM_W-1:0] s5_kpair_reg[0:KAPPA_LAGS/2-1];
  reg signed [KSUM_W-1:0] s6_kquad_reg[0:1];
  reg signed [KSUM_W-1:0] s7_kterm_reg;
  reg signed [KSUM_W+16:0] s8_kprod_reg;
  reg [15:0] recip_pipe[5:7];
  reg signed [KACC_W-1:0] kacc_new_pipe[9:13];
  wire [KAPPA_LAGS-1:0] khist3;
  wire [KAPPA_LAGS-1:0] kvalid3;
  wire signed [KACC_W-1:0] kacc8;
  // the product keeps Q.24 and drops the bits below it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [KSUM_W+16:0] kprod_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign khist3 = arr_pipe[3][KF_BASE+KAPPA_LAGS+:KAPPA_LAGS];
  assign kvalid3 = arr_pipe[3][KF_BASE+:KAPPA_LAGS];
  assign kacc8 = arr_pipe[8][KF_BASE+2*KAPPA_LAGS+:KACC_W];
  assign kprod_shifted = s8_kprod_reg >>> (RECIP_FRAC + KAPPA_FRAC - 24);

  function automatic signed [KSUM_W-1:0] lag_term(input integer lag, input flip, input valid);
    reg signed [KSUM_W-1:0] slope;
    begin
      slope = $signed(KAPPA_LAG[16*lag+:KSUM_W]);
      if (!valid) lag_term = {KSUM_W{1'b0}};
      else if (flip) lag_term = -slope;
      else lag_term = slope;
    end
  endfunction

  always @(posedge clk) begin
    s4_kflip_reg  <= khist3 ^ {KAPPA_LAGS{pre_bit}};
    s4_kvalid_reg <= kvalid3;
    for (k = 0; k < KAPPA_LAGS / 2; k = k + 1) begin
      s5_kpair_reg[k] <= lag_term(2 * k + 1, s4_kflip_reg[2*k], s4_kvalid_reg[2*k]) +
          lag_term(2 * k + 2, s4_kflip_reg[2*k+1], s4_kvalid_reg[2*k+1]);
    end
    s6_kquad_reg[0] <= s5_kpair_reg[0] + s5_kpair_reg[1];
    s6_kquad_reg[1] <= s5_kpair_reg[2] + s5_kpair_reg[3];
    s7_kterm_reg <= s6_kquad_reg[0] + s6_kquad_reg[1];
    recip_pipe[5] <= s4_recip_reg;
    recip_pipe[6] <= recip_pipe[5];
    recip_pipe[7] <= recip_pipe[6];
    s8_kprod_reg <= s7_kterm_reg * $signed({1'b0, recip_pipe[7]});
    kacc_new_pipe[9] <= kacc8 + kprod_shifted[KACC_W-1:0];
    for (k = 10; k <= 13; k = k + 1) begin
      kacc_new_pipe[k] <= kacc_new_pipe[k-1];
    end
  end

  // stage 8: symbol interpolant, Gardner difference, preamble sums
  wire [FLAG_W-1:0] f8;
  wire signed [SW-1:0] ysym_i;
  wire signed [SW-1:0] ysym_q;
  wire signed [SW-1:0] ymid_i;
  wire signed [SW-1:0] ymid_q;
  wire signed [SW-1:0] prev8_i;
  wire signed [SW-1:0] prev8_q;
  wire signed [SW-1:0] mid8_i;
  wire signed [SW-1:0] mid8_q;
  wire signed [CB_W-1:0] cb8_i;
  wire signed [CB_W-1:0] cb8_q;
  wire signed [C_W-1:0] c8_i;
  wire signed [C_W-1:0] c8_q;
  wire signed [C_W-1:0] ysym_wide_i;
  wire signed [C_W-1:0] ysym_wide_q;
  wire signed [SW:0] diff8_i;
  wire signed [SW:0] diff8_q;

  assign f8 = flag_pipe[8];
  assign ysym_i = f8[F_SYM_SEL] ? y1_i : y0_i;
  assign ysym_q = f8[F_SYM_SEL] ? y1_q : y0_q;
  assign prev8_i = loop_pipe[8][1+2*CB_W+EB_W+2*SW+:SW];
  assign prev8_q = loop_pipe[8][1+2*CB_W+EB_W+3*SW+:SW];
  assign mid8_i = loop_pipe[8][1+2*CB_W+EB_W+:SW];
  assign mid8_q = loop_pipe[8][1+2*CB_W+EB_W+SW+:SW];
  assign ymid_i = f8[F_SYM_SEL] ? y0_i : mid8_i;
  assign ymid_q = f8[F_SYM_SEL] ? y0_q : mid8_q;
  assign cb8_i = loop_pipe[8][CB_W+EB_W+:CB_W];
  assign cb8_q = loop_pipe[8][EB_W+:CB_W];
  assign c8_i = arr_pipe[8][C_W+2*D_W+ACC_W+RPOS_W+MU_W+4*LO_W+EVENT_W+:C_W];
  assign c8_q = arr_pipe[8][2*D_W+ACC_W+RPOS_W+MU_W+4*LO_W+EVENT_W+:C_W];
  assign ysym_wide_i = {{(C_W - SW) {ysym_i[SW-1]}}, ysym_i};
  assign ysym_wide_q = {{(C_W - SW) {ysym_q[SW-1]}}, ysym_q};
  assign diff8_i = {prev8_i[SW-1], prev8_i} - {ysym_i[SW-1], ysym_i};
  assign diff8_q = {prev8_q[SW-1], prev8_q} - {ysym_q[SW-1], ysym_q};

  function automatic signed [SW-1:0] clip_sample(input signed [SW:0] value);
    begin
      if (value[SW] != value[SW-1]) clip_sample = {value[SW], {(SW - 1) {!value[SW]}}};
      else clip_sample = value[SW-1:0];
    end
  endfunction

  reg signed [SW-1:0] s9_diff_i_reg;
  reg signed [SW-1:0] s9_diff_q_reg;
  reg signed [SW-1:0] s9_mid_i_reg;
  reg signed [SW-1:0] s9_mid_q_reg;
  reg signed [CB_W-1:0] s9_cb_i_reg;
  reg signed [CB_W-1:0] s9_cb_q_reg;
  reg signed [2*SW-1:0] s9_sq_i_reg;
  reg signed [2*SW-1:0] s9_sq_q_reg;
  reg [2*SW-1:0] sym_pipe[9:13];
  reg [2*SW-1:0] y0_pipe[9:13];
  reg [2*SW-1:0] y1_pipe[9:13];
  reg signed [C_W-1:0] c_new_pipe[9:13][0:1];

  always @(posedge clk) begin
    s9_diff_i_reg <= clip_sample(diff8_i);
    s9_diff_q_reg <= clip_sample(diff8_q);
    s9_mid_i_reg  <= ymid_i;
    s9_mid_q_reg  <= ymid_q;
    s9_sq_i_reg   <= ysym_i * ysym_i;
    s9_sq_q_reg   <= ysym_q * ysym_q;

    // known symbol bit 1 means -1
    if (f8[F_PRE_SYM]) begin
      s9_cb_i_reg <= f8[F_PRE_BIT] ? cb8_i - ysym_wide_i[CB_W-1:0] : cb8_i + ysym_wide_i[CB_W-1:0];
      s9_cb_q_reg <= f8[F_PRE_BIT] ? cb8_q - ysym_wide_q[CB_W-1:0] : cb8_q + ysym_wide_q[CB_W-1:0];
      c_new_pipe[9][0] <= f8[F_PRE_BIT] ? c8_i - ysym_wide_i : c8_i + ysym_wide_i;
      c_new_pipe[9][1] <= f8[F_PRE_BIT] ? c8_q - ysym_wide_q : c8_q + ysym_wide_q;
    end else begin
      s9_cb_i_reg <= cb8_i;
      s9_cb_q_reg <= cb8_q;
      c_new_pipe[9][0] <= c8_i;
      c_new_pipe[9][1] <= c8_q;
    end

    sym_pipe[9] <= {ysym_q, ysym_i};
    y0_pipe[9]  <= {y0_q, y0_i};
    y1_pipe[9]  <= {y1_q, y1_i};
    for (k = 10; k <= 13; k = k + 1) begin
      sym_pipe[k] <= sym_pipe[k-1];
      y0_pipe[k] <= y0_pipe[k-1];
      y1_pipe[k] <= y1_pipe[k-1];
      c_new_pipe[k][0] <= c_new_pipe[k-1][0];
      c_new_pipe[k][1] <= c_new_pipe[k-1][1];
    end
  end

  // stage 9 to 12: Gardner error and PI loop filter
  reg signed [2*SW-1:0] s10_prod_i_reg;
  reg signed [2*SW-1:0] s10_prod_q_reg;
  reg signed [  SW-1:0] s11_error_reg;
  reg signed [ SW+16:0] s12_kp_term_reg;
  reg signed [ SW+16:0] s12_ki_term_reg;
  reg signed [ SW+18:0] s13_omega_sum_reg;
  reg signed [ SW+18:0] s13_step_sum_reg;
  localparam signed [2*SW-12:0] ERROR_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [2*SW-12:0] ERROR_MIN = -(1 <<< (SW - 1));
  // the error sum keeps only the bits above 2^-12 of the unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*SW:0] error_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [2*SW-12:0] error_shifted;
  wire lock11;
  wire signed [OMEGA_W-1:0] omega12;
  wire signed [SW+18:0] omega12_wide;
  wire signed [SW+18:0] ki12_wide;
  wire signed [SW+18:0] kp12_wide;

  assign error_sum = {s10_prod_i_reg[2*SW-1], s10_prod_i_reg} + {s10_prod_q_reg[2*SW-1], s10_prod_q_reg};
  assign error_shifted = error_sum[2*SW:12];
  assign lock11 = loop_pipe[11][2*CB_W+EB_W];
  assign omega12 = loop_pipe[12][4*SW+1+2*CB_W+EB_W+:OMEGA_W];
  assign omega12_wide = {{(SW + 19 - OMEGA_W) {omega12[OMEGA_W-1]}}, omega12};
  assign ki12_wide = {{10{s12_ki_term_reg[SW+16]}}, s12_ki_term_reg[SW+16:8]};
  assign kp12_wide = {{2{s12_kp_term_reg[SW+16]}}, s12_kp_term_reg};

  always @(posedge clk) begin
    s10_prod_i_reg <= s9_diff_i_reg * s9_mid_i_reg;
    s10_prod_q_reg <= s9_diff_q_reg * s9_mid_q_reg;

    if (error_shifted > ERROR_MAX) begin
      s11_error_reg <= {1'b0, {(SW - 1) {1'b1}}};
    end else if (error_shifted < ERROR_MIN) begin
      s11_error_reg <= {1'b1, {(SW - 1) {1'b0}}};
    end else begin
      s11_error_reg <= error_shifted[SW-1:0];
    end

    s12_kp_term_reg   <= s11_error_reg * $signed({1'b0, lock11 ? kp_trk_reg : kp_acq_reg});
    s12_ki_term_reg   <= s11_error_reg * $signed({1'b0, lock11 ? ki_trk_reg : ki_acq_reg});

    s13_omega_sum_reg <= omega12_wide + ki12_wide;
    s13_step_sum_reg  <= omega12_wide + ki12_wide + kp12_wide;
  end

  // stage 9 to 12: lock metric over blocks of 16 preamble symbols
  wire signed [CB_W-1:0] cb13_i;
  wire signed [CB_W-1:0] cb13_q;
  wire [EB_W-1:0] eb13;
  wire lock_pass13;

  cnr_timing_lock #(
      .CB_W(CB_W),
      .EB_W(EB_W)
  ) u_lock (
      .clk         (clk),
      .in_cb_i     (s9_cb_i_reg),
      .in_cb_q     (s9_cb_q_reg),
      .in_sq_i     (s9_sq_i_reg),
      .in_sq_q     (s9_sq_q_reg),
      .in_eb       (loop_pipe[9][EB_W-1:0]),
      .in_pre_sym  (flag_pipe[9][F_PRE_SYM]),
      .in_block_end(flag_pipe[9][F_BLOCK_END]),
      .in_thr      (lock_thr_reg),
      .out_cb_i    (cb13_i),
      .out_cb_q    (cb13_q),
      .out_eb      (eb13),
      .out_pass    (lock_pass13)
  );

  // stage 12: derivative sums of the previous sample's preamble strobe
  reg signed  [D_W-1:0] s13_d_i_reg;
  reg signed  [D_W-1:0] s13_d_q_reg;
  wire signed [D_W-1:0] d12_i;
  wire signed [D_W-1:0] d12_q;
  wire signed [D_W-1:0] der_i_wide;
  wire signed [D_W-1:0] der_q_wide;

  assign d12_i = arr_pipe[12][D_W+ACC_W+RPOS_W+MU_W+4*LO_W+EVENT_W+:D_W];
  assign d12_q = arr_pipe[12][ACC_W+RPOS_W+MU_W+4*LO_W+EVENT_W+:D_W];
  assign der_i_wide = {{(D_W - DER_W) {der_i[DER_W-1]}}, der_i};
  assign der_q_wide = {{(D_W - DER_W) {der_q[DER_W-1]}}, der_q};

  always @(posedge clk) begin
    if (flag_pipe[12][F_EV_CONSUME]) begin
      s13_d_i_reg <= flag_pipe[12][F_EV_BIT] ? d12_i - der_i_wide : d12_i + der_i_wide;
      s13_d_q_reg <= flag_pipe[12][F_EV_BIT] ? d12_q - der_q_wide : d12_q + der_q_wide;
    end else begin
      s13_d_i_reg <= d12_i;
      s13_d_q_reg <= d12_q;
    end
  end

  // stage 13: context write-back
  localparam signed [SW+18:0] STEP_MAX = (1 <<< (STEP_W - 1)) - 1;
  localparam signed [SW+18:0] STEP_MIN = -(1 <<< (STEP_W - 1));
  localparam signed [SW+18:0] OMEGA_MAX = (1 <<< (OMEGA_W - 1)) - 1;
  localparam signed [SW+18:0] OMEGA_MIN = -(1 <<< (OMEGA_W - 1));

  wire [FLAG_W-1:0] f13;
  reg signed [STEP_W-1:0] step_next;
  reg signed [OMEGA_W-1:0] omega_next;
  reg [2*SW-1:0] prev_next;
  reg [2*SW-1:0] mid_next;
  reg lock_next;
  reg signed [CB_W-1:0] cb_i_next;
  reg signed [CB_W-1:0] cb_q_next;
  reg [EB_W-1:0] eb_next;
  reg signed [C_W-1:0] c_i_next;
  reg signed [C_W-1:0] c_q_next;
  reg signed [D_W-1:0] d_i_next;
  reg signed [D_W-1:0] d_q_next;
  reg signed [ACC_W-1:0] acc_next;
  reg [EVENT_W-1:0] event_next;
  reg signed [C_W-1:0] ended_c_i;
  reg signed [C_W-1:0] ended_c_q;
  reg signed [D_W-1:0] ended_d_i;
  reg signed [D_W-1:0] ended_d_q;
  reg signed [ACC_W-1:0] ended_acc;
  reg [KAPPA_LAGS-1:0] khist_next;
  reg [KAPPA_LAGS-1:0] kvalid_next;
  reg signed [KACC_W-1:0] kacc_next;
  reg signed [KACC_W-1:0] ended_kacc;
  wire [KAPPA_LAGS-1:0] khist13;
  wire [KAPPA_LAGS-1:0] kvalid13;
  wire signed [KACC_W-1:0] kacc13;

  wire signed [STEP_W-1:0] step13;
  wire signed [OMEGA_W-1:0] omega13;
  wire [2*SW-1:0] prev13;
  wire [2*SW-1:0] mid13;
  wire lock13;
  wire signed [ACC_W-1:0] acc13;
  wire [EVENT_W-1:0] event13;

  assign f13 = flag_pipe[13];
  assign step13 = loop_pipe[13][OMEGA_W+4*SW+1+2*CB_W+EB_W+:STEP_W];
  assign omega13 = loop_pipe[13][4*SW+1+2*CB_W+EB_W+:OMEGA_W];
  assign prev13 = loop_pipe[13][2*SW+1+2*CB_W+EB_W+:2*SW];
  assign mid13 = loop_pipe[13][1+2*CB_W+EB_W+:2*SW];
  assign lock13 = loop_pipe[13][2*CB_W+EB_W];
  assign acc13 = arr_pipe[13][RPOS_W+MU_W+4*LO_W+EVENT_W+:ACC_W];
  assign event13 = arr_pipe[13][EVENT_W-1:0];
  assign khist13 = arr_pipe[13][KF_BASE+KAPPA_LAGS+:KAPPA_LAGS];
  assign kvalid13 = arr_pipe[13][KF_BASE+:KAPPA_LAGS];
  assign kacc13 = arr_pipe[13][KF_BASE+2*KAPPA_LAGS+:KACC_W];

  always @(*) begin
    step_next  = step13;
    omega_next = omega13;
    if (f13[F_GARDNER]) begin
      if (s13_step_sum_reg > STEP_MAX) step_next = STEP_MAX[STEP_W-1:0];
      else if (s13_step_sum_reg < STEP_MIN) step_next = STEP_MIN[STEP_W-1:0];
      else step_next = s13_step_sum_reg[STEP_W-1:0];
      if (s13_omega_sum_reg > OMEGA_MAX) omega_next = OMEGA_MAX[OMEGA_W-1:0];
      else if (s13_omega_sum_reg < OMEGA_MIN) omega_next = OMEGA_MIN[OMEGA_W-1:0];
      else omega_next = s13_omega_sum_reg[OMEGA_W-1:0];
    end

    prev_next = f13[F_SYM] ? sym_pipe[13] : prev13;
    if (f13[F_HAS1] && f13[F_FIRST_SYM]) begin
      mid_next = y1_pipe[13];
    end else if (f13[F_HAS0] && !f13[F_FIRST_SYM]) begin
      mid_next = y0_pipe[13];
    end else begin
      mid_next = mid13;
    end

    lock_next = lock13 || lock_pass13;
    if (f13[F_BLOCK_END]) begin
      cb_i_next = {CB_W{1'b0}};
      cb_q_next = {CB_W{1'b0}};
      eb_next   = {EB_W{1'b0}};
    end else begin
      cb_i_next = cb13_i;
      cb_q_next = cb13_q;
      eb_next   = eb13;
    end

    c_i_next = c_new_pipe[13][0];
    c_q_next = c_new_pipe[13][1];
    d_i_next = s13_d_i_reg;
    d_q_next = s13_d_q_reg;
    if (f13[F_FINISH]) begin
      acc_next = acc_pipe[13];
    end else if (f13[F_PRE_SYM]) begin
      acc_next = acc_new_pipe[13];
    end else begin
      acc_next = acc13;
    end
    event_next = f13[F_SAMPLE] ? {f13[F_PRE_SYM], f13[F_PRE_BIT], f13[F_PRE_END], mu_sym_pipe[13]} : event13;

    ended_c_i = c_i_next;
    ended_c_q = c_q_next;
    ended_d_i = d_i_next;
    ended_d_q = d_q_next;
    if (f13[F_PRE_SYM]) begin
      khist_next  = {khist13[KAPPA_LAGS-2:0], f13[F_PRE_BIT]};
      kvalid_next = {kvalid13[KAPPA_LAGS-2:0], 1'b1};
      kacc_next   = kacc_new_pipe[13];
    end else begin
      khist_next  = khist13;
      kvalid_next = kvalid13;
      kacc_next   = kacc13;
    end

    ended_acc  = acc_next;
    ended_kacc = kacc_next;

    // a launch starts every sum and the loop from zero
    if (f13[F_LAUNCH]) begin
      step_next = {STEP_W{1'b0}};
      omega_next = {OMEGA_W{1'b0}};
      prev_next = {2 * SW{1'b0}};
      mid_next = {2 * SW{1'b0}};
      lock_next = 1'b0;
      cb_i_next = {CB_W{1'b0}};
      cb_q_next = {CB_W{1'b0}};
      eb_next = {EB_W{1'b0}};
      c_i_next = {C_W{1'b0}};
      c_q_next = {C_W{1'b0}};
      d_i_next = {D_W{1'b0}};
      d_q_next = {D_W{1'b0}};
      acc_next = {ACC_W{1'b0}};
      event_next = {EVENT_W{1'b0}};
      khist_next = {KAPPA_LAGS{1'b0}};
      kvalid_next = {KAPPA_LAGS{1'b0}};
      kacc_next = {KACC_W{1'b0}};
    end

    loop_wr = {
      step_next, omega_next, prev_next, mid_next, lock_next, cb_i_next, cb_q_next, eb_next
    };
    arr_wr = {
      kacc_next,
      khist_next,
      kvalid_next,
      c_i_next,
      c_q_next,
      d_i_next,
      d_q_next,
      acc_next,
      rpos_pipe[13],
      mu0_pipe[13],
      anchor_pipe[13],
      event_next
    };
  end

  // arrival estimate for the end record, which may also launch the next burst
  cnr_timing_arrival #(
      .C_W   (C_W),
      .D_W   (D_W),
      .BASE_W(ACC_W),
      .MU_W  (MU_W),
      .KACC_W(KACC_W)
  ) u_arrival (
      .clk         (clk),
      .in_c_i      (ended_c_i),
      .in_c_q      (ended_c_q),
      .in_d_i      (ended_d_i),
      .in_d_q      (ended_d_q),
      .in_base     (ended_acc),
      .in_mu0      (mu0_pipe[13]),
      .in_anchor   (anchor_pipe[13]),
      .in_kappa_sum(ended_kacc),
      .out_lo      (tm_arrival_lo),
      .out_frac    (tm_arrival_frac)
  );

  // output record
  localparam integer REC_W = LABEL_W + 4 * SW;
  reg [REC_W-1:0] rec_pipe[9:OUT_STAGE];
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
  wire [4*SW-1:0] out_samples;

  always @(posedge clk) begin
    rec_pipe[9] <= {label_pipe[8], y1_q, y1_i, y0_q, y0_i};
    for (k = 10; k <= OUT_STAGE; k = k + 1) begin
      rec_pipe[k] <= rec_pipe[k-1];
    end
  end

  assign {out_label, out_samples} = rec_pipe[OUT_STAGE];
  assign {out_count, out_sym, out_sym_sel, out_kind, out_known, out_pre_end, out_last, out_state, out_launch,
          out_abort, out_qidx, out_mod, out_payload, out_freq, out_gap, out_end, out_end_qidx, out_outcome,
          out_reason, out_tlock, out_carrier} = out_label;

  // control fields read as idle between records, so they are known straight after reset
  always @(*) begin
    tm_valid = valid_pipe[OUT_STAGE];
    tm_carrier = out_carrier;
    tm_count = tm_valid ? out_count : 2'd0;
    {tm_q1, tm_i1, tm_q0, tm_i0} = out_samples;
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
