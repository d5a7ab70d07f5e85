`include "cnr_defs.vh"

module cnr_carrier_detect #(
    parameter integer FREQ_W   = 24,
    parameter integer LOCK_N_W = 9,
    parameter integer AMB_W    = 24,
    parameter integer PIL_W    = 18,
    parameter integer ERR_W    = 17,
    parameter integer LOOP_W   = 168
) (
    input wire clk,

    // stage 9: equalized symbol and loop context
    input wire [`CNR_SAMPLE_W-1:0] z_i,
    input wire [`CNR_SAMPLE_W-1:0] z_q,
    input wire [              2:0] decision,
    input wire                     known,
    input wire [       LOOP_W-1:0] loop_rd,

    // stage 10
    output reg [LOOP_W-1:0] loop_state,
    output reg [ PIL_W-1:0] block_re,
    output reg [ PIL_W-1:0] block_im,
    output reg [ AMB_W-1:0] amb_re,
    output reg [ AMB_W-1:0] amb_im,

    // stage 11
    output reg signed [ERR_W-1:0] err,
    output wire       [      2:0] block_position,
    output wire       [      2:0] amb_position
);

  `include "cnr_carrier_ctx.vh"

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer WIDE = 40;

  // cos(pi/4) * 4096
  localparam signed [15:0] DIAG = 16'sd2896;

  generate
    if (LOOP_W != M_W) begin : g_bad_width
      cnr_elab_error_carrier_detect_width u_error ();
    end
  endgenerate

  // saturation limits of the detector error
  localparam signed [WIDE-1:0] ERR_MAX = (1 <<< (ERR_W - 1)) - 1;
  localparam signed [WIDE-1:0] ERR_MIN = -(1 <<< (ERR_W - 1));

  function [ERR_W-1:0] sat_error;
    input signed [WIDE-1:0] value;
    begin
      if (value > ERR_MAX) begin
        sat_error = ERR_MAX[ERR_W-1:0];
      end else if (value < ERR_MIN) begin
        sat_error = ERR_MIN[ERR_W-1:0];
      end else begin
        sat_error = value[ERR_W-1:0];
      end
    end
  endfunction

  // stage 9: detector inputs
  wire signed [     SW:0] zi = {z_q[SW-1], z_q};
  wire signed [     SW:0] zr = {z_i[SW-1], z_i};
  wire        [      2:0] block_count = loop_rd[M_NPIL+:3];

  reg signed  [ERR_W-1:0] axis_err_reg;
  reg signed  [ERR_W-1:0] diag_err_reg;
  reg                     diagonal_reg;
  reg signed  [PIL_W-1:0] block_re_sum;
  reg signed  [PIL_W-1:0] block_im_sum;
  reg signed  [AMB_W-1:0] amb_re_sum;
  reg signed  [AMB_W-1:0] amb_im_sum;

  // axis references give the error without a multiply
  always @(*) begin
    block_re_sum = {PIL_W{1'b0}};
    block_im_sum = {PIL_W{1'b0}};
    if (block_count != 3'd0) begin
      block_re_sum = loop_rd[M_BR+:PIL_W];
      block_im_sum = loop_rd[M_BI+:PIL_W];
    end
    if (known) begin
      block_re_sum = block_re_sum - {{(PIL_W - SW) {z_i[SW-1]}}, z_i};
      block_im_sum = block_im_sum - {{(PIL_W - SW) {z_q[SW-1]}}, z_q};
    end else begin
      block_re_sum = block_re_sum + {{(PIL_W - SW) {z_i[SW-1]}}, z_i};
      block_im_sum = block_im_sum + {{(PIL_W - SW) {z_q[SW-1]}}, z_q};
    end
    amb_re_sum = loop_rd[M_AR+:AMB_W];
    amb_im_sum = loop_rd[M_AI+:AMB_W];
    if (known) begin
      amb_re_sum = amb_re_sum - {{(AMB_W - SW) {z_i[SW-1]}}, z_i};
      amb_im_sum = amb_im_sum - {{(AMB_W - SW) {z_q[SW-1]}}, z_q};
    end else begin
      amb_re_sum = amb_re_sum + {{(AMB_W - SW) {z_i[SW-1]}}, z_i};
      amb_im_sum = amb_im_sum + {{(AMB_W - SW) {z_q[SW-1]}}, z_q};
    end
  end

  always @(posedge clk) begin
    case (decision)
      3'd0: axis_err_reg <= zi;
      3'd2: axis_err_reg <= -zr;
      3'd4: axis_err_reg <= -zi;
      default: axis_err_reg <= zr;
    endcase
    case (decision)
      3'd1: diag_err_reg <= zi - zr;
      3'd3: diag_err_reg <= -zi - zr;
      3'd5: diag_err_reg <= zr - zi;
      default: diag_err_reg <= zi + zr;
    endcase
    diagonal_reg <= decision[0];
    block_re     <= block_re_sum;
    block_im     <= block_im_sum;
    amb_re       <= amb_re_sum;
    amb_im       <= amb_im_sum;
    loop_state   <= loop_rd;
  end

  // stage 10: phase error, sectors
  reg signed [WIDE-1:0] diag_prod;
  reg        [     1:0] sector_mode;
  // the seed takes 1/8-cycle sectors whatever the modulation, the ambiguity check the modulation's own
  // multiples of 2 pi / M, since a smaller residual is pulled in by the payload's decisions
  reg        [     1:0] amb_mode;
  // at the seed the sum holds one symbol, so its sector is taken from the low bits, because the top bits
  // keep too few of them to place a symbol near a sector edge
  wire       [  SW-1:0] amb_sector_re = loop_state[M_SEEDED] ? amb_re[AMB_W-1-:SW] : amb_re[SW:1];
  wire       [  SW-1:0] amb_sector_im = loop_state[M_SEEDED] ? amb_im[AMB_W-1-:SW] : amb_im[SW:1];

  always @(*) begin
    diag_prod = ($signed(diag_err_reg) * DIAG + 40'sd2048) >>> 12;
    case (loop_state[M_MOD+:`CNR_MOD_W])
      `CNR_MOD_BPSK: sector_mode = 2'd0;
      `CNR_MOD_QPSK: sector_mode = 2'd3;
      default:       sector_mode = 2'd2;
    endcase
    amb_mode = loop_state[M_SEEDED] ? sector_mode : 2'd2;
  end

  always @(posedge clk) begin
    err <= diagonal_reg ? sat_error(diag_prod) : axis_err_reg;
  end

  cnr_eq_slicer #(
      .WIDTH(SW)
  ) u_block_sector (
      .clk     (clk),
      .mode    (sector_mode),
      .in_i    (block_re[PIL_W-1-:SW]),
      .in_q    (block_im[PIL_W-1-:SW]),
      .position(block_position)
  );

  cnr_eq_slicer #(
      .WIDTH(SW)
  ) u_amb_sector (
      .clk     (clk),
      .mode    (amb_mode),
      .in_i    (amb_sector_re),
      .in_q    (amb_sector_im),
      .position(amb_position)
  );

endmodule
