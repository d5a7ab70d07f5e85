`include "cnr_defs.vh"
`include "cnr_rrc_table.vh"

module cnr_mf #(
    parameter integer NUM_CARRIERS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire [2*NUM_CARRIERS-1:0] cfg_rolloff,

    input wire                    in_valid,
    input wire [  `CNR_CAR_W-1:0] in_carrier,
    input wire                    in_sample_valid,
    input wire                    in_gap,
    input wire [`CNR_FRAME_W-1:0] in_frame,
    input wire [ `CNR_SNUM_W-1:0] in_sample_num,
    input wire [   `CNR_IN_W-1:0] in_i,
    input wire [   `CNR_IN_W-1:0] in_q,

    output wire                    mf_valid,
    output wire [  `CNR_CAR_W-1:0] mf_carrier,
    output wire                    mf_sample_valid,
    output wire                    mf_gap,
    output wire [`CNR_FRAME_W-1:0] mf_frame,
    output wire [ `CNR_SNUM_W-1:0] mf_sample_num,
    output wire [   `CNR_MF_W-1:0] mf_i,
    output wire [   `CNR_MF_W-1:0] mf_q
);

  localparam integer CAR_IDX_W = $clog2(NUM_CARRIERS);
  localparam integer IN_W = `CNR_IN_W;
  localparam integer MF_W = `CNR_MF_W;
  localparam integer FRAME_W = `CNR_FRAME_W;
  localparam integer LO_W = `CNR_FRAME_LO_W;
  localparam integer SNUM_W = `CNR_SNUM_W;
  localparam integer TAPS = `CNR_MF_TAPS;
  localparam integer CENTRE = `CNR_MF_DELAY;
  localparam integer LINE = TAPS - 1;
  localparam integer COEF_W = 16;
  localparam integer SUM_W = IN_W + 1;
  localparam integer ACC_W = `CNR_RRC_ACC_W;
  localparam integer OUT_SHIFT = 13;
  localparam integer ROUND_W = ACC_W - OUT_SHIFT;
  localparam integer PAIR_W = 2 * IN_W;
  localparam integer SAMPLES_W = LINE * PAIR_W;
  localparam integer FRAMES_W = CENTRE * LO_W;
  localparam integer CTX_W = SAMPLES_W + FRAMES_W + CENTRE;
  localparam integer CTX_READ_STAGE = 0;
  localparam integer CTX_WRITE_STAGE = 1;
  localparam integer DELAY = 10;
  localparam integer SIDE = DELAY - 5;
  localparam [COEF_W*(CENTRE+1)-1:0] COEF_A020 = `CNR_RRC_A020;
  localparam [COEF_W*(CENTRE+1)-1:0] COEF_A025 = `CNR_RRC_A025;
  localparam [COEF_W*(CENTRE+1)-1:0] COEF_A035 = `CNR_RRC_A035;
  localparam signed [ACC_W-1:0] HALF = 1 << (OUT_SHIFT - 1);

  generate
    if (CTX_WRITE_STAGE - CTX_READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_span
      cnr_elab_error_mf_loop_span u_error ();
    end
    if (TAPS != 2 * CENTRE + 1) begin : g_bad_taps
      cnr_elab_error_mf_taps u_error ();
    end
  endgenerate

  integer                       k;

  // stage 1, delay line read
  reg                           s1_valid_reg;
  reg        [  `CNR_CAR_W-1:0] s1_carrier_reg;
  reg                           s1_sample_valid_reg;
  reg                           s1_gap_reg;
  reg        [     FRAME_W-1:0] s1_frame_reg;
  reg        [      SNUM_W-1:0] s1_num_reg;
  reg        [      PAIR_W-1:0] s1_x_reg;
  reg        [             1:0] s1_rolloff_reg;
  wire       [       CTX_W-1:0] line_rd;
  wire       [       CTX_W-1:0] line_wr;
  wire       [   SAMPLES_W-1:0] line_samples;
  wire       [    FRAMES_W-1:0] line_frames;
  wire       [      CENTRE-1:0] line_gaps;
  wire                          line_wr_en;

  // stage 2, taps
  reg                           s2_valid_reg;
  reg        [  `CNR_CAR_W-1:0] s2_carrier_reg;
  reg                           s2_sample_valid_reg;
  reg                           s2_gap_reg;
  reg        [     FRAME_W-1:0] s2_frame_reg;
  reg        [        LO_W-1:0] s2_centre_lo_reg;
  reg        [      SNUM_W-1:0] s2_num_reg;
  reg        [ TAPS*PAIR_W-1:0] s2_taps_reg;
  reg        [             1:0] s2_rolloff_reg;

  // stage 3, folded pairs and coefficients
  reg                           s3_valid_reg;
  reg        [  `CNR_CAR_W-1:0] s3_carrier_reg;
  reg                           s3_sample_valid_reg;
  reg                           s3_gap_reg;
  reg        [FRAME_W-LO_W-1:0] s3_frame_hi_reg;
  reg        [        LO_W-1:0] s3_centre_lo_reg;
  reg                           s3_borrow_reg;
  reg        [      SNUM_W-1:0] s3_num_reg;
  reg signed [       SUM_W-1:0] s3_pair_i_reg         [0:CENTRE];
  reg signed [       SUM_W-1:0] s3_pair_q_reg         [0:CENTRE];
  reg signed [      COEF_W-1:0] s3_coef_reg           [0:CENTRE];

  // stage 4, products
  reg                           s4_valid_reg;
  reg        [  `CNR_CAR_W-1:0] s4_carrier_reg;
  reg                           s4_sample_valid_reg;
  reg                           s4_gap_reg;
  reg        [     FRAME_W-1:0] s4_frame_reg;
  reg        [      SNUM_W-1:0] s4_num_reg;
  reg signed [       ACC_W-1:0] s4_prod_i_reg         [0:CENTRE];
  reg signed [       ACC_W-1:0] s4_prod_q_reg         [0:CENTRE];

  // stages 5 to 8, adder tree
  reg signed [       ACC_W-1:0] s5_sum_i_reg          [     0:4];
  reg signed [       ACC_W-1:0] s5_sum_q_reg          [     0:4];
  reg signed [       ACC_W-1:0] s6_sum_i_reg          [     0:2];
  reg signed [       ACC_W-1:0] s6_sum_q_reg          [     0:2];
  reg signed [       ACC_W-1:0] s7_sum_i_reg          [     0:1];
  reg signed [       ACC_W-1:0] s7_sum_q_reg          [     0:1];
  reg signed [       ACC_W-1:0] s8_sum_i_reg;
  reg signed [       ACC_W-1:0] s8_sum_q_reg;

  // stage 9, rounded, stage 10, output
  reg signed [       ACC_W-1:0] s9_round_i_reg;
  reg signed [       ACC_W-1:0] s9_round_q_reg;
  reg                           out_valid_reg;
  reg        [  `CNR_CAR_W-1:0] out_carrier_reg;
  reg                           out_sample_valid_reg;
  reg                           out_gap_reg;
  reg        [     FRAME_W-1:0] out_frame_reg;
  reg        [      SNUM_W-1:0] out_num_reg;
  reg        [        MF_W-1:0] out_i_reg;
  reg        [        MF_W-1:0] out_q_reg;
  wire       [     ROUND_W-1:0] shifted_i;
  wire       [     ROUND_W-1:0] shifted_q;
  wire                          unused_fraction;

  // side fields from stage 4 to the output
  reg        [        SIDE-1:0] side_valid_reg;
  reg        [  `CNR_CAR_W-1:0] side_carrier_reg      [0:SIDE-1];
  reg        [        SIDE-1:0] side_sample_valid_reg;
  reg        [        SIDE-1:0] side_gap_reg;
  reg        [     FRAME_W-1:0] side_frame_reg        [0:SIDE-1];
  reg        [      SNUM_W-1:0] side_num_reg          [0:SIDE-1];

  // per-carrier delay line, newest sample first
  cnr_context_ram #(
      .WIDTH       (CTX_W),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_line_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid && in_sample_valid),
      .rd_carrier(in_carrier[CAR_IDX_W-1:0]),
      .rd_data   (line_rd),
      .wr_en     (line_wr_en),
      .wr_carrier(s1_carrier_reg[CAR_IDX_W-1:0]),
      .wr_data   (line_wr)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_carrier_reg      <= in_carrier;
    s1_sample_valid_reg <= in_sample_valid;
    s1_gap_reg          <= in_gap;
    s1_frame_reg        <= in_frame;
    s1_num_reg          <= in_sample_num;
    s1_x_reg            <= {in_q, in_i};
    s1_rolloff_reg      <= cfg_rolloff[2*in_carrier[CAR_IDX_W-1:0]+:2];
  end

  // shift the new sample in and write the line back
  assign line_samples = line_rd[SAMPLES_W-1:0];
  assign line_frames = line_rd[SAMPLES_W+FRAMES_W-1:SAMPLES_W];
  assign line_gaps = line_rd[CTX_W-1:SAMPLES_W+FRAMES_W];
  assign line_wr_en = s1_valid_reg && s1_sample_valid_reg;
  assign line_wr = {
    line_gaps[CENTRE-2:0],
    s1_gap_reg,
    line_frames[FRAMES_W-LO_W-1:0],
    s1_frame_reg[LO_W-1:0],
    line_samples[SAMPLES_W-PAIR_W-1:0],
    s1_x_reg
  };

  always @(posedge clk) begin
    s2_carrier_reg <= s1_carrier_reg;
    s2_sample_valid_reg <= s1_sample_valid_reg;
    s2_gap_reg <= line_gaps[CENTRE-1];
    s2_frame_reg <= s1_frame_reg;
    s2_centre_lo_reg    <= s1_sample_valid_reg ? line_frames[FRAMES_W-1:FRAMES_W-LO_W] : s1_frame_reg[LO_W-1:0];
    s2_num_reg <= s1_num_reg;
    s2_taps_reg <= {line_samples, s1_x_reg};
    s2_rolloff_reg <= s1_rolloff_reg;
  end

  // fold the symmetric taps
  always @(posedge clk) begin
    s3_carrier_reg      <= s2_carrier_reg;
    s3_sample_valid_reg <= s2_sample_valid_reg;
    s3_gap_reg          <= s2_gap_reg;
    s3_frame_hi_reg     <= s2_frame_reg[FRAME_W-1:LO_W];
    s3_centre_lo_reg    <= s2_centre_lo_reg;
    s3_borrow_reg       <= (s2_centre_lo_reg > s2_frame_reg[LO_W-1:0]);
    s3_num_reg          <= s2_num_reg;
    for (k = 0; k < CENTRE; k = k + 1) begin
      s3_pair_i_reg[k] <= $signed(
          {s2_taps_reg[k*PAIR_W+IN_W-1], s2_taps_reg[k*PAIR_W+:IN_W]}
      ) + $signed(
          {s2_taps_reg[(LINE-k)*PAIR_W+IN_W-1], s2_taps_reg[(LINE-k)*PAIR_W+:IN_W]}
      );
      s3_pair_q_reg[k] <= $signed(
          {s2_taps_reg[k*PAIR_W+PAIR_W-1], s2_taps_reg[k*PAIR_W+IN_W+:IN_W]}
      ) + $signed(
          {s2_taps_reg[(LINE-k)*PAIR_W+PAIR_W-1], s2_taps_reg[(LINE-k)*PAIR_W+IN_W+:IN_W]}
      );
    end
    s3_pair_i_reg[CENTRE] <= $signed(
        {s2_taps_reg[CENTRE*PAIR_W+IN_W-1], s2_taps_reg[CENTRE*PAIR_W+:IN_W]}
    );
    s3_pair_q_reg[CENTRE] <= $signed(
        {s2_taps_reg[CENTRE*PAIR_W+PAIR_W-1], s2_taps_reg[CENTRE*PAIR_W+IN_W+:IN_W]}
    );
    for (k = 0; k <= CENTRE; k = k + 1) begin
      case (s2_rolloff_reg)
        2'd0: s3_coef_reg[k] <= COEF_A020[k*COEF_W+:COEF_W];
        2'd1: s3_coef_reg[k] <= COEF_A025[k*COEF_W+:COEF_W];
        default: s3_coef_reg[k] <= COEF_A035[k*COEF_W+:COEF_W];
      endcase
    end
  end

  // multiply, then rebuild the centre frame from its low bits
  always @(posedge clk) begin
    s4_carrier_reg <= s3_carrier_reg;
    s4_sample_valid_reg <= s3_sample_valid_reg;
    s4_gap_reg <= s3_gap_reg;
    s4_frame_reg <= {
      s3_frame_hi_reg - {{(FRAME_W - LO_W - 1) {1'b0}}, s3_borrow_reg}, s3_centre_lo_reg
    };
    s4_num_reg <= s3_num_reg;
    for (k = 0; k <= CENTRE; k = k + 1) begin
      s4_prod_i_reg[k] <= s3_pair_i_reg[k] * s3_coef_reg[k];
      s4_prod_q_reg[k] <= s3_pair_q_reg[k] * s3_coef_reg[k];
    end
  end

  // adder tree
  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      s5_sum_i_reg[k] <= s4_prod_i_reg[2*k] + s4_prod_i_reg[2*k+1];
      s5_sum_q_reg[k] <= s4_prod_q_reg[2*k] + s4_prod_q_reg[2*k+1];
    end
    s5_sum_i_reg[4] <= s4_prod_i_reg[CENTRE];
    s5_sum_q_reg[4] <= s4_prod_q_reg[CENTRE];
    for (k = 0; k < 2; k = k + 1) begin
      s6_sum_i_reg[k] <= s5_sum_i_reg[2*k] + s5_sum_i_reg[2*k+1];
      s6_sum_q_reg[k] <= s5_sum_q_reg[2*k] + s5_sum_q_reg[2*k+1];
    end
    s6_sum_i_reg[2] <= s5_sum_i_reg[4];
    s6_sum_q_reg[2] <= s5_sum_q_reg[4];
    s7_sum_i_reg[0] <= s6_sum_i_reg[0] + s6_sum_i_reg[1];
    s7_sum_q_reg[0] <= s6_sum_q_reg[0] + s6_sum_q_reg[1];
    s7_sum_i_reg[1] <= s6_sum_i_reg[2];
    s7_sum_q_reg[1] <= s6_sum_q_reg[2];
    s8_sum_i_reg <= s7_sum_i_reg[0] + s7_sum_i_reg[1];
    s8_sum_q_reg <= s7_sum_q_reg[0] + s7_sum_q_reg[1];
    s9_round_i_reg <= s8_sum_i_reg + HALF;
    s9_round_q_reg <= s8_sum_q_reg + HALF;
  end

  // output fits MF_W bits for any 12-bit input, the generator checks the bound
  assign shifted_i = s9_round_i_reg[ACC_W-1:OUT_SHIFT];
  assign shifted_q = s9_round_q_reg[ACC_W-1:OUT_SHIFT];
  assign unused_fraction = ^{s9_round_i_reg[OUT_SHIFT-1:0], s9_round_q_reg[OUT_SHIFT-1:0],
                             shifted_i[ROUND_W-1:MF_W], shifted_q[ROUND_W-1:MF_W]};

  // side fields
  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= {SIDE{1'b0}};
      out_valid_reg  <= 1'b0;
    end else begin
      side_valid_reg <= {side_valid_reg[SIDE-2:0], s4_valid_reg};
      out_valid_reg  <= side_valid_reg[SIDE-1];
    end
  end

  always @(posedge clk) begin
    side_sample_valid_reg <= {side_sample_valid_reg[SIDE-2:0], s4_sample_valid_reg};
    side_gap_reg          <= {side_gap_reg[SIDE-2:0], s4_gap_reg};
    side_carrier_reg[0]   <= s4_carrier_reg;
    side_frame_reg[0]     <= s4_frame_reg;
    side_num_reg[0]       <= s4_num_reg;
    for (k = 1; k < SIDE; k = k + 1) begin
      side_carrier_reg[k] <= side_carrier_reg[k-1];
      side_frame_reg[k]   <= side_frame_reg[k-1];
      side_num_reg[k]     <= side_num_reg[k-1];
    end
    out_carrier_reg      <= side_carrier_reg[SIDE-1];
    out_sample_valid_reg <= side_sample_valid_reg[SIDE-1];
    out_gap_reg          <= side_gap_reg[SIDE-1];
    out_frame_reg        <= side_frame_reg[SIDE-1];
    out_num_reg          <= side_num_reg[SIDE-1];
    out_i_reg            <= shifted_i[MF_W-1:0];
    out_q_reg            <= shifted_q[MF_W-1:0];
  end

  assign mf_valid = out_valid_reg;
  assign mf_carrier = out_carrier_reg;
  assign mf_sample_valid = out_valid_reg && out_sample_valid_reg;
  assign mf_gap = mf_sample_valid && out_gap_reg;
  assign mf_frame = out_frame_reg;
  assign mf_sample_num = out_num_reg;
  assign mf_i = mf_sample_valid ? out_i_reg : {MF_W{1'b0}};
  assign mf_q = mf_sample_valid ? out_q_reg : {MF_W{1'b0}};

endmodule
