`include "cnr_defs.vh"

module M101_probe #(
    parameter integer SEGMENT_W = 2 * (`CNR_SAMPLE_W + 4) + 3 + `CNR_SEG_W,
    parameter integer CLASS_W   = 2 * (`CNR_SAMPLE_W - 6) + 8 + 2 * (`CNR_SAMPLE_W - 4) + 7,
    parameter integer TERMS_W   = 8 * `CNR_SAMPLE_W
) (
    input wire clk,
    input wire rst_n,

    input wire [ `CNR_PHASE_W-1:0] cfg_capture_limit,
    input wire                     valid,
    input wire [              1:0] ctx,
    input wire                     preamble,
    input wire                     known,
    input wire                     launch,
    input wire [`CNR_SAMPLE_W-1:0] x_i,
    input wire [`CNR_SAMPLE_W-1:0] x_q,
    input wire [ `CNR_PHASE_W-1:0] coarse,
    input wire                     locked,
    input wire [              8:0] lock_n,

    output wire [`CNR_PHASE_W-1:0] fine,
    output wire                    freq_pass,
    output wire                    lock_pass,

    // record heads and labels on their way to the class write
    output wire [6:2] records,
    output wire [7:0] contexts,
    output wire [5:3] preambles,
    output wire [5:3] launches,

    // class terms as they are formed at stages 3 to 5, zero-extended, and whether they are all zero
    output wire [TERMS_W-1:0] terms3,
    output wire [TERMS_W-1:0] terms4,
    output wire [TERMS_W-1:0] terms5,
    output wire [        5:3] blank,

    // segment context, which feeds the class terms
    output wire [  SEGMENT_W-1:0] segment_rd,
    output wire [4*SEGMENT_W-1:0] segment_held,

    // class context as the unit sees it
    output wire [  CLASS_W-1:0] class_rd,
    output wire                 class_wr_en,
    output wire [          1:0] class_wr_ctx,
    output wire                 class_clear,
    output wire [  CLASS_W-1:0] class_sums,
    output wire [4*CLASS_W-1:0] class_held
);

  localparam integer NUM_CARRIERS = 4;

  cnr_carrier_fine #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CTX_AW      (2),
      .LOCK_N_W    (9),
      .OUT_STAGE   (22)
  ) u_fine (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_capture_limit(cfg_capture_limit),
      .valid            (valid),
      .ctx              (ctx),
      .preamble         (preamble),
      .known            (known),
      .launch           (launch),
      .x_i              (x_i),
      .x_q              (x_q),
      .coarse           (coarse),
      .locked           (locked),
      .lock_n           (lock_n),
      .fine             (fine),
      .freq_pass        (freq_pass),
      .lock_pass        (lock_pass)
  );

  genvar k;
  generate
    for (k = 2; k <= 6; k = k + 1) begin : g_record
      assign records[k] = u_fine.valid_pipe[k];
    end
    for (k = 2; k <= 5; k = k + 1) begin : g_context
      assign contexts[2*(k-2)+:2] = u_fine.ctx_pipe[k];
    end
    for (k = 3; k <= 5; k = k + 1) begin : g_label
      assign preambles[k] = u_fine.preamble_pipe[k];
      assign launches[k]  = u_fine.launch_pipe[k];
    end
  endgenerate

  assign terms3 = {
    u_fine.close_pipe[3],
    u_fine.sum_re_reg,
    u_fine.sum_im_reg,
    u_fine.centre_re_reg,
    u_fine.centre_im_reg
  };
  assign terms4 = {
    u_fine.close_pipe[4],
    u_fine.centre_re_square_reg,
    u_fine.centre_im_square_reg,
    u_fine.peak_re_square_reg,
    u_fine.peak_im_square_reg
  };
  assign terms5 = {u_fine.energy_term_reg, u_fine.coherent_term_reg};
  assign blank[3] = !u_fine.close_pipe[3] && u_fine.centre_re_reg == 0 && u_fine.centre_im_reg == 0;
  assign blank[4] = !u_fine.close_pipe[4] && u_fine.centre_re_square_reg == 0 &&
      u_fine.centre_im_square_reg == 0;
  assign blank[5] = u_fine.energy_term_reg == 0 && u_fine.coherent_term_reg == 0;

  assign segment_rd = u_fine.segment_rd;
  assign class_rd = u_fine.class_rd;
  assign class_wr_en = u_fine.class_wr_en_reg;
  assign class_wr_ctx = u_fine.class_wr_ctx_reg;
  assign class_clear = u_fine.class_clear_reg;
  assign class_sums = {u_fine.coherent_reg, u_fine.energy_reg};

  // word a read of each carrier returns, zero until written
  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_held
      assign segment_held[c*SEGMENT_W+:SEGMENT_W] = u_fine.u_segment_ctx.written_reg[c] ?
          u_fine.u_segment_ctx.u_ram.g_model.mem[c] : {SEGMENT_W{1'b0}};
      assign class_held[c*CLASS_W+:CLASS_W] = u_fine.u_class_ctx.written_reg[c] ?
          u_fine.u_class_ctx.u_ram.g_model.mem[c] : {CLASS_W{1'b0}};
    end
  endgenerate

endmodule
