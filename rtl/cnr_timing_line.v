`include "cnr_defs.vh"

module cnr_timing_line #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = 5,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer WORD_BITS = 2
) (
    input wire clk,
    input wire rst_n,

    // preamble table writes
    input wire                  pre_wr_en,
    input wire [`CNR_CAR_W-1:0] pre_wr_carrier,
    input wire [           2:0] pre_wr_word,
    input wire [          31:0] pre_wr_data,

    // visit, stage 0
    input wire                       in_valid,
    input wire [          CAR_W-1:0] in_carrier,
    input wire [  `CNR_SAMPLE_W-1:0] in_i,
    input wire [  `CNR_SAMPLE_W-1:0] in_q,
    input wire [`CNR_FRAME_LO_W-1:0] in_frame_lo,

    // visit and preamble word index, stage 1
    input wire                 s1_valid,
    input wire [    CAR_W-1:0] s1_carrier,
    input wire                 s1_sample_valid,
    input wire [WORD_BITS-1:0] s1_word_index,

    // line write, stage 2
    input wire             wr_en,
    input wire [CAR_W-1:0] wr_carrier,

    // eight samples {q, i} oldest first and the frames of the newest four, stage 2
    output reg [8*2*`CNR_SAMPLE_W-1:0] out_samples,
    output reg [4*`CNR_FRAME_LO_W-1:0] out_frames,

    // preamble word, stage 3
    output reg [31:0] out_pre_word
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer LO_W = `CNR_FRAME_LO_W;
  localparam integer PRE_WORDS = MAX_PREAMBLE / 32;
  localparam integer WINDOW_W = 8 * 2 * SW;
  localparam integer FRAMES_W = 4 * LO_W;

  // line context fields
  localparam integer LINE_SAMPLES = 0;
  localparam integer LINE_FRAMES = LINE_SAMPLES + WINDOW_W;
  localparam integer LINE_W = LINE_FRAMES + FRAMES_W;

  wire [LINE_W-1:0] line_rd;
  reg  [LINE_W-1:0] line_wr;

  cnr_context_ram #(
      .WIDTH       (LINE_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W)
  ) u_line_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier),
      .rd_data   (line_rd),
      .wr_en     (wr_en),
      .wr_carrier(wr_carrier),
      .wr_data   (line_wr)
  );

  // stage 1: shift in the visit's sample
  reg  [      SW-1:0] s1_i_reg;
  reg  [      SW-1:0] s1_q_reg;
  reg  [    LO_W-1:0] s1_frame_lo_reg;
  wire [WINDOW_W-1:0] c1_samples;
  wire [FRAMES_W-1:0] c1_frames;

  assign c1_samples = line_rd[LINE_SAMPLES+:WINDOW_W];
  assign c1_frames  = line_rd[LINE_FRAMES+:FRAMES_W];

  always @(posedge clk) begin
    s1_i_reg <= in_i;
    s1_q_reg <= in_q;
    s1_frame_lo_reg <= in_frame_lo;
  end

  always @(posedge clk) begin
    if (s1_sample_valid) begin
      out_samples <= {s1_q_reg, s1_i_reg, c1_samples[WINDOW_W-1:2*SW]};
      out_frames  <= {s1_frame_lo_reg, c1_frames[FRAMES_W-1:LO_W]};
    end else begin
      out_samples <= c1_samples;
      out_frames  <= c1_frames;
    end
  end

  always @(*) begin
    line_wr = {LINE_W{1'b0}};
    line_wr[LINE_SAMPLES+:WINDOW_W] = out_samples;
    line_wr[LINE_FRAMES+:FRAMES_W] = out_frames;
  end

  // preamble table copy, one word of 32 symbols per carrier and word index
  wire pre_wr_ok;
  wire [31:0] pre_rd;

  assign pre_wr_ok = pre_wr_en && ({1'b0, pre_wr_word} < PRE_WORDS[3:0]) &&
      ({1'b0, pre_wr_carrier} < NUM_CARRIERS[`CNR_CAR_W:0]);

  cnr_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (NUM_CARRIERS << WORD_BITS),
      .ADDR_W(CAR_W + WORD_BITS)
  ) u_pre_table (
      .clk    (clk),
      .rd_en  (s1_valid),
      .rd_addr({s1_carrier, s1_word_index}),
      .rd_data(pre_rd),
      .wr_en  (pre_wr_ok),
      .wr_addr({pre_wr_carrier[CAR_W-1:0], pre_wr_word[WORD_BITS-1:0]}),
      .wr_data(pre_wr_data)
  );

  always @(posedge clk) begin
    out_pre_word <= pre_rd;
  end

endmodule
