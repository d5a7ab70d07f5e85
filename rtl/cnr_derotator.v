`include "cnr_defs.vh"

module cnr_derotator #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer LATENCY = 10,
    parameter integer CAR_IDX_W = $clog2(NUM_CARRIERS)
) (
    input wire clk,
    input wire rst_n,

    input wire                    in_valid,
    input wire [   CAR_IDX_W-1:0] in_carrier,
    input wire                    in_sample_valid,
    input wire                    in_launch,
    input wire [`CNR_PHASE_W-1:0] in_freq,
    input wire [ `CNR_GAIN_W-1:0] in_gain,
    input wire [   `CNR_MF_W-1:0] in_i,
    input wire [   `CNR_MF_W-1:0] in_q,

    output wire [`CNR_SAMPLE_W-1:0] out_i,
    output wire [`CNR_SAMPLE_W-1:0] out_q
);

  localparam integer PHASE_W = `CNR_PHASE_W;
  localparam integer GAIN_W = `CNR_GAIN_W;
  localparam integer MF_W = `CNR_MF_W;
  localparam integer SAMPLE_W = `CNR_SAMPLE_W;
  localparam integer CTX_W = 2 * PHASE_W + GAIN_W;
  localparam integer INDEX_W = 12;
  localparam integer ROUND_BIT = PHASE_W - INDEX_W - 1;
  localparam integer RESIDUAL_W = PHASE_W - INDEX_W;
  localparam integer TABLE_W = 15;
  localparam integer SCALED_W = GAIN_W + TABLE_W;
  localparam integer WEIGHT_W = 16;
  localparam integer WEIGHT_SHIFT = 16;
  localparam integer TURN_W = 13;
  localparam integer TURN_SHIFT = 22;
  localparam integer TURN_PROD_W = WEIGHT_W + TURN_W;
  localparam integer TURNED_W = WEIGHT_W + TURN_SHIFT;
  localparam integer PROD_W = MF_W + WEIGHT_W;
  localparam integer OUT_SHIFT = 11;
  localparam integer ROUND_W = PROD_W - OUT_SHIFT;
  localparam integer STAGES = 10;
  localparam integer Y_DELAY = 6;
  localparam integer CTX_READ_STAGE = 0;
  localparam integer CTX_WRITE_STAGE = 1;
  localparam [SCALED_W-1:0] WEIGHT_HALF = 1 << (WEIGHT_SHIFT - 1);
  localparam signed [PROD_W-1:0] OUT_HALF = 1 << (OUT_SHIFT - 1);
  // one step of the residual phase, 2 pi / 2^16 rad, at 2^22 per rad
  localparam signed [TURN_W-1:0] TURN = 13'sd402;

  generate
    if (LATENCY != STAGES) begin : g_bad_latency
      cnr_elab_error_derotator_latency u_error ();
    end
    if (CTX_WRITE_STAGE - CTX_READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_span
      cnr_elab_error_derotator_loop_span u_error ();
    end
  endgenerate

  integer                       k;

  // stage 1, burst context
  reg                           e1_valid_reg;
  reg         [  CAR_IDX_W-1:0] e1_carrier_reg;
  reg                           e1_sample_valid_reg;
  reg                           e1_launch_reg;
  reg         [    PHASE_W-1:0] e1_freq_reg;
  reg         [     GAIN_W-1:0] e1_gain_reg;
  wire        [      CTX_W-1:0] ctx_rd_data;
  wire        [      CTX_W-1:0] ctx_wr_data;
  wire                          ctx_wr_en;
  wire        [    PHASE_W-1:0] phase_use;
  wire        [    PHASE_W-1:0] freq_use;
  wire        [     GAIN_W-1:0] gain_use;
  wire        [    PHASE_W-1:0] phase_next;
  wire        [    INDEX_W-1:0] index_next;

  // stages 2 to 7, scaled rotation
  reg         [    INDEX_W-1:0] e2_index_reg;
  reg signed  [ RESIDUAL_W-1:0] e2_residual_reg;
  reg         [     GAIN_W-1:0] e2_gain_reg;
  reg         [     GAIN_W-1:0] e3_gain_reg;
  reg signed  [ RESIDUAL_W-1:0] e3_residual_reg;
  wire        [    TABLE_W-1:0] cos_mag;
  wire        [    TABLE_W-1:0] sin_mag;
  wire                          cos_neg;
  wire                          sin_neg;
  reg         [   SCALED_W-1:0] e4_cos_reg;
  reg         [   SCALED_W-1:0] e4_sin_reg;
  reg                           e4_cos_neg_reg;
  reg                           e4_sin_neg_reg;
  reg signed  [     TURN_W-1:0] e4_turn_reg;
  wire        [   SCALED_W-1:0] cos_rounded;
  wire        [   SCALED_W-1:0] sin_rounded;
  wire signed [   WEIGHT_W-1:0] cos_weight;
  wire signed [   WEIGHT_W-1:0] sin_weight;
  reg signed  [   WEIGHT_W-1:0] e5_w_i_reg;
  reg signed  [   WEIGHT_W-1:0] e5_w_q_reg;
  reg signed  [     TURN_W-1:0] e5_turn_reg;
  reg signed  [   WEIGHT_W-1:0] e6_w_i_reg;
  reg signed  [   WEIGHT_W-1:0] e6_w_q_reg;
  reg signed  [TURN_PROD_W-1:0] e6_turn_i_reg;
  reg signed  [TURN_PROD_W-1:0] e6_turn_q_reg;
  wire        [   TURNED_W-1:0] turned_i;
  wire        [   TURNED_W-1:0] turned_q;
  reg signed  [   WEIGHT_W-1:0] e7_w_i_reg;
  reg signed  [   WEIGHT_W-1:0] e7_w_q_reg;

  // sample delay to the complex multiply
  reg signed  [       MF_W-1:0] y_i_reg                [0:Y_DELAY];
  reg signed  [       MF_W-1:0] y_q_reg                [0:Y_DELAY];

  // stages 8 to 10, complex multiply, round and saturate
  reg signed  [     PROD_W-1:0] e8_ii_reg;
  reg signed  [     PROD_W-1:0] e8_qq_reg;
  reg signed  [     PROD_W-1:0] e8_iq_reg;
  reg signed  [     PROD_W-1:0] e8_qi_reg;
  reg signed  [     PROD_W-1:0] e9_x_i_reg;
  reg signed  [     PROD_W-1:0] e9_x_q_reg;
  wire        [    ROUND_W-1:0] shifted_i;
  wire        [    ROUND_W-1:0] shifted_q;
  wire                          unused_fraction;
  wire                          unused_weight_fraction;
  reg         [   SAMPLE_W-1:0] out_i_reg;
  reg         [   SAMPLE_W-1:0] out_q_reg;

  cnr_context_ram #(
      .WIDTH       (CTX_W),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_burst_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier),
      .rd_data   (ctx_rd_data),
      .wr_en     (ctx_wr_en),
      .wr_carrier(e1_carrier_reg),
      .wr_data   (ctx_wr_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    e1_carrier_reg      <= in_carrier;
    e1_sample_valid_reg <= in_sample_valid;
    e1_launch_reg       <= in_launch;
    e1_freq_reg         <= in_freq;
    e1_gain_reg         <= in_gain;
  end

  // a launch restarts the phase on its own sample with the new burst's values
  assign phase_use = e1_launch_reg ? {PHASE_W{1'b0}} : ctx_rd_data[PHASE_W-1:0];
  assign freq_use = e1_launch_reg ? e1_freq_reg : ctx_rd_data[2*PHASE_W-1:PHASE_W];
  assign gain_use = e1_launch_reg ? e1_gain_reg : ctx_rd_data[CTX_W-1:2*PHASE_W];
  assign phase_next = e1_sample_valid_reg ? phase_use + freq_use : phase_use;
  assign ctx_wr_en = e1_valid_reg && (e1_sample_valid_reg || e1_launch_reg);
  assign ctx_wr_data = {gain_use, freq_use, phase_next};

  // the table holds the step edges, so the phase is rounded to the nearest step
  assign index_next = phase_use[PHASE_W-1:PHASE_W-INDEX_W] + {{(INDEX_W - 1) {1'b0}}, phase_use[ROUND_BIT]};

  // the low phase bits, read as signed, are what remains after the rounding
  always @(posedge clk) begin
    e2_index_reg    <= index_next;
    e2_residual_reg <= phase_use[RESIDUAL_W-1:0];
    e2_gain_reg     <= gain_use;
    e3_gain_reg     <= e2_gain_reg;
    e3_residual_reg <= e2_residual_reg;
  end

  cnr_sincos u_sincos (
      .clk    (clk),
      .phase  (e2_index_reg),
      .cos_mag(cos_mag),
      .cos_neg(cos_neg),
      .sin_mag(sin_mag),
      .sin_neg(sin_neg)
  );

  // gain times table, rounded to q4.11
  assign cos_rounded = e4_cos_reg + WEIGHT_HALF;
  assign sin_rounded = e4_sin_reg + WEIGHT_HALF;
  assign cos_weight  = $signed({1'b0, cos_rounded[SCALED_W-1:WEIGHT_SHIFT]});
  assign sin_weight  = $signed({1'b0, sin_rounded[SCALED_W-1:WEIGHT_SHIFT]});

  always @(posedge clk) begin
    e4_cos_reg     <= e3_gain_reg * cos_mag;
    e4_sin_reg     <= e3_gain_reg * sin_mag;
    e4_cos_neg_reg <= cos_neg;
    e4_sin_neg_reg <= sin_neg;
    e4_turn_reg    <= e3_residual_reg * TURN;
  end

  // the weight is gain * exp(-j phase), so its imaginary part is -gain * sin
  always @(posedge clk) begin
    e5_w_i_reg  <= e4_cos_neg_reg ? -cos_weight : cos_weight;
    e5_w_q_reg  <= e4_sin_neg_reg ? sin_weight : -sin_weight;
    e5_turn_reg <= e4_turn_reg;
  end

  // residual turn, w (1 - j delta) with delta under pi / 4096
  assign turned_i = {e6_w_i_reg, 1'b1, {(TURN_SHIFT - 1) {1'b0}}} +
      {{(TURNED_W - TURN_PROD_W) {e6_turn_i_reg[TURN_PROD_W-1]}}, e6_turn_i_reg};
  assign turned_q = {e6_w_q_reg, 1'b1, {(TURN_SHIFT - 1) {1'b0}}} -
      {{(TURNED_W - TURN_PROD_W) {e6_turn_q_reg[TURN_PROD_W-1]}}, e6_turn_q_reg};
  assign unused_weight_fraction = ^{
    cos_rounded[WEIGHT_SHIFT-1:0],
    sin_rounded[WEIGHT_SHIFT-1:0],
    turned_i[TURN_SHIFT-1:0],
    turned_q[TURN_SHIFT-1:0]
  };

  always @(posedge clk) begin
    e6_w_i_reg    <= e5_w_i_reg;
    e6_w_q_reg    <= e5_w_q_reg;
    e6_turn_i_reg <= e5_w_q_reg * e5_turn_reg;
    e6_turn_q_reg <= e5_w_i_reg * e5_turn_reg;
    e7_w_i_reg    <= turned_i[TURNED_W-1:TURN_SHIFT];
    e7_w_q_reg    <= turned_q[TURNED_W-1:TURN_SHIFT];
  end

  always @(posedge clk) begin
    y_i_reg[0] <= in_i;
    y_q_reg[0] <= in_q;
    for (k = 1; k <= Y_DELAY; k = k + 1) begin
      y_i_reg[k] <= y_i_reg[k-1];
      y_q_reg[k] <= y_q_reg[k-1];
    end
  end

  always @(posedge clk) begin
    e8_ii_reg  <= y_i_reg[Y_DELAY] * e7_w_i_reg;
    e8_qq_reg  <= y_q_reg[Y_DELAY] * e7_w_q_reg;
    e8_iq_reg  <= y_i_reg[Y_DELAY] * e7_w_q_reg;
    e8_qi_reg  <= y_q_reg[Y_DELAY] * e7_w_i_reg;
    e9_x_i_reg <= e8_ii_reg - e8_qq_reg + OUT_HALF;
    e9_x_q_reg <= e8_iq_reg + e8_qi_reg + OUT_HALF;
  end

  assign shifted_i = e9_x_i_reg[PROD_W-1:OUT_SHIFT];
  assign shifted_q = e9_x_q_reg[PROD_W-1:OUT_SHIFT];
  assign unused_fraction = ^{e9_x_i_reg[OUT_SHIFT-1:0], e9_x_q_reg[OUT_SHIFT-1:0]};

  always @(posedge clk) begin
    out_i_reg <= (shifted_i[ROUND_W-1:SAMPLE_W-1] == {(ROUND_W - SAMPLE_W + 1) {shifted_i[ROUND_W-1]}}) ?
        shifted_i[SAMPLE_W-1:0] : {shifted_i[ROUND_W-1], {(SAMPLE_W - 1) {!shifted_i[ROUND_W-1]}}};
    out_q_reg <= (shifted_q[ROUND_W-1:SAMPLE_W-1] == {(ROUND_W - SAMPLE_W + 1) {shifted_q[ROUND_W-1]}}) ?
        shifted_q[SAMPLE_W-1:0] : {shifted_q[ROUND_W-1], {(SAMPLE_W - 1) {!shifted_q[ROUND_W-1]}}};
  end

  assign out_i = out_i_reg;
  assign out_q = out_q_reg;

endmodule
