`include "cnr_defs.vh"

module cnr_acq_corr #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = $clog2(NUM_CARRIERS),
    parameter integer MAX_PREAMBLE = 128,
    parameter integer ETA_ENTRIES = MAX_PREAMBLE / 8 + 1,
    parameter integer HIST_W = 10,
    parameter integer NUM_SEG = MAX_PREAMBLE / 8,
    parameter integer LEVELS = $clog2(NUM_SEG),
    parameter integer C_W = HIST_W + 3,
    parameter integer P_W = 2 * C_W - 1,
    parameter integer SQ_W = 2 * HIST_W - 2,
    parameter integer S_W = P_W + LEVELS,
    parameter integer E_W = SQ_W + 4 + LEVELS,
    parameter integer T_W = E_W + 3
) (
    input wire clk,
    input wire rst_n,

    input wire [`CNR_ETA_W*ETA_ENTRIES-1:0] cfg_eta,

    // stage 3 record
    input wire             in_valid,
    input wire [CAR_W-1:0] in_carrier,
    input wire             in_sample_valid,

    // stage 1
    input wire [2*HIST_W*MAX_PREAMBLE-1:0] in_samples,
    input wire [         MAX_PREAMBLE-1:0] in_signs,

    // stage 4
    input wire [`CNR_SEG_W-1:0] in_seg_tag,
    input wire [`CNR_SEG_W-1:0] in_seg_hold,
    output wire [2*C_W*NUM_SEG-1:0] out_corr,

    // stage 9 + LEVELS
    output reg [S_W-1:0] out_power_tag,
    output reg [S_W-1:0] out_power_hold,
    output reg [S_W-1:0] out_power_prior,
    output reg [E_W-1:0] out_energy,
    output reg [T_W-1:0] out_thresh,
    output reg           out_pass
);

  localparam integer A_W = HIST_W + 1;
  localparam integer B_W = HIST_W + 2;
  localparam integer E1_W = SQ_W + 1;
  localparam integer E2_W = SQ_W + 2;
  localparam integer E3_W = SQ_W + 3;
  localparam integer SEG_E_W = SQ_W + 4;
  localparam integer E_HI_W = E_W - `CNR_ETA_W;
  localparam integer CMP_W = (S_W > T_W) ? S_W : T_W;

  // record, stages 4 to 6
  reg     [                      2:0] valid_pipe_reg;
  reg     [                      2:0] sample_valid_pipe_reg;
  reg     [              3*CAR_W-1:0] carrier_pipe_reg;

  // stage 2
  reg     [      2*4*A_W*NUM_SEG-1:0] pair_reg;
  reg     [            4*NUM_SEG-1:0] negatives2_reg;
  reg     [  2*SQ_W*MAX_PREAMBLE-1:0] square_reg;

  // stage 3
  reg     [      2*2*B_W*NUM_SEG-1:0] quad_reg;
  reg     [            4*NUM_SEG-1:0] negatives3_reg;
  reg     [    E1_W*MAX_PREAMBLE-1:0] energy1_reg;

  // stage 4
  reg     [        2*C_W*NUM_SEG-1:0] corr_reg;
  reg     [  E2_W*MAX_PREAMBLE/2-1:0] energy2_reg;

  // stage 5
  reg     [    2*(P_W-1)*NUM_SEG-1:0] square_corr_reg;
  reg     [  E3_W*MAX_PREAMBLE/4-1:0] energy3_reg;
  reg     [           `CNR_SEG_W-1:0] seg_tag5_reg;
  reg     [           `CNR_SEG_W-1:0] seg_hold5_reg;
  reg     [           `CNR_ETA_W-1:0] eta5_reg;

  // stage 6
  reg     [          P_W*NUM_SEG-1:0] power_reg;
  reg     [      SEG_E_W*NUM_SEG-1:0] seg_energy_reg;
  reg     [              NUM_SEG-1:0] mask_tag_reg;
  reg     [              NUM_SEG-1:0] mask_hold_reg;
  wire    [          P_W*NUM_SEG-1:0] power_tag_terms;
  wire    [          P_W*NUM_SEG-1:0] power_hold_terms;
  wire    [          P_W*NUM_SEG-1:0] prior_power;
  wire    [          P_W*NUM_SEG-1:0] power_prior_terms;
  wire    [      SEG_E_W*NUM_SEG-1:0] energy_terms;

  // stage 6 + LEVELS
  wire    [                  S_W-1:0] power_tag_sum;
  wire    [                  S_W-1:0] power_hold_sum;
  wire    [                  S_W-1:0] power_prior_sum;
  wire    [                  E_W-1:0] energy_sum;
  reg     [`CNR_ETA_W*(LEVELS+1)-1:0] eta_pipe_reg;
  wire    [           `CNR_ETA_W-1:0] eta_at_sum;

  // stage 7 + LEVELS
  reg     [                     31:0] product_lo_reg;
  reg     [    `CNR_ETA_W+E_HI_W-1:0] product_hi_reg;
  reg     [                  S_W-1:0] power_tag7_reg;
  reg     [                  S_W-1:0] power_hold7_reg;
  reg     [                  S_W-1:0] power_prior7_reg;
  reg     [                  E_W-1:0] energy7_reg;

  // stage 8 + LEVELS
  reg     [                  T_W-1:0] thresh8_reg;
  reg     [                  S_W-1:0] power_tag8_reg;
  reg     [                  S_W-1:0] power_hold8_reg;
  reg     [                  S_W-1:0] power_prior8_reg;
  reg     [                  E_W-1:0] energy8_reg;

  reg     [           `CNR_ETA_W-1:0] eta_select;
  integer                             entry;

  genvar k;
  genvar j;
  generate
    for (k = 0; k < NUM_SEG; k = k + 1) begin : g_seg
      localparam [`CNR_SEG_W-1:0] SEG_INDEX = k;

      // sign applied as ones' complement, the missing ones are added back per segment
      wire [8*HIST_W-1:0] flipped_i;
      wire [8*HIST_W-1:0] flipped_q;
      for (j = 0; j < 8; j = j + 1) begin : g_flip
        assign flipped_i[j*HIST_W+:HIST_W] = in_samples[(8*k+j)*2*HIST_W+:HIST_W] ^ {HIST_W{in_signs[8*k+j]}};
        assign flipped_q[j*HIST_W+:HIST_W] =
            in_samples[(8*k+j)*2*HIST_W+HIST_W+:HIST_W] ^ {HIST_W{in_signs[8*k+j]}};
      end

      always @(posedge clk) begin : p_stage2
        integer p;
        for (p = 0; p < 4; p = p + 1) begin
          pair_reg[(8*k+p)*A_W+:A_W] <= {flipped_i[(2*p)*HIST_W+HIST_W-1], flipped_i[(2*p)*HIST_W+:HIST_W]} +
              {flipped_i[(2*p+1)*HIST_W+HIST_W-1], flipped_i[(2*p+1)*HIST_W+:HIST_W]};
          pair_reg[(8*k+4+p)*A_W+:A_W] <= {flipped_q[(2*p)*HIST_W+HIST_W-1], flipped_q[(2*p)*HIST_W+:HIST_W]} +
              {flipped_q[(2*p+1)*HIST_W+HIST_W-1], flipped_q[(2*p+1)*HIST_W+:HIST_W]};
        end
        negatives2_reg[4*k+:4] <= {3'd0, in_signs[8*k]} + {3'd0, in_signs[8*k+1]} + {3'd0, in_signs[8*k+2]} +
            {3'd0, in_signs[8*k+3]} + {3'd0, in_signs[8*k+4]} + {3'd0, in_signs[8*k+5]} +
            {3'd0, in_signs[8*k+6]} + {3'd0, in_signs[8*k+7]};
      end

      always @(posedge clk) begin : p_stage3
        integer p;
        for (p = 0; p < 2; p = p + 1) begin
          quad_reg[(4*k+p)*B_W+:B_W] <= {pair_reg[(8*k+2*p)*A_W+A_W-1], pair_reg[(8*k+2*p)*A_W+:A_W]} +
              {pair_reg[(8*k+2*p+1)*A_W+A_W-1], pair_reg[(8*k+2*p+1)*A_W+:A_W]};
          quad_reg[(4*k+2+p)*B_W+:B_W] <= {pair_reg[(8*k+4+2*p)*A_W+A_W-1], pair_reg[(8*k+4+2*p)*A_W+:A_W]} +
              {pair_reg[(8*k+4+2*p+1)*A_W+A_W-1], pair_reg[(8*k+4+2*p+1)*A_W+:A_W]};
        end
        negatives3_reg[4*k+:4] <= negatives2_reg[4*k+:4];
      end

      always @(posedge clk) begin : p_stage4
        corr_reg[(2*k)*C_W+:C_W] <= {quad_reg[(4*k)*B_W+B_W-1], quad_reg[(4*k)*B_W+:B_W]} +
            {quad_reg[(4*k+1)*B_W+B_W-1], quad_reg[(4*k+1)*B_W+:B_W]} + {{(C_W - 4) {1'b0}}, negatives3_reg[4*k+:4]};
        corr_reg[(2*k+1)*C_W+:C_W] <= {quad_reg[(4*k+2)*B_W+B_W-1], quad_reg[(4*k+2)*B_W+:B_W]} +
            {quad_reg[(4*k+3)*B_W+B_W-1], quad_reg[(4*k+3)*B_W+:B_W]} + {{(C_W - 4) {1'b0}}, negatives3_reg[4*k+:4]};
      end

      // the rails saturate symmetrically, so |C| < 2^(C_W-1) and a square never reaches 2^(P_W-1)
      // verilator lint_off UNUSEDSIGNAL
      wire signed [2*C_W-1:0] square_i = $signed(
          corr_reg[(2*k)*C_W+:C_W]
      ) * $signed(
          corr_reg[(2*k)*C_W+:C_W]
      );
      wire signed [2*C_W-1:0] square_q = $signed(
          corr_reg[(2*k+1)*C_W+:C_W]
      ) * $signed(
          corr_reg[(2*k+1)*C_W+:C_W]
      );
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin : p_stage5
        square_corr_reg[(2*k)*(P_W-1)+:P_W-1]   <= square_i[P_W-2:0];
        square_corr_reg[(2*k+1)*(P_W-1)+:P_W-1] <= square_q[P_W-2:0];
      end

      always @(posedge clk) begin : p_stage6
        power_reg[k*P_W+:P_W] <= {1'b0, square_corr_reg[(2*k)*(P_W-1)+:P_W-1]} +
            {1'b0, square_corr_reg[(2*k+1)*(P_W-1)+:P_W-1]};
        seg_energy_reg[k*SEG_E_W+:SEG_E_W] <= {1'b0, energy3_reg[(2*k)*E3_W+:E3_W]} +
            {1'b0, energy3_reg[(2*k+1)*E3_W+:E3_W]};
        mask_tag_reg[k] <= (SEG_INDEX < seg_tag5_reg);
        mask_hold_reg[k] <= (SEG_INDEX < seg_hold5_reg);
      end

      assign power_tag_terms[k*P_W+:P_W] = power_reg[k*P_W+:P_W] & {P_W{mask_tag_reg[k]}};
      assign power_hold_terms[k*P_W+:P_W] = power_reg[k*P_W+:P_W] & {P_W{mask_hold_reg[k]}};
      assign power_prior_terms[k*P_W+:P_W] = prior_power[k*P_W+:P_W] & {P_W{mask_tag_reg[k]}};
      assign energy_terms[k*SEG_E_W+:SEG_E_W] = seg_energy_reg[k*SEG_E_W+:SEG_E_W] & {SEG_E_W{mask_tag_reg[k]}};
    end

    // sample energies
    for (k = 0; k < MAX_PREAMBLE; k = k + 1) begin : g_sample
      // a rail never holds its most negative code, so its square fits SQ_W bits
      // verilator lint_off UNUSEDSIGNAL
      wire signed [2*HIST_W-1:0] square_i = $signed(
          in_samples[k*2*HIST_W+:HIST_W]
      ) * $signed(
          in_samples[k*2*HIST_W+:HIST_W]
      );
      wire signed [2*HIST_W-1:0] square_q = $signed(
          in_samples[k*2*HIST_W+HIST_W+:HIST_W]
      ) * $signed(
          in_samples[k*2*HIST_W+HIST_W+:HIST_W]
      );
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        square_reg[(2*k)*SQ_W+:SQ_W] <= square_i[SQ_W-1:0];
        square_reg[(2*k+1)*SQ_W+:SQ_W] <= square_q[SQ_W-1:0];
        energy1_reg[k*E1_W+:E1_W] <= {1'b0, square_reg[(2*k)*SQ_W+:SQ_W]} + {1'b0, square_reg[(2*k+1)*SQ_W+:SQ_W]};
      end
    end

    for (k = 0; k < MAX_PREAMBLE / 2; k = k + 1) begin : g_energy2
      always @(posedge clk) begin
        energy2_reg[k*E2_W+:E2_W] <= {1'b0, energy1_reg[(2*k)*E1_W+:E1_W]} + {1'b0, energy1_reg[(2*k+1)*E1_W+:E1_W]};
      end
    end

    for (k = 0; k < MAX_PREAMBLE / 4; k = k + 1) begin : g_energy3
      always @(posedge clk) begin
        energy3_reg[k*E3_W+:E3_W] <= {1'b0, energy2_reg[(2*k)*E2_W+:E2_W]} + {1'b0, energy2_reg[(2*k+1)*E2_W+:E2_W]};
      end
    end
  endgenerate

  assign out_corr = corr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= 3'b000;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[1:0], in_valid};
    end
  end

  always @(posedge clk) begin
    sample_valid_pipe_reg <= {sample_valid_pipe_reg[1:0], in_sample_valid};
    carrier_pipe_reg      <= {carrier_pipe_reg[2*CAR_W-1:0], in_carrier};
  end

  // segment powers of the carrier's previous sample, read at stage 5 and written at stage 6
  cnr_context_ram #(
      .WIDTH       (P_W * NUM_SEG),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_prior (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (valid_pipe_reg[1]),
      .rd_carrier(carrier_pipe_reg[CAR_W+:CAR_W]),
      .rd_data   (prior_power),
      .wr_en     (valid_pipe_reg[2] && sample_valid_pipe_reg[2]),
      .wr_carrier(carrier_pipe_reg[2*CAR_W+:CAR_W]),
      .wr_data   (power_reg)
  );

  // threshold factor for the tagged preamble length
  always @(*) begin
    eta_select = {`CNR_ETA_W{1'b1}};
    for (entry = 0; entry < ETA_ENTRIES; entry = entry + 1) begin
      if (in_seg_tag == entry[`CNR_SEG_W-1:0]) begin
        eta_select = cfg_eta[entry*`CNR_ETA_W+:`CNR_ETA_W];
      end
    end
  end

  always @(posedge clk) begin
    seg_tag5_reg  <= in_seg_tag;
    seg_hold5_reg <= in_seg_hold;
    eta5_reg      <= eta_select;
  end

  // prefix sums over the segments
  cnr_acq_sum #(
      .COUNT (NUM_SEG),
      .IN_W  (P_W),
      .OUT_W (S_W),
      .LEVELS(LEVELS)
  ) u_power_tag (
      .clk     (clk),
      .in_data (power_tag_terms),
      .out_data(power_tag_sum)
  );

  cnr_acq_sum #(
      .COUNT (NUM_SEG),
      .IN_W  (P_W),
      .OUT_W (S_W),
      .LEVELS(LEVELS)
  ) u_power_hold (
      .clk     (clk),
      .in_data (power_hold_terms),
      .out_data(power_hold_sum)
  );

  cnr_acq_sum #(
      .COUNT (NUM_SEG),
      .IN_W  (P_W),
      .OUT_W (S_W),
      .LEVELS(LEVELS)
  ) u_power_prior (
      .clk     (clk),
      .in_data (power_prior_terms),
      .out_data(power_prior_sum)
  );

  cnr_acq_sum #(
      .COUNT (NUM_SEG),
      .IN_W  (SEG_E_W),
      .OUT_W (E_W),
      .LEVELS(LEVELS)
  ) u_energy (
      .clk     (clk),
      .in_data (energy_terms),
      .out_data(energy_sum)
  );

  // eta follows the record through the adder trees
  always @(posedge clk) begin : p_eta_pipe
    integer level;
    eta_pipe_reg[0+:`CNR_ETA_W] <= eta5_reg;
    for (level = 1; level <= LEVELS; level = level + 1) begin
      eta_pipe_reg[level*`CNR_ETA_W+:`CNR_ETA_W] <= eta_pipe_reg[(level-1)*`CNR_ETA_W+:`CNR_ETA_W];
    end
  end

  assign eta_at_sum = eta_pipe_reg[LEVELS*`CNR_ETA_W+:`CNR_ETA_W];

  // threshold eta * 8 * E, split so that no product exceeds 16 x 16
  always @(posedge clk) begin
    product_lo_reg   <= eta_at_sum * energy_sum[`CNR_ETA_W-1:0];
    product_hi_reg   <= eta_at_sum * energy_sum[E_W-1:`CNR_ETA_W];
    power_tag7_reg   <= power_tag_sum;
    power_hold7_reg  <= power_hold_sum;
    power_prior7_reg <= power_prior_sum;
    energy7_reg      <= energy_sum;
  end

  // rounded up, so that S >= thresh is exactly S * 2^16 >= eta * 8 * E
  always @(posedge clk) begin
    thresh8_reg <= {{(T_W - `CNR_ETA_W - E_HI_W - 3) {1'b0}}, product_hi_reg, 3'b000} +
        {{(T_W - 19) {1'b0}}, product_lo_reg[31:13]} + {{(T_W - 1) {1'b0}}, |product_lo_reg[12:0]};
    power_tag8_reg <= power_tag7_reg;
    power_hold8_reg <= power_hold7_reg;
    power_prior8_reg <= power_prior7_reg;
    energy8_reg <= energy7_reg;
  end

  always @(posedge clk) begin
    out_pass <= ({{(CMP_W - S_W) {1'b0}}, power_tag8_reg} >= {{(CMP_W - T_W) {1'b0}}, thresh8_reg});
    out_thresh <= thresh8_reg;
    out_power_tag <= power_tag8_reg;
    out_power_hold <= power_hold8_reg;
    out_power_prior <= power_prior8_reg;
    out_energy <= energy8_reg;
  end

endmodule
