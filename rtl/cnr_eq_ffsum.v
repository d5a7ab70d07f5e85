`include "cnr_defs.vh"

module cnr_eq_ffsum #(
    parameter integer FF_TAPS  = 8,
    parameter integer DFE_TAPS = 2,
    parameter integer TAP_W    = 24
) (
    input wire clk,

    // stage 2
    input wire [ FF_TAPS*2*`CNR_SAMPLE_W-1:0] window,
    input wire [         FF_TAPS*2*TAP_W-1:0] ff_taps,
    input wire [        DFE_TAPS*2*TAP_W-1:0] fb_taps,
    input wire [DFE_TAPS*2*`CNR_SAMPLE_W-1:0] past,

    // stage 5
    input wire [`CNR_SAMPLE_W-1:0] rot_cos,
    input wire [`CNR_SAMPLE_W-1:0] rot_sin,

    // stage 7
    input wire [1:0] slice_mode,

    // stage 8
    output reg  [`CNR_SAMPLE_W-1:0] z_re,
    output reg  [`CNR_SAMPLE_W-1:0] z_im,
    output wire [              2:0] position
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer CW = 2 * SW;
  localparam integer CTAP_W = 2 * TAP_W;
  localparam integer HALF = FF_TAPS / 2;
  localparam integer WIDE = 40;

  localparam signed [WIDE-1:0] HALF_Q14 = 40'sd8192;
  localparam signed [WIDE-1:0] HALF_Q12 = 40'sd2048;
  localparam signed [WIDE-1:0] UNIT_WIDE = `CNR_UNIT;

  // saturation limits of a sample word
  localparam signed [WIDE-1:0] SAMPLE_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [WIDE-1:0] SAMPLE_MIN = -(1 <<< (SW - 1));

  function [SW-1:0] sat_sample;
    input signed [WIDE-1:0] value;
    begin
      if (value > SAMPLE_MAX) begin
        sat_sample = SAMPLE_MAX[SW-1:0];
      end else if (value < SAMPLE_MIN) begin
        sat_sample = SAMPLE_MIN[SW-1:0];
      end else begin
        sat_sample = value[SW-1:0];
      end
    end
  endfunction

  integer j;
  integer k;

  // stage 2: products, taps taken at their upper 16 bits
  reg signed [WIDE-1:0] ff_rr_reg[0:FF_TAPS-1];
  reg signed [WIDE-1:0] ff_ii_reg[0:FF_TAPS-1];
  reg signed [WIDE-1:0] ff_ri_reg[0:FF_TAPS-1];
  reg signed [WIDE-1:0] ff_ir_reg[0:FF_TAPS-1];
  reg signed [WIDE-1:0] fb_rr_reg[0:DFE_TAPS-1];
  reg signed [WIDE-1:0] fb_ii_reg[0:DFE_TAPS-1];
  reg signed [WIDE-1:0] fb_ri_reg[0:DFE_TAPS-1];
  reg signed [WIDE-1:0] fb_ir_reg[0:DFE_TAPS-1];

  always @(posedge clk) begin
    for (k = 0; k < FF_TAPS; k = k + 1) begin
      ff_rr_reg[k] <= $signed(window[k*CW+:SW]) * $signed(ff_taps[k*CTAP_W+8+:SW]);
      ff_ii_reg[k] <= $signed(window[k*CW+SW+:SW]) * $signed(ff_taps[k*CTAP_W+TAP_W+8+:SW]);
      ff_ri_reg[k] <= $signed(window[k*CW+:SW]) * $signed(ff_taps[k*CTAP_W+TAP_W+8+:SW]);
      ff_ir_reg[k] <= $signed(window[k*CW+SW+:SW]) * $signed(ff_taps[k*CTAP_W+8+:SW]);
    end
    for (k = 0; k < DFE_TAPS; k = k + 1) begin
      fb_rr_reg[k] <= $signed(past[k*CW+:SW]) * $signed(fb_taps[k*CTAP_W+8+:SW]);
      fb_ii_reg[k] <= $signed(past[k*CW+SW+:SW]) * $signed(fb_taps[k*CTAP_W+TAP_W+8+:SW]);
      fb_ri_reg[k] <= $signed(past[k*CW+:SW]) * $signed(fb_taps[k*CTAP_W+TAP_W+8+:SW]);
      fb_ir_reg[k] <= $signed(past[k*CW+SW+:SW]) * $signed(fb_taps[k*CTAP_W+8+:SW]);
    end
  end

  // stage 3: partial sums
  reg signed [WIDE-1:0] head_re;
  reg signed [WIDE-1:0] head_im;
  reg signed [WIDE-1:0] tail_re;
  reg signed [WIDE-1:0] tail_im;
  reg signed [WIDE-1:0] fb_re;
  reg signed [WIDE-1:0] fb_im;
  reg signed [WIDE-1:0] head_re_reg;
  reg signed [WIDE-1:0] head_im_reg;
  reg signed [WIDE-1:0] tail_re_reg;
  reg signed [WIDE-1:0] tail_im_reg;
  reg signed [WIDE-1:0] fb_re_reg;
  reg signed [WIDE-1:0] fb_im_reg;

  always @(*) begin
    head_re = {WIDE{1'b0}};
    head_im = {WIDE{1'b0}};
    tail_re = {WIDE{1'b0}};
    tail_im = {WIDE{1'b0}};
    for (j = 0; j < FF_TAPS; j = j + 1) begin
      if (j < HALF) begin
        head_re = head_re + ff_rr_reg[j] - ff_ii_reg[j];
        head_im = head_im + ff_ri_reg[j] + ff_ir_reg[j];
      end else begin
        tail_re = tail_re + ff_rr_reg[j] - ff_ii_reg[j];
        tail_im = tail_im + ff_ri_reg[j] + ff_ir_reg[j];
      end
    end
    fb_re = {WIDE{1'b0}};
    fb_im = {WIDE{1'b0}};
    for (j = 0; j < DFE_TAPS; j = j + 1) begin
      fb_re = fb_re + fb_rr_reg[j] - fb_ii_reg[j];
      fb_im = fb_im + fb_ri_reg[j] + fb_ir_reg[j];
    end
  end

  always @(posedge clk) begin
    head_re_reg <= head_re;
    head_im_reg <= head_im;
    tail_re_reg <= tail_re;
    tail_im_reg <= tail_im;
    fb_re_reg   <= fb_re;
    fb_im_reg   <= fb_im;
  end

  // stage 4: feed-forward sum
  reg [SW-1:0] y_re_reg;
  reg [SW-1:0] y_im_reg;
  reg [SW-1:0] fb16_re_reg;
  reg [SW-1:0] fb16_im_reg;

  always @(posedge clk) begin
    y_re_reg    <= sat_sample((head_re_reg + tail_re_reg + HALF_Q14) >>> 14);
    y_im_reg    <= sat_sample((head_im_reg + tail_im_reg + HALF_Q14) >>> 14);
    fb16_re_reg <= sat_sample((fb_re_reg + HALF_Q14) >>> 14);
    fb16_im_reg <= sat_sample((fb_im_reg + HALF_Q14) >>> 14);
  end

  // stage 5: carrier rotation
  reg signed [WIDE-1:0] rot_rc_reg;
  reg signed [WIDE-1:0] rot_is_reg;
  reg signed [WIDE-1:0] rot_ic_reg;
  reg signed [WIDE-1:0] rot_rs_reg;
  reg signed [WIDE-1:0] fb_wide_re_reg;
  reg signed [WIDE-1:0] fb_wide_im_reg;

  always @(posedge clk) begin
    rot_rc_reg     <= $signed(y_re_reg) * $signed(rot_cos);
    rot_is_reg     <= $signed(y_im_reg) * $signed(rot_sin);
    rot_ic_reg     <= $signed(y_im_reg) * $signed(rot_cos);
    rot_rs_reg     <= $signed(y_re_reg) * $signed(rot_sin);
    fb_wide_re_reg <= $signed(fb16_re_reg) * UNIT_WIDE;
    fb_wide_im_reg <= $signed(fb16_im_reg) * UNIT_WIDE;
  end

  // stage 6: feedback subtraction
  reg [SW-1:0] z_re_reg;
  reg [SW-1:0] z_im_reg;

  always @(posedge clk) begin
    z_re_reg <= sat_sample((rot_rc_reg + rot_is_reg - fb_wide_re_reg + HALF_Q12) >>> 12);
    z_im_reg <= sat_sample((rot_ic_reg - rot_rs_reg - fb_wide_im_reg + HALF_Q12) >>> 12);
  end

  // stages 7 and 8: slicer
  cnr_eq_slicer #(
      .WIDTH(SW)
  ) u_slicer (
      .clk     (clk),
      .mode    (slice_mode),
      .in_i    (z_re_reg),
      .in_q    (z_im_reg),
      .position(position)
  );

  always @(posedge clk) begin
    z_re <= z_re_reg;
    z_im <= z_im_reg;
  end

endmodule
