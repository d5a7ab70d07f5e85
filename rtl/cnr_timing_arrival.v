`include "cnr_defs.vh"

module cnr_timing_arrival #(
    parameter integer C_W = 24,
    parameter integer D_W = 26,
    parameter integer BASE_W = 24,
    parameter integer MU_W = 15,
    parameter integer KACC_W = 26
) (
    input wire clk,

    // preamble sums, offset of the estimate from the symbol 0 base sample, frames of base-1 .. base+2
    input wire signed [              C_W-1:0] in_c_i,
    input wire signed [              C_W-1:0] in_c_q,
    input wire signed [              D_W-1:0] in_d_i,
    input wire signed [              D_W-1:0] in_d_q,
    input wire signed [           BASE_W-1:0] in_base,
    input wire        [             MU_W-1:0] in_mu0,
    input wire        [4*`CNR_FRAME_LO_W-1:0] in_anchor,

    // sum over lags of g(n) R(n) / L, Q.24
    input wire signed [KACC_W-1:0] in_kappa_sum,

    output reg [    `CNR_FRAME_LO_W-1:0] out_lo,
    output reg [`CNR_ARRIVAL_FRAC_W-1:0] out_frac
);

  `include "cnr_farrow_tables.vh"

  localparam integer NORM_W = 16;
  localparam integer NORM_TOP = NORM_W - 3;
  localparam integer SHIFT_W = 5;
  localparam integer PROD_W = 2 * NORM_W;
  localparam integer REM_W = 32;
  localparam integer QUOT_W = 14;
  localparam integer QUOT_FRAC = 12;
  localparam integer POS_FRAC = 20;
  localparam integer POS_W = BASE_W + 2;
  localparam integer STEPS = QUOT_W;
  localparam integer LATENCY = STEPS + 8;
  localparam integer LO_W = `CNR_FRAME_LO_W;
  localparam integer FRAC_W = `CNR_ARRIVAL_FRAC_W;
  localparam integer ROUND_SHIFT = POS_FRAC - FRAC_W;
  localparam integer KSUM_FRAC = 24;
  localparam integer KAPPA_Q = 14;
  localparam integer KMAG_W = KACC_W + 2;
  localparam integer DEN_SHIFT = 14;

  generate
    if (KACC_W < KSUM_FRAC + 2 || KAPPA_FRAC > KSUM_FRAC) begin : g_bad_kappa
      cnr_elab_error_timing_arrival_kappa u_error ();
    end
  endgenerate

  // |kappa| is held in [1/4, 2) so that the divisor stays below 2^30
  localparam signed [KMAG_W-1:0] KAPPA_MIN = 1 <<< (KSUM_FRAC - 2);
  localparam signed [KMAG_W-1:0] KAPPA_MAX = (1 <<< (KSUM_FRAC + 1)) - (1 <<< (KSUM_FRAC - KAPPA_Q));
  localparam signed [15:0] LAG0 = KAPPA_LAG[15:0];
  localparam signed [KMAG_W-1:0] LAG0_WIDE = {{(KMAG_W - 16) {LAG0[15]}}, LAG0};
  localparam signed [KMAG_W-1:0] LAG0_SUM = LAG0_WIDE <<< (KSUM_FRAC - KAPPA_FRAC);

  // side fields travel with the division
  reg signed [BASE_W-1:0] base_pipe[1:LATENCY];
  reg [MU_W-1:0] mu_pipe[1:LATENCY];
  reg [4*LO_W-1:0] anchor_pipe[1:LATENCY];

  // stage 1: normalising shift
  reg signed [C_W-1:0] s1_c_i_reg;
  reg signed [C_W-1:0] s1_c_q_reg;
  reg signed [D_W-1:0] s1_d_i_reg;
  reg signed [D_W-1:0] s1_d_q_reg;
  reg [SHIFT_W-1:0] s1_shift_reg;

  // stage 2: 16-bit words
  reg signed [NORM_W-1:0] s2_c_i_reg;
  reg signed [NORM_W-1:0] s2_c_q_reg;
  reg signed [NORM_W-1:0] s2_d_i_reg;
  reg signed [NORM_W-1:0] s2_d_q_reg;

  // stage 3: products, stage 4: Re{C* D} and |C|^2
  reg signed [PROD_W-1:0] s3_cd_i_reg;
  reg signed [PROD_W-1:0] s3_cd_q_reg;
  reg signed [PROD_W-1:0] s3_cc_i_reg;
  reg signed [PROD_W-1:0] s3_cc_q_reg;
  reg signed [PROD_W:0] s4_num_reg;
  reg [PROD_W-1:0] s4_den_reg;

  // estimator gain |kappa| = -(g(0) + 2 sum g(n) R(n) / L)
  reg signed [KMAG_W-1:0] k1_mag_reg;
  reg [15:0] k2_kappa_reg;
  reg [15:0] k3_kappa_reg;
  reg [15:0] k4_kappa_reg;

  // stage 5: magnitude, sign and divisor
  reg [REM_W-1:0] s5_num_reg;
  reg s5_negative_reg;
  reg [REM_W-1:0] s5_den_reg;
  reg signed [REM_W-1:0] div_rem_reg[0:STEPS];
  reg [QUOT_W-1:0] div_quot_reg[0:STEPS];
  reg [REM_W-1:0] div_den_reg[0:STEPS];
  reg div_negative_reg[0:STEPS];
  reg div_overflow_reg[0:STEPS];

  // after the divider: quotient correction, position, selection
  reg [QUOT_W-1:0] s_corr_reg;
  reg s_corr_negative_reg;
  // fraction bits below the reported resolution are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [POS_W-1:0] s_pos_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] anchor_index;

  // |Re{C* D}| stays below 2^30 and |C|^2 below 2^29 for words of at most 14 magnitude bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W:0] num_negated;
  wire [PROD_W-1:0] den_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] den_high;
  wire signed [KMAG_W-1:0] kappa_sum_wide;
  localparam signed [POS_W-1:0] POS_ROUND = 1 <<< (ROUND_SHIFT - 1);
  reg [4:0] msb;
  reg [C_W-2:0] magnitude;
  reg [SHIFT_W-1:0] shift;
  integer b;
  integer k;

  // highest set bit of the larger component
  always @(*) begin
    magnitude = (in_c_i[C_W-2:0] ^ {(C_W - 1) {in_c_i[C_W-1]}}) | (in_c_q[C_W-2:0] ^ {(C_W - 1) {in_c_q[C_W-1]}});
    msb = 5'd0;
    for (b = 0; b < C_W - 1; b = b + 1) begin
      if (magnitude[b]) begin
        msb = b[4:0];
      end
    end
    shift = (msb > NORM_TOP[4:0]) ? msb - NORM_TOP[4:0] : {SHIFT_W{1'b0}};
  end

  function automatic signed [NORM_W-1:0] narrow(input signed [D_W-1:0] value,
                                                input [SHIFT_W-1:0] amount);
    reg signed [D_W-1:0] shifted;
    begin
      shifted = value >>> amount;
      if (shifted > $signed({{(D_W - NORM_W + 1) {1'b0}}, {(NORM_W - 1) {1'b1}}})) begin
        narrow = {1'b0, {(NORM_W - 1) {1'b1}}};
      end else if (shifted < $signed({{(D_W - NORM_W + 1) {1'b1}}, {(NORM_W - 1) {1'b0}}})) begin
        narrow = {1'b1, {(NORM_W - 1) {1'b0}}};
      end else begin
        narrow = shifted[NORM_W-1:0];
      end
    end
  endfunction

  assign num_negated = -s4_num_reg;
  assign den_full = s4_den_reg;
  assign den_high = den_full[DEN_SHIFT+:16];
  assign kappa_sum_wide = {{(KMAG_W - KACC_W) {in_kappa_sum[KACC_W-1]}}, in_kappa_sum};

  always @(posedge clk) begin
    k1_mag_reg <= -LAG0_SUM - (kappa_sum_wide <<< 1);
    if (k1_mag_reg < KAPPA_MIN) begin
      k2_kappa_reg <= KAPPA_MIN[KSUM_FRAC-KAPPA_Q+:16];
    end else if (k1_mag_reg > KAPPA_MAX) begin
      k2_kappa_reg <= KAPPA_MAX[KSUM_FRAC-KAPPA_Q+:16];
    end else begin
      k2_kappa_reg <= k1_mag_reg[KSUM_FRAC-KAPPA_Q+:16];
    end
    k3_kappa_reg <= k2_kappa_reg;
    k4_kappa_reg <= k3_kappa_reg;
  end

  always @(posedge clk) begin
    s1_c_i_reg <= in_c_i;
    s1_c_q_reg <= in_c_q;
    s1_d_i_reg <= in_d_i;
    s1_d_q_reg <= in_d_q;
    s1_shift_reg <= shift;

    s2_c_i_reg <= narrow({{(D_W - C_W) {s1_c_i_reg[C_W-1]}}, s1_c_i_reg}, s1_shift_reg);
    s2_c_q_reg <= narrow({{(D_W - C_W) {s1_c_q_reg[C_W-1]}}, s1_c_q_reg}, s1_shift_reg);
    s2_d_i_reg <= narrow(s1_d_i_reg, s1_shift_reg);
    s2_d_q_reg <= narrow(s1_d_q_reg, s1_shift_reg);

    s3_cd_i_reg <= s2_c_i_reg * s2_d_i_reg;
    s3_cd_q_reg <= s2_c_q_reg * s2_d_q_reg;
    s3_cc_i_reg <= s2_c_i_reg * s2_c_i_reg;
    s3_cc_q_reg <= s2_c_q_reg * s2_c_q_reg;

    s4_num_reg <= {s3_cd_i_reg[PROD_W-1], s3_cd_i_reg} + {s3_cd_q_reg[PROD_W-1], s3_cd_q_reg};
    s4_den_reg <= s3_cc_i_reg[PROD_W-1:0] + s3_cc_q_reg[PROD_W-1:0];

    s5_negative_reg <= s4_num_reg[PROD_W];
    s5_num_reg <= s4_num_reg[PROD_W] ? num_negated[REM_W-1:0] : s4_num_reg[REM_W-1:0];
    s5_den_reg <= den_high * k4_kappa_reg;

    div_rem_reg[0] <= $signed(s5_num_reg);
    div_quot_reg[0] <= {QUOT_W{1'b0}};
    div_den_reg[0] <= s5_den_reg;
    div_negative_reg[0] <= s5_negative_reg;
    div_overflow_reg[0] <= (s5_num_reg >> 2) >= s5_den_reg;
  end

  // non-restoring division of |Re{C* D}| by |C|^2 |kappa|, weights 2 down to 2^-12
  // the registered remainder's sign picks add or subtract, so no select follows the carry chain
  genvar g;
  generate
    for (g = 0; g < STEPS; g = g + 1) begin : g_div
      wire [REM_W-1:0] partial;
      wire [REM_W-1:0] operand;
      wire             negative;
      assign negative = div_rem_reg[g][REM_W-1];
      assign partial  = (g >= 2) ? {div_rem_reg[g][REM_W-2:0], 1'b0} : div_rem_reg[g];
      assign operand  = (g == 0) ? {div_den_reg[g][REM_W-2:0], 1'b0} : div_den_reg[g];
      always @(posedge clk) begin
        div_rem_reg[g+1] <= negative ? partial + operand : partial - operand;
        div_quot_reg[g+1] <= {div_quot_reg[g][QUOT_W-2:0], !negative};
        div_den_reg[g+1] <= div_den_reg[g];
        div_negative_reg[g+1] <= div_negative_reg[g];
        div_overflow_reg[g+1] <= div_overflow_reg[g];
      end
    end
  endgenerate

  wire [QUOT_W-1:0] digits;
  wire [QUOT_W-1:0] quotient;
  wire signed [POS_W-1:0] corr_signed;
  wire signed [POS_W-1:0] pos_rounded;
  wire signed [POS_W-ROUND_SHIFT-1:0] pos_steps;
  wire signed [POS_W-ROUND_SHIFT-FRAC_W-1:0] pos_sample;

  // digits d = 2p - 1 sum to 2p + 1 modulo 2^QUOT_W, less one when the last remainder is negative
  assign digits = {div_quot_reg[STEPS][QUOT_W-2:0], 1'b1};
  assign quotient = div_overflow_reg[STEPS] ? {QUOT_W{1'b1}} : digits - {{(QUOT_W - 1) {1'b0}}, div_rem_reg[STEPS][REM_W-1]};

  // kappa is negative, so a positive Re{C* D} moves the estimate later
  assign corr_signed = $signed(
      {
        {(POS_W - QUOT_W - POS_FRAC + QUOT_FRAC) {1'b0}},
        s_corr_reg,
        {(POS_FRAC - QUOT_FRAC) {1'b0}}
      }
  );
  assign pos_rounded = $signed(
      {{(POS_W - MU_W - POS_FRAC + MU_W) {1'b0}}, mu_pipe[STEPS+7], {(POS_FRAC - MU_W) {1'b0}}}
  ) + {{(POS_W - BASE_W) {base_pipe[STEPS+7][BASE_W-1]}}, base_pipe[STEPS+7]} +
      (s_corr_negative_reg ? -corr_signed : corr_signed) + POS_ROUND;
  assign pos_steps = s_pos_reg[POS_W-1:ROUND_SHIFT];
  assign pos_sample = pos_steps[POS_W-ROUND_SHIFT-1:FRAC_W];
  assign anchor_index = pos_sample[1:0] + 2'd1;

  always @(posedge clk) begin
    s_corr_reg <= quotient;
    s_corr_negative_reg <= div_negative_reg[STEPS];
    s_pos_reg <= pos_rounded;

    if (pos_sample < -1) begin
      out_lo   <= anchor_pipe[STEPS+8][0+:LO_W];
      out_frac <= {FRAC_W{1'b0}};
    end else if (pos_sample > 2) begin
      out_lo   <= anchor_pipe[STEPS+8][3*LO_W+:LO_W];
      out_frac <= {FRAC_W{1'b1}};
    end else begin
      out_lo   <= anchor_pipe[STEPS+8][anchor_index*LO_W+:LO_W];
      out_frac <= pos_steps[FRAC_W-1:0];
    end
  end

  always @(posedge clk) begin
    base_pipe[1] <= in_base;
    mu_pipe[1] <= in_mu0;
    anchor_pipe[1] <= in_anchor;
    for (k = 2; k <= LATENCY; k = k + 1) begin
      base_pipe[k] <= base_pipe[k-1];
      mu_pipe[k] <= mu_pipe[k-1];
      anchor_pipe[k] <= anchor_pipe[k-1];
    end
  end

endmodule
