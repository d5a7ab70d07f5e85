`include "cnr_defs.vh"

module cnr_acq_freq #(
    parameter integer NUM_SEG = 16,
    parameter integer C_W = 13,
    parameter integer LEVELS = $clog2(NUM_SEG),
    parameter integer ITERATIONS = 14
) (
    input wire clk,

    input wire [2*C_W*NUM_SEG-1:0] in_corr,
    input wire [   `CNR_SEG_W-1:0] in_segments,

    output reg [`CNR_PHASE_W-1:0] out_freq
);

  localparam integer TERMS = NUM_SEG - 1;
  localparam integer PROD_W = 2 * C_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer D_W = TERM_W + LEVELS;
  localparam integer GUARD = 2;
  localparam integer X_W = D_W + GUARD + 2;
  localparam integer Z_W = `CNR_PHASE_W;

  // atan(2^-i) in 2^-16 turns
  function [Z_W-1:0] arctan;
    input integer step;
    begin
      case (step)
        0: arctan = 16'd8192;
        1: arctan = 16'd4836;
        2: arctan = 16'd2555;
        3: arctan = 16'd1297;
        4: arctan = 16'd651;
        5: arctan = 16'd326;
        6: arctan = 16'd163;
        7: arctan = 16'd81;
        8: arctan = 16'd41;
        9: arctan = 16'd20;
        10: arctan = 16'd10;
        11: arctan = 16'd5;
        12: arctan = 16'd3;
        13: arctan = 16'd1;
        default: arctan = 16'd0;
      endcase
    end
  endfunction

  reg         [    4*PROD_W*TERMS-1:0] product_reg;
  reg         [             TERMS-1:0] term_mask_reg;
  reg         [      TERM_W*TERMS-1:0] term_re_reg;
  reg         [      TERM_W*TERMS-1:0] term_im_reg;
  wire        [               D_W-1:0] sum_re;
  wire        [               D_W-1:0] sum_im;
  wire signed [               X_W-1:0] start_x;
  wire signed [               X_W-1:0] start_y;
  reg         [X_W*(ITERATIONS-1)-1:0] x_reg;
  reg         [    X_W*ITERATIONS-1:0] y_reg;
  reg         [Z_W*(ITERATIONS+1)-1:0] z_reg;
  wire        [               Z_W-1:0] angle;
  wire        [                 Z_W:0] angle_rounded;

  // rotation over one segment, C_{k+1} conj(C_k)
  genvar k;
  generate
    for (k = 0; k < TERMS; k = k + 1) begin : g_term
      localparam [`CNR_SEG_W-1:0] NEXT_INDEX = k + 1;
      wire signed [C_W-1:0] next_re = in_corr[(2*k+2)*C_W+:C_W];
      wire signed [C_W-1:0] next_im = in_corr[(2*k+3)*C_W+:C_W];
      wire signed [C_W-1:0] this_re = in_corr[(2*k)*C_W+:C_W];
      wire signed [C_W-1:0] this_im = in_corr[(2*k+1)*C_W+:C_W];
      wire signed [PROD_W-1:0] re_re = next_re * this_re;
      wire signed [PROD_W-1:0] im_im = next_im * this_im;
      wire signed [PROD_W-1:0] im_re = next_im * this_re;
      wire signed [PROD_W-1:0] re_im = next_re * this_im;
      wire signed [PROD_W-1:0] product_re_re = product_reg[(4*k)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] product_im_im = product_reg[(4*k+1)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] product_im_re = product_reg[(4*k+2)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] product_re_im = product_reg[(4*k+3)*PROD_W+:PROD_W];

      always @(posedge clk) begin
        product_reg[(4*k)*PROD_W+:PROD_W] <= re_re;
        product_reg[(4*k+1)*PROD_W+:PROD_W] <= im_im;
        product_reg[(4*k+2)*PROD_W+:PROD_W] <= im_re;
        product_reg[(4*k+3)*PROD_W+:PROD_W] <= re_im;
        term_mask_reg[k] <= NEXT_INDEX < in_segments;
      end

      always @(posedge clk) begin
        if (term_mask_reg[k]) begin
          term_re_reg[k*TERM_W+:TERM_W] <= {product_re_re[PROD_W-1], product_re_re} + {product_im_im[PROD_W-1], product_im_im};
          term_im_reg[k*TERM_W+:TERM_W] <= {product_im_re[PROD_W-1], product_im_re} - {product_re_im[PROD_W-1], product_re_im};
        end else begin
          term_re_reg[k*TERM_W+:TERM_W] <= {TERM_W{1'b0}};
          term_im_reg[k*TERM_W+:TERM_W] <= {TERM_W{1'b0}};
        end
      end
    end
  endgenerate

  cnr_acq_sum #(
      .COUNT (TERMS),
      .IN_W  (TERM_W),
      .OUT_W (D_W),
      .SIGNED(1),
      .LEVELS(LEVELS)
  ) u_sum_re (
      .clk     (clk),
      .in_data (term_re_reg),
      .out_data(sum_re)
  );

  cnr_acq_sum #(
      .COUNT (TERMS),
      .IN_W  (TERM_W),
      .OUT_W (D_W),
      .SIGNED(1),
      .LEVELS(LEVELS)
  ) u_sum_im (
      .clk     (clk),
      .in_data (term_im_reg),
      .out_data(sum_im)
  );

  // vectoring CORDIC, first a quarter turn into the right half plane
  assign start_x = {{(X_W - D_W - GUARD) {sum_re[D_W-1]}}, sum_re, {GUARD{1'b0}}};
  assign start_y = {{(X_W - D_W - GUARD) {sum_im[D_W-1]}}, sum_im, {GUARD{1'b0}}};

  always @(posedge clk) begin
    if (!start_x[X_W-1]) begin
      x_reg[0+:X_W] <= start_x;
      y_reg[0+:X_W] <= start_y;
      z_reg[0+:Z_W] <= {Z_W{1'b0}};
    end else if (!start_y[X_W-1]) begin
      x_reg[0+:X_W] <= start_y;
      y_reg[0+:X_W] <= -start_x;
      z_reg[0+:Z_W] <= 16'h4000;
    end else begin
      x_reg[0+:X_W] <= -start_y;
      y_reg[0+:X_W] <= start_x;
      z_reg[0+:Z_W] <= 16'hC000;
    end
  end

  genvar i;
  generate
    for (i = 0; i < ITERATIONS; i = i + 1) begin : g_iteration
      wire signed [X_W-1:0] y = y_reg[i*X_W+:X_W];

      always @(posedge clk) begin
        if (!y[X_W-1]) begin
          z_reg[(i+1)*Z_W+:Z_W] <= z_reg[i*Z_W+:Z_W] + arctan(i);
        end else begin
          z_reg[(i+1)*Z_W+:Z_W] <= z_reg[i*Z_W+:Z_W] - arctan(i);
        end
      end

      if (i < ITERATIONS - 1) begin : g_rotate
        wire signed [X_W-1:0] x = x_reg[i*X_W+:X_W];
        wire signed [X_W-1:0] x_shift = x >>> i;

        always @(posedge clk) begin
          y_reg[(i+1)*X_W+:X_W] <= y[X_W-1] ? y + x_shift : y - x_shift;
        end

        // the last iteration reads only the sign of y, so x stops one step earlier
        if (i < ITERATIONS - 2) begin : g_magnitude
          wire signed [X_W-1:0] y_shift = y >>> i;

          always @(posedge clk) begin
            x_reg[(i+1)*X_W+:X_W] <= y[X_W-1] ? x - y_shift : x + y_shift;
          end
        end
      end
    end
  endgenerate

  // the angle spans 16 samples, so cycles per sample is the angle over 16
  assign angle = z_reg[ITERATIONS*Z_W+:Z_W];
  assign angle_rounded = {angle[Z_W-1], angle} + {{(Z_W - 3) {1'b0}}, 4'd8};

  always @(posedge clk) begin
    out_freq <= {{3{angle_rounded[Z_W]}}, angle_rounded[Z_W:4]};
  end

endmodule
