`include "cnr_defs.vh"

module cnr_farrow #(
    parameter integer MU_W = 15
) (
    input wire clk,

    // base-1, base, base+1, base+2 as {q, i}
    input wire [4*2*`CNR_SAMPLE_W-1:0] in_window,
    input wire [             MU_W-1:0] in_mu0,
    input wire [             MU_W-1:0] in_mu1,

    output reg signed [`CNR_SAMPLE_W-1:0] out_i0,
    output reg signed [`CNR_SAMPLE_W-1:0] out_q0,
    output reg signed [`CNR_SAMPLE_W-1:0] out_i1,
    output reg signed [`CNR_SAMPLE_W-1:0] out_q1
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer D_W = SW + 4;
  localparam integer PROD_W = 2 * SW;
  localparam integer ACC_W = PROD_W + 2;
  localparam integer ACC_LOW_W = ACC_W / 2;
  localparam integer ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam integer OUT_SHIFT = 13;
  localparam signed [SW:0] SIXTH = 17'sd43691;
  localparam signed [ACC_W-1:0] ROUND = 1 <<< (OUT_SHIFT - 1);
  localparam signed [SW-1:0] MAX_OUT = {1'b0, {(SW - 1) {1'b1}}};
  localparam signed [SW-1:0] MIN_OUT = {1'b1, {(SW - 1) {1'b0}}};

  function automatic signed [SW-1:0] saturate(input signed [ACC_W-1:0] value);
    begin
      if (value > $signed({{(ACC_W - SW) {1'b0}}, MAX_OUT})) saturate = MAX_OUT;
      else if (value < $signed({{(ACC_W - SW) {1'b1}}, MIN_OUT})) saturate = MIN_OUT;
      else saturate = value[SW-1:0];
    end
  endfunction

  // stage 1: coefficient sums, mu/6 and mu^2/2
  reg signed  [   D_W-1:0] s1_d1_reg     [0:1];
  reg signed  [   D_W-1:0] s1_d2_reg     [0:1];
  reg signed  [   D_W-1:0] s1_d3_reg     [0:1];
  reg signed  [    SW-1:0] s1_x0_reg     [0:1];
  reg signed  [    SW-1:0] s1_sixth_reg  [0:1];
  reg signed  [    SW-1:0] s1_half_sq_reg[0:1];

  // stage 2: mu^3/6, scaled sums
  reg signed  [    SW-1:0] s2_d1_reg     [0:1];
  reg signed  [    SW-1:0] s2_d2_reg     [0:1];
  reg signed  [    SW-1:0] s2_d3_reg     [0:1];
  reg signed  [    SW-1:0] s2_x0_reg     [0:1];
  reg signed  [    SW-1:0] s2_sixth_reg  [0:1];
  reg signed  [    SW-1:0] s2_half_sq_reg[0:1];
  reg signed  [    SW-1:0] s2_cube_reg   [0:1];

  // stage 3: products, index 2*interpolant+rail
  reg signed  [PROD_W-1:0] s3_t1_reg     [0:3];
  reg signed  [PROD_W-1:0] s3_t2_reg     [0:3];
  reg signed  [PROD_W-1:0] s3_t3_reg     [0:3];
  reg signed  [    SW-1:0] s3_x0_reg     [0:1];

  // stage 4: partial sums
  reg signed  [ ACC_W-1:0] s4_a_reg      [0:3];
  reg signed  [ ACC_W-1:0] s4_b_reg      [0:3];

  wire signed [    MU_W:0] mu            [0:1];
  assign mu[0] = {1'b0, in_mu0};
  assign mu[1] = {1'b0, in_mu1};

  wire signed [2*MU_W+1:0] sixth_full[0:1];
  wire signed [2*MU_W+1:0] square_full[0:1];
  wire signed [2*SW-1:0] cube_full[0:1];
  wire [ACC_W-1:0] sum_a[0:3];

  // window samples widened for the coefficient sums, index 2*k+rail
  wire signed [D_W-1:0] x[0:7];
  wire signed [D_W-1:0] d1[0:1];
  wire signed [D_W-1:0] d2[0:1];
  wire signed [D_W-1:0] d3[0:1];

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_window
      assign x[g] = {{(D_W - SW) {in_window[g*SW+SW-1]}}, in_window[g*SW+:SW]};
    end
    for (g = 0; g < 2; g = g + 1) begin : g_sums
      assign d1[g] = (x[4+g] <<< 2) + (x[4+g] <<< 1) - (x[g] <<< 1) - (x[2+g] <<< 1) - x[2+g] - x[6+g];
      assign d2[g] = x[g] - (x[2+g] <<< 1) + x[4+g];
      assign d3[g] = x[6+g] - x[g] + (x[2+g] <<< 1) + x[2+g] - (x[4+g] <<< 1) - x[4+g];
    end
    for (g = 0; g < 2; g = g + 1) begin : g_mu
      assign sixth_full[g]  = mu[g] * SIXTH;
      assign square_full[g] = mu[g] * mu[g];
      assign cube_full[g]   = s1_half_sq_reg[g] * s1_sixth_reg[g];
    end

    // the first partial sum is split in halves with the upper half formed for both carries, because
    // the whole block's synthesis built it as a ripple chain that missed the clock
    for (g = 0; g < 4; g = g + 1) begin : g_sum_a
      wire [ACC_W-1:0] t1_wide = {{2{s3_t1_reg[g][PROD_W-1]}}, s3_t1_reg[g]};
      wire [ACC_W-1:0] t2_half = {{3{s3_t2_reg[g][PROD_W-1]}}, s3_t2_reg[g][PROD_W-1:1]};
      wire [ACC_LOW_W:0] low = {1'b0, t1_wide[ACC_LOW_W-1:0]} + {1'b0, t2_half[ACC_LOW_W-1:0]};
      wire [ACC_HIGH_W-1:0] high = t1_wide[ACC_W-1:ACC_LOW_W] + t2_half[ACC_W-1:ACC_LOW_W];
      wire [ACC_HIGH_W-1:0] high_carry = t1_wide[ACC_W-1:ACC_LOW_W] +
          t2_half[ACC_W-1:ACC_LOW_W] + 1'b1;

      assign sum_a[g] = {low[ACC_LOW_W] ? high_carry : high, low[ACC_LOW_W-1:0]};
    end
  endgenerate

  integer r;
  integer n;

  always @(posedge clk) begin
    for (r = 0; r < 2; r = r + 1) begin
      s1_d1_reg[r] <= d1[r];
      s1_d2_reg[r] <= d2[r];
      s1_d3_reg[r] <= d3[r];
      s1_x0_reg[r] <= x[2+r][SW-1:0];
      s1_sixth_reg[r] <= sixth_full[r][SW+15:16];
      s1_half_sq_reg[r] <= square_full[r][SW+14:15];
    end

    for (r = 0; r < 2; r = r + 1) begin
      s2_d1_reg[r] <= s1_d1_reg[r][D_W-1:4];
      s2_d2_reg[r] <= s1_d2_reg[r][SW+1:2];
      s2_d3_reg[r] <= s1_d3_reg[r][SW+2:3];
      s2_x0_reg[r] <= s1_x0_reg[r];
      s2_sixth_reg[r] <= s1_sixth_reg[r];
      s2_half_sq_reg[r] <= s1_half_sq_reg[r];
      s2_cube_reg[r] <= cube_full[r][SW+14:15];
    end

    for (n = 0; n < 4; n = n + 1) begin
      s3_t1_reg[n] <= s2_d1_reg[n%2] * s2_sixth_reg[n/2];
      s3_t2_reg[n] <= s2_d2_reg[n%2] * s2_half_sq_reg[n/2];
      s3_t3_reg[n] <= s2_d3_reg[n%2] * s2_cube_reg[n/2];
    end
    s3_x0_reg[0] <= s2_x0_reg[0];
    s3_x0_reg[1] <= s2_x0_reg[1];

    for (n = 0; n < 4; n = n + 1) begin
      s4_a_reg[n] <= sum_a[n];
      s4_b_reg[n] <= ($signed(
          {{2{s3_t3_reg[n][PROD_W-1]}}, s3_t3_reg[n]}
      ) >>> 1) + ($signed(
          {{(ACC_W - SW) {s3_x0_reg[n%2][SW-1]}}, s3_x0_reg[n%2]}
      ) <<< OUT_SHIFT) + ROUND;
    end

    out_i0 <= saturate((s4_a_reg[0] + s4_b_reg[0]) >>> OUT_SHIFT);
    out_q0 <= saturate((s4_a_reg[1] + s4_b_reg[1]) >>> OUT_SHIFT);
    out_i1 <= saturate((s4_a_reg[2] + s4_b_reg[2]) >>> OUT_SHIFT);
    out_q1 <= saturate((s4_a_reg[3] + s4_b_reg[3]) >>> OUT_SHIFT);
  end

endmodule
