`include "cnr_defs.vh"

module M84_probe #(
    parameter integer WIDTH = 2 * (`CNR_SAMPLE_W + 4) + 3 + `CNR_SEG_W
) (
    input wire clk,
    input wire rst_n,

    input wire [`CNR_PHASE_W-1:0] cfg_capture_limit,
    input wire                    valid,
    input wire [             1:0] ctx,
    input wire                    preamble,
    input wire                    known,
    input wire                    launch,
    input wire [`CNR_SAMPLE_W-1:0] x_i,
    input wire [`CNR_SAMPLE_W-1:0] x_q,
    input wire [`CNR_PHASE_W-1:0] coarse,
    input wire                    locked,
    input wire [             8:0] lock_n,

    output wire [`CNR_PHASE_W-1:0] fine,
    output wire                    freq_pass,
    output wire                    lock_pass,

    // segment context as the unit sees it
    output wire                record2,
    output wire [    WIDTH-1:0] segment_rd,
    output wire                segment_wr_en,
    output wire [4*WIDTH-1:0] segment_held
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

  assign record2 = u_fine.valid_pipe[2];
  assign segment_rd = u_fine.segment_rd;
  assign segment_wr_en = u_fine.segment_wr_en_reg;

  // word a read of each carrier returns, zero until written
  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_held
      assign segment_held[c*WIDTH+:WIDTH] = u_fine.u_segment_ctx.written_reg[c] ?
          u_fine.u_segment_ctx.u_ram.g_model.mem[c] : {WIDTH{1'b0}};
    end
  endgenerate

endmodule
