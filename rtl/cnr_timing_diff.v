`include "cnr_defs.vh"

module cnr_timing_diff #(
    parameter integer MU_W  = 15,
    parameter integer OUT_W = 21
) (
    input wire clk,

    // base-4 .. base+3 as {q, i}, oldest first
    input wire [8*2*`CNR_SAMPLE_W-1:0] in_window,
    input wire [             MU_W-1:0] in_mu,

    output reg signed [OUT_W-1:0] out_i,
    output reg signed [OUT_W-1:0] out_q
);

  `include "cnr_farrow_tables.vh"

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer TERM_W = 32;
  localparam integer WEIGHT_ACC_W = 34;
  localparam integer PROD_W = 2 * SW;
  localparam integer HALF_W = SW / 2;
  localparam integer PART_W = SW + HALF_W + 1;
  localparam integer SUM_W = PROD_W + 3;
  localparam signed [WEIGHT_ACC_W-1:0] WEIGHT_ROUND = 1 <<< (MU_W - 1);
  localparam signed [SUM_W-1:0] OUT_ROUND = 1 <<< (DIFF_FRAC - 1);
  localparam signed [SW-1:0] MAX_WEIGHT = {1'b0, {(SW - 1) {1'b1}}};
  localparam signed [SW-1:0] MIN_WEIGHT = {1'b1, {(SW - 1) {1'b0}}};

  function automatic signed [SW-1:0] coef(input integer power, input integer tap);
    begin
      coef = DIFF_COEF[16*(power*DIFF_TAPS+tap)+:16];
    end
  endfunction

  // stage 1: mu^2, stage 2: mu^3
  reg signed [MU_W:0] s1_mu_reg;
  reg signed [MU_W:0] s1_square_reg;
  reg signed [MU_W:0] s2_mu_reg;
  reg signed [MU_W:0] s2_square_reg;
  reg signed [MU_W:0] s2_cube_reg;

  // stage 3: coefficient times power, stage 4: tap weights
  reg signed [TERM_W-1:0] s3_term_reg[0:DIFF_TAPS-1][1:DIFF_ORDER];
  reg signed [WEIGHT_ACC_W-1:0] s4_weight_acc[0:DIFF_TAPS-1];
  reg signed [SW-1:0] s4_weight_reg[0:DIFF_TAPS-1];

  // stage 5: partial products, stage 6: products, stages 7 to 9: adder tree
  reg signed [PART_W-1:0] s5_high_reg[0:2*DIFF_TAPS-1];
  reg signed [PART_W-1:0] s5_low_reg[0:2*DIFF_TAPS-1];
  reg signed [PROD_W-1:0] s6_prod_reg[0:2*DIFF_TAPS-1];
  reg signed [SUM_W-1:0] s7_sum_reg[0:7];
  reg signed [SUM_W-1:0] s8_sum_reg[0:3];
  reg signed [SUM_W-1:0] s9_sum_reg[0:1];

  // a full 16x16 product misses the clock, so each weight is split into a signed high byte and an
  // unsigned low byte, and the two partial products are added in the next stage
  wire signed [HALF_W-1:0] weight_high[0:DIFF_TAPS-1];
  wire signed [HALF_W:0] weight_low[0:DIFF_TAPS-1];

  genvar g;
  generate
    for (g = 0; g < DIFF_TAPS; g = g + 1) begin : g_weight
      assign weight_high[g] = s4_weight_reg[g][SW-1:HALF_W];
      assign weight_low[g]  = {1'b0, s4_weight_reg[g][HALF_W-1:0]};
    end
  endgenerate

  // window delayed to the product stage
  reg [8*2*SW-1:0] window_reg[1:4];

  // low bits and spare sign bits of these products are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*MU_W+1:0] square_full;
  wire signed [2*MU_W+1:0] cube_full;
  wire signed [SUM_W-1:0] out_full_i;
  wire signed [SUM_W-1:0] out_full_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square_full = $signed({1'b0, in_mu}) * $signed({1'b0, in_mu});
  assign cube_full   = s1_square_reg * s1_mu_reg;

  integer j;
  integer p;

  always @(posedge clk) begin
    s1_mu_reg     <= {1'b0, in_mu};
    s1_square_reg <= {1'b0, square_full[2*MU_W-1:MU_W]};
    s2_mu_reg     <= s1_mu_reg;
    s2_square_reg <= s1_square_reg;
    s2_cube_reg   <= {1'b0, cube_full[2*MU_W-1:MU_W]};

    for (j = 0; j < DIFF_TAPS; j = j + 1) begin
      s3_term_reg[j][1] <= coef(1, j) * s2_mu_reg;
      s3_term_reg[j][2] <= coef(2, j) * s2_square_reg;
      s3_term_reg[j][3] <= coef(3, j) * s2_cube_reg;
    end

    for (j = 0; j < DIFF_TAPS; j = j + 1) begin
      s4_weight_reg[j] <= saturate_weight(s4_weight_acc[j]);
    end

    for (j = 0; j < 2 * DIFF_TAPS; j = j + 1) begin
      s5_high_reg[j] <= $signed(window_reg[4][j*SW+:SW]) * weight_high[j/2];
      s5_low_reg[j]  <= $signed(window_reg[4][j*SW+:SW]) * weight_low[j/2];
    end

    for (j = 0; j < 2 * DIFF_TAPS; j = j + 1) begin
      s6_prod_reg[j] <= (part_widen(s5_high_reg[j]) <<< HALF_W) + part_widen(s5_low_reg[j]);
    end

    for (j = 0; j < 8; j = j + 1) begin
      s7_sum_reg[j] <= widen(s6_prod_reg[j]) + widen(s6_prod_reg[j+8]);
    end
    for (j = 0; j < 4; j = j + 1) begin
      s8_sum_reg[j] <= s7_sum_reg[j] + s7_sum_reg[j+4];
    end
    for (j = 0; j < 2; j = j + 1) begin
      s9_sum_reg[j] <= s8_sum_reg[j] + s8_sum_reg[j+2];
    end

    out_i <= out_full_i[DIFF_FRAC+OUT_W-1:DIFF_FRAC];
    out_q <= out_full_q[DIFF_FRAC+OUT_W-1:DIFF_FRAC];
  end

  // tap weights in Q2.13 from the Q2.28 polynomial sum
  always @(*) begin
    for (j = 0; j < DIFF_TAPS; j = j + 1) begin
      s4_weight_acc[j] = ({{(WEIGHT_ACC_W - SW) {coef(0, j) < 0}}, coef(0, j)} <<< MU_W) +
          WEIGHT_ROUND;
      for (p = 1; p <= DIFF_ORDER; p = p + 1) begin
        s4_weight_acc[j] = s4_weight_acc[j] +
            {{(WEIGHT_ACC_W - TERM_W) {s3_term_reg[j][p][TERM_W-1]}}, s3_term_reg[j][p]};
      end
      s4_weight_acc[j] = s4_weight_acc[j] >>> MU_W;
    end
  end

  always @(posedge clk) begin
    window_reg[1] <= in_window;
    window_reg[2] <= window_reg[1];
    window_reg[3] <= window_reg[2];
    window_reg[4] <= window_reg[3];
  end

  assign out_full_i = s9_sum_reg[0] + OUT_ROUND;
  assign out_full_q = s9_sum_reg[1] + OUT_ROUND;

  function automatic signed [SW-1:0] saturate_weight(input signed [WEIGHT_ACC_W-1:0] value);
    begin
      if (value > $signed({{(WEIGHT_ACC_W - SW) {1'b0}}, MAX_WEIGHT})) saturate_weight = MAX_WEIGHT;
      else if (value < $signed({{(WEIGHT_ACC_W - SW) {1'b1}}, MIN_WEIGHT}))
        saturate_weight = MIN_WEIGHT;
      else saturate_weight = value[SW-1:0];
    end
  endfunction

  function automatic signed [PROD_W-1:0] part_widen(input signed [PART_W-1:0] value);
    begin
      part_widen = {{(PROD_W - PART_W) {value[PART_W-1]}}, value};
    end
  endfunction

  function automatic signed [SUM_W-1:0] widen(input signed [PROD_W-1:0] value);
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

endmodule
