`include "cnr_defs.vh"

module cnr_timing_lock #(
    parameter integer CB_W = 21,
    parameter integer EB_W = 26
) (
    input wire clk,

    // block sums after this visit's symbol, its energy terms, stage 9
    input wire signed [           CB_W-1:0] in_cb_i,
    input wire signed [           CB_W-1:0] in_cb_q,
    input wire signed [2*`CNR_SAMPLE_W-1:0] in_sq_i,
    input wire signed [2*`CNR_SAMPLE_W-1:0] in_sq_q,
    input wire        [           EB_W-1:0] in_eb,
    input wire                              in_pre_sym,
    input wire                              in_block_end,
    input wire        [               15:0] in_thr,

    // sums to keep and the block decision, stage 13
    output reg signed [CB_W-1:0] out_cb_i,
    output reg signed [CB_W-1:0] out_cb_q,
    output reg        [EB_W-1:0] out_eb,
    output reg                   out_pass
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer EB_HIGH_W = EB_W - SW - 4;
  localparam integer THR_HIGH_W = EB_HIGH_W + 16;
  localparam integer THR_W = EB_W + 4;

  reg signed [CB_W-1:0] s1_cb_i_reg;
  reg signed [CB_W-1:0] s1_cb_q_reg;
  reg [EB_W-1:0] s1_eb_reg;
  reg [3:1] block_end_pipe;
  reg signed [2*SW-1:0] s2_cc_i_reg;
  reg signed [2*SW-1:0] s2_cc_q_reg;
  // the threshold product drops its low byte, the energy sum its bits below 2^-14 of the unit
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*SW-1:0] s2_thr_low_reg;
  wire [2*SW:0] energy_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [THR_HIGH_W-1:0] s2_thr_high_reg;
  reg [2*SW:0] s3_corr_reg;
  reg [THR_W-1:0] s3_thr_reg;
  reg signed [CB_W-1:0] cb_pipe[2:3][0:1];
  reg [EB_W-1:0] eb_pipe[2:3];
  wire signed [SW-1:0] cbs_i;
  wire signed [SW-1:0] cbs_q;
  wire [SW-1:0] ebs_low;
  wire [EB_HIGH_W-1:0] ebs_high;

  assign energy_sum = in_sq_i[2*SW-1:0] + in_sq_q[2*SW-1:0];
  assign cbs_i = s1_cb_i_reg[CB_W-1:5];
  assign cbs_q = s1_cb_q_reg[CB_W-1:5];
  assign ebs_low = s1_eb_reg[SW+3:4];
  assign ebs_high = s1_eb_reg[EB_W-1:SW+4];

  // |sum a y|^2 >= thr * 16 * sum |y|^2 over the full range of both sums
  always @(posedge clk) begin
    s1_cb_i_reg <= in_cb_i;
    s1_cb_q_reg <= in_cb_q;
    s1_eb_reg <= in_pre_sym ? in_eb + {{(EB_W - 2 * SW + 9) {1'b0}}, energy_sum[2*SW:10]} : in_eb;
    block_end_pipe <= {block_end_pipe[2:1], in_block_end};

    s2_cc_i_reg <= cbs_i * cbs_i;
    s2_cc_q_reg <= cbs_q * cbs_q;
    // the energy word is wider than a multiplier input, so its product is split at bit 16
    s2_thr_low_reg <= in_thr * ebs_low;
    s2_thr_high_reg <= in_thr * ebs_high;

    s3_corr_reg <= s2_cc_i_reg[2*SW-1:0] + s2_cc_q_reg[2*SW-1:0];
    s3_thr_reg <= {s2_thr_high_reg, 8'd0} + {{(THR_W - 2 * SW + 8) {1'b0}}, s2_thr_low_reg[2*SW-1:8]};

    out_pass <= block_end_pipe[3] && (s3_corr_reg >= {{(2 * SW - THR_W + 1) {1'b0}}, s3_thr_reg});

    cb_pipe[2][0] <= s1_cb_i_reg;
    cb_pipe[2][1] <= s1_cb_q_reg;
    eb_pipe[2] <= s1_eb_reg;
    cb_pipe[3][0] <= cb_pipe[2][0];
    cb_pipe[3][1] <= cb_pipe[2][1];
    eb_pipe[3] <= eb_pipe[2];
    out_cb_i <= cb_pipe[3][0];
    out_cb_q <= cb_pipe[3][1];
    out_eb <= eb_pipe[3];
  end

endmodule
