`include "cnr_defs.vh"

module cnr_eq_lms #(
    parameter integer FF_TAPS  = 8,
    parameter integer DFE_TAPS = 2,
    parameter integer TAP_W    = 24,
    parameter integer CENTRE   = 2
) (
    input wire clk,

    // registers
    input wire [15:0] cfg_train_thr,
    input wire [15:0] cfg_freeze_hi,
    input wire [15:0] cfg_freeze_lo,

    // stage 9: equalizer output
    input wire [              2:0] decision,
    input wire [`CNR_SAMPLE_W-1:0] z_i,
    input wire [`CNR_SAMPLE_W-1:0] z_q,

    // stage 10
    input wire [           `CNR_SAMPLE_W-1:0] rot_cos,
    input wire [           `CNR_SAMPLE_W-1:0] rot_sin,
    input wire [DFE_TAPS*2*`CNR_SAMPLE_W-1:0] past,

    // stage 12
    input wire [FF_TAPS*2*`CNR_SAMPLE_W-1:0] window,
    input wire                               fb_update,
    input wire                               power_update,
    input wire [           `CNR_SHIFT_W-1:0] fb_mu,
    input wire [                       15:0] power,
    input wire [       DFE_TAPS*2*TAP_W-1:0] fb_taps,

    // stage 13
    input wire                       ff_update,
    input wire                       power_check,
    input wire                       payload,
    input wire                       training,
    input wire [   `CNR_SHIFT_W-1:0] ff_mu,
    input wire [FF_TAPS*2*TAP_W-1:0] ff_taps,
    input wire                       frozen,
    input wire                       trained,

    // stage 13 results, written to the late context
    output reg  [ FF_TAPS*2*TAP_W-1:0] ff_taps_next,
    output wire [DFE_TAPS*2*TAP_W-1:0] fb_taps_next,
    output reg  [                15:0] power_next,
    output reg                         frozen_next,
    output reg                         trained_next,
    output wire [                 2:0] decision_next
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer CW = 2 * SW;
  localparam integer CTAP_W = 2 * TAP_W;
  localparam integer WIDE = 40;
  localparam integer POWER_W = 16;

  localparam signed [SW-1:0] UNIT = `CNR_UNIT;
  localparam signed [SW-1:0] DIAG = 16'sd2896;
  localparam signed [WIDE-1:0] HALF_Q12 = 40'sd2048;

  // saturation limits of a sample word, a tap and the error power
  localparam signed [WIDE-1:0] SAMPLE_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [WIDE-1:0] SAMPLE_MIN = -(1 <<< (SW - 1));
  localparam signed [WIDE-1:0] TAP_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam signed [WIDE-1:0] TAP_MIN = -(1 <<< (TAP_W - 1));
  localparam signed [WIDE-1:0] POWER_MAX = (1 <<< POWER_W) - 1;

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

  function [TAP_W-1:0] sat_tap;
    input signed [WIDE-1:0] value;
    begin
      if (value > TAP_MAX) begin
        sat_tap = TAP_MAX[TAP_W-1:0];
      end else if (value < TAP_MIN) begin
        sat_tap = TAP_MIN[TAP_W-1:0];
      end else begin
        sat_tap = value[TAP_W-1:0];
      end
    end
  endfunction

  // constellation point at position k pi/4, unit 4096
  function [CW-1:0] point;
    input [2:0] position;
    begin
      case (position)
        3'd0: point = {16'sd0, UNIT};
        3'd1: point = {DIAG, DIAG};
        3'd2: point = {UNIT, 16'sd0};
        3'd3: point = {DIAG, -DIAG};
        3'd4: point = {16'sd0, -UNIT};
        3'd5: point = {-DIAG, -DIAG};
        3'd6: point = {-UNIT, 16'sd0};
        default: point = {-DIAG, DIAG};
      endcase
    end
  endfunction

  integer j;
  integer k;

  // stage 9: error
  reg [CW-1:0] reference;
  reg [SW-1:0] err_re_reg;
  reg [SW-1:0] err_im_reg;
  reg [   2:0] decision_pipe[10:13];

  always @(*) begin
    reference = point(decision);
  end

  always @(posedge clk) begin
    err_re_reg <= sat_sample(
        $signed(
            {{(WIDE - SW) {reference[SW-1]}}, reference[SW-1:0]}
        ) - $signed(
            {{(WIDE - SW) {z_i[SW-1]}}, z_i})
    );
    err_im_reg <= sat_sample(
        $signed(
            {{(WIDE - SW) {reference[CW-1]}}, reference[CW-1:SW]}
        ) - $signed(
            {{(WIDE - SW) {z_q[SW-1]}}, z_q})
    );
    decision_pipe[10] <= decision;
    for (k = 11; k <= 13; k = k + 1) begin
      decision_pipe[k] <= decision_pipe[k-1];
    end
  end

  assign decision_next = decision_pipe[13];

  // stage 10: error products
  reg signed [WIDE-1:0] eb_rc_reg;
  reg signed [WIDE-1:0] eb_is_reg;
  reg signed [WIDE-1:0] eb_ic_reg;
  reg signed [WIDE-1:0] eb_rs_reg;
  reg signed [WIDE-1:0] err_rr_reg;
  reg signed [WIDE-1:0] err_ii_reg;
  reg signed [WIDE-1:0] gd_rr_reg  [0:DFE_TAPS-1];
  reg signed [WIDE-1:0] gd_ii_reg  [0:DFE_TAPS-1];
  reg signed [WIDE-1:0] gd_ir_reg  [0:DFE_TAPS-1];
  reg signed [WIDE-1:0] gd_ri_reg  [0:DFE_TAPS-1];

  always @(posedge clk) begin
    eb_rc_reg  <= $signed(err_re_reg) * $signed(rot_cos);
    eb_is_reg  <= $signed(err_im_reg) * $signed(rot_sin);
    eb_ic_reg  <= $signed(err_im_reg) * $signed(rot_cos);
    eb_rs_reg  <= $signed(err_re_reg) * $signed(rot_sin);
    err_rr_reg <= $signed(err_re_reg) * $signed(err_re_reg);
    err_ii_reg <= $signed(err_im_reg) * $signed(err_im_reg);
    for (k = 0; k < DFE_TAPS; k = k + 1) begin
      gd_rr_reg[k] <= $signed(err_re_reg) * $signed(past[k*CW+:SW]);
      gd_ii_reg[k] <= $signed(err_im_reg) * $signed(past[k*CW+SW+:SW]);
      gd_ir_reg[k] <= $signed(err_im_reg) * $signed(past[k*CW+:SW]);
      gd_ri_reg[k] <= $signed(err_re_reg) * $signed(past[k*CW+SW+:SW]);
    end
  end

  // stage 11: error rotated back
  reg        [  SW-1:0] eb_re_reg;
  reg        [  SW-1:0] eb_im_reg;
  reg        [    15:0] err_power_reg;
  reg signed [WIDE-1:0] fb_grad_re_reg[0:DFE_TAPS-1];
  reg signed [WIDE-1:0] fb_grad_im_reg[0:DFE_TAPS-1];
  reg signed [WIDE-1:0] err_sq;

  // error power in unit^2 * 2^14
  always @(*) begin
    err_sq = (err_rr_reg + err_ii_reg) >>> 10;
  end

  always @(posedge clk) begin
    eb_re_reg     <= sat_sample((eb_rc_reg - eb_is_reg + HALF_Q12) >>> 12);
    eb_im_reg     <= sat_sample((eb_ic_reg + eb_rs_reg + HALF_Q12) >>> 12);
    err_power_reg <= (err_sq > POWER_MAX) ? POWER_MAX[POWER_W-1:0] : err_sq[POWER_W-1:0];
    for (k = 0; k < DFE_TAPS; k = k + 1) begin
      fb_grad_re_reg[k] <= gd_rr_reg[k] + gd_ii_reg[k];
      fb_grad_im_reg[k] <= gd_ir_reg[k] - gd_ri_reg[k];
    end
  end

  // stage 12: tap gradients
  reg signed  [ WIDE-1:0] gf_rr_reg                          [   0:FF_TAPS-1];
  reg signed  [ WIDE-1:0] gf_ii_reg                          [   0:FF_TAPS-1];
  reg signed  [ WIDE-1:0] gf_ir_reg                          [   0:FF_TAPS-1];
  reg signed  [ WIDE-1:0] gf_ri_reg                          [   0:FF_TAPS-1];
  reg         [     15:0] power_reg;
  reg         [TAP_W-1:0] fb_tap_reg                         [0:2*DFE_TAPS-1];
  reg         [TAP_W-1:0] fb_tap_next                        [0:2*DFE_TAPS-1];
  reg signed  [     17:0] power_sum;
  reg         [      4:0] fb_shift;
  reg signed  [ WIDE-1:0] fb_value_re;
  reg signed  [ WIDE-1:0] fb_value_im;

  wire signed [     17:0] power_old = {2'b00, power};
  wire signed [     17:0] power_new = {2'b00, err_power_reg};

  // power += (sample - power) / 16
  always @(*) begin
    power_sum = power_old + ((power_new - power_old) >>> 4);
    fb_shift  = 5'd1 + {1'b0, fb_mu};
  end

  always @(posedge clk) begin
    for (k = 0; k < FF_TAPS; k = k + 1) begin
      gf_rr_reg[k] <= $signed(eb_re_reg) * $signed(window[k*CW+:SW]);
      gf_ii_reg[k] <= $signed(eb_im_reg) * $signed(window[k*CW+SW+:SW]);
      gf_ir_reg[k] <= $signed(eb_im_reg) * $signed(window[k*CW+:SW]);
      gf_ri_reg[k] <= $signed(eb_re_reg) * $signed(window[k*CW+SW+:SW]);
    end
    if (power_update) begin
      power_reg <= power_sum[POWER_W+1] ? {POWER_W{1'b0}} :
          (power_sum[POWER_W] ? {POWER_W{1'b1}} : power_sum[POWER_W-1:0]);
    end else begin
      power_reg <= power;
    end
  end

  always @(*) begin
    for (j = 0; j < 2 * DFE_TAPS; j = j + 1) begin
      fb_tap_next[j] = fb_taps[j*TAP_W+:TAP_W];
    end
    fb_value_re = {WIDE{1'b0}};
    fb_value_im = {WIDE{1'b0}};
    if (fb_update) begin
      for (j = 0; j < DFE_TAPS; j = j + 1) begin
        fb_value_re = $signed({{(WIDE - TAP_W) {fb_taps[j*CTAP_W+TAP_W-1]}},
                               fb_taps[j*CTAP_W+:TAP_W]}) - (fb_grad_re_reg[j] >>> fb_shift);
        fb_value_im = $signed({{(WIDE - TAP_W) {fb_taps[j*CTAP_W+CTAP_W-1]}},
                               fb_taps[j*CTAP_W+TAP_W+:TAP_W]}) - (fb_grad_im_reg[j] >>> fb_shift);
        fb_tap_next[2*j] = sat_tap(fb_value_re);
        fb_tap_next[2*j+1] = sat_tap(fb_value_im);
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 2 * DFE_TAPS; k = k + 1) begin
      fb_tap_reg[k] <= fb_tap_next[k];
    end
  end

  genvar g;
  generate
    for (g = 0; g < 2 * DFE_TAPS; g = g + 1) begin : g_fb_out
      assign fb_taps_next[g*TAP_W+:TAP_W] = fb_tap_reg[g];
    end
  endgenerate

  // stage 13: tap update, freeze
  reg        [     4:0] ff_shift;
  reg signed [WIDE-1:0] ff_value_re;
  reg signed [WIDE-1:0] ff_value_im;

  always @(*) begin
    ff_shift     = 5'd2 + {1'b0, ff_mu};
    ff_taps_next = ff_taps;
    ff_value_re  = {WIDE{1'b0}};
    ff_value_im  = {WIDE{1'b0}};
    frozen_next  = frozen;
    trained_next = trained;
    power_next   = power_reg;

    if (ff_update) begin
      for (j = 0; j < FF_TAPS; j = j + 1) begin
        ff_value_re = $signed({{(WIDE - TAP_W) {ff_taps[j*CTAP_W+TAP_W-1]}}, ff_taps[j*CTAP_W+:TAP_W
                               ]}) + (gf_rr_reg[j] >>> ff_shift) + (gf_ii_reg[j] >>> ff_shift);
        ff_value_im = $signed({{(WIDE - TAP_W) {ff_taps[j*CTAP_W+CTAP_W-1]}},
                               ff_taps[j*CTAP_W+TAP_W+:TAP_W]}) + (gf_ir_reg[j] >>> ff_shift) -
            (gf_ri_reg[j] >>> ff_shift);
        ff_taps_next[j*CTAP_W+:TAP_W] = sat_tap(ff_value_re);
        // the centre tap stays real so that the carrier loop alone holds the phase,
        // otherwise taps and loop drift against each other and bias the fine frequency
        if (j != CENTRE) begin
          ff_taps_next[j*CTAP_W+TAP_W+:TAP_W] = sat_tap(ff_value_im);
        end
      end
    end

    if (power_check && payload) begin
      frozen_next = frozen ? (power_reg >= cfg_freeze_lo) : (power_reg > cfg_freeze_hi);
    end
    if (power_check && training && !payload && power_reg < cfg_train_thr) begin
      trained_next = 1'b1;
    end
  end

endmodule
