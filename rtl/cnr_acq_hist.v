`include "cnr_defs.vh"

module cnr_acq_hist #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer HIST_W = 10,
    parameter integer CAR_W = $clog2(NUM_CARRIERS)
) (
    input wire clk,
    input wire rst_n,

    input wire [`CNR_SHIFT_W-1:0] cfg_hist_shift,

    input wire             pre_wr_en,
    input wire [CAR_W-1:0] pre_wr_carrier,
    input wire [      2:0] pre_wr_word,
    input wire [     31:0] pre_wr_data,

    input wire                 in_valid,
    input wire [    CAR_W-1:0] in_carrier,
    input wire                 in_sample_valid,
    input wire [`CNR_MF_W-1:0] in_i,
    input wire [`CNR_MF_W-1:0] in_q,

    output wire [2*HIST_W*MAX_PREAMBLE-1:0] out_samples,
    output wire [         MAX_PREAMBLE-1:0] out_signs
);

  localparam integer PAIR_W = 2 * HIST_W;
  localparam integer DEPTH = 2 * MAX_PREAMBLE - 1;
  localparam integer WORD_W = DEPTH * PAIR_W;
  localparam integer PRE_WORDS = MAX_PREAMBLE / 32;
  localparam integer ROUND_W = `CNR_MF_W + 1;
  localparam signed [ROUND_W-1:0] HIST_MAX = (1 <<< (HIST_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] HIST_MIN = -HIST_MAX;

  reg                  write_reg;
  reg  [    CAR_W-1:0] carrier_reg;
  reg  [`CNR_MF_W-1:0] sample_i_reg;
  reg  [`CNR_MF_W-1:0] sample_q_reg;
  wire [   WORD_W-1:0] word;
  wire [   WORD_W-1:0] word_next;
  wire [   PAIR_W-1:0] sample;
  wire [  ROUND_W-1:0] round_bias;

  // quantizer, round half up then saturate symmetrically
  assign round_bias = {{(ROUND_W - 1) {1'b0}}, 1'b1} << cfg_hist_shift >> 1;

  function [HIST_W-1:0] quantize;
    input [`CNR_MF_W-1:0] value;
    input [ROUND_W-1:0] bias;
    input [`CNR_SHIFT_W-1:0] shift;
    reg signed [ROUND_W-1:0] sum;
    reg signed [ROUND_W-1:0] scaled;
    begin
      sum = $signed({value[`CNR_MF_W-1], value}) + $signed(bias);
      scaled = sum >>> shift;
      if (scaled > HIST_MAX) begin
        scaled = HIST_MAX;
      end else if (scaled < HIST_MIN) begin
        scaled = HIST_MIN;
      end
      quantize = scaled[HIST_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
    end else begin
      write_reg <= in_valid && in_sample_valid;
    end
  end

  // The sample is quantized after its register, in the write cycle, so that the input ports reach
  // no more than a register.
  always @(posedge clk) begin
    carrier_reg  <= in_carrier;
    sample_i_reg <= in_i;
    sample_q_reg <= in_q;
  end

  assign sample = {
    quantize(sample_q_reg, round_bias, cfg_hist_shift),
    quantize(sample_i_reg, round_bias, cfg_hist_shift)
  };

  // history word, sample j is the j-th newest valid sample before this one
  cnr_context_ram #(
      .WIDTH       (WORD_W),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_history (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier),
      .rd_data   (word),
      .wr_en     (write_reg),
      .wr_carrier(carrier_reg),
      .wr_data   (word_next)
  );

  assign word_next = {word[WORD_W-PAIR_W-1:0], sample};

  // candidate samples, every other history entry, oldest first
  genvar n;
  generate
    for (n = 0; n < MAX_PREAMBLE; n = n + 1) begin : g_tap
      assign out_samples[n*PAIR_W+:PAIR_W] = word[(DEPTH-1-2*n)*PAIR_W+:PAIR_W];
    end

    for (n = 0; n < PRE_WORDS; n = n + 1) begin : g_preamble
      cnr_context_ram #(
          .WIDTH       (32),
          .NUM_CARRIERS(NUM_CARRIERS)
      ) u_preamble (
          .clk       (clk),
          .rst_n     (rst_n),
          .rd_en     (in_valid),
          .rd_carrier(in_carrier),
          .rd_data   (out_signs[n*32+:32]),
          .wr_en     (pre_wr_en && (pre_wr_word == n)),
          .wr_carrier(pre_wr_carrier),
          .wr_data   (pre_wr_data)
      );
    end
  endgenerate

endmodule
