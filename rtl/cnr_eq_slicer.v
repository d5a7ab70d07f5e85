`include "cnr_defs.vh"

module cnr_eq_slicer #(
    parameter integer WIDTH = 16
) (
    input  wire             clk,
    input  wire [      1:0] mode,
    input  wire [WIDTH-1:0] in_i,
    input  wire [WIDTH-1:0] in_q,
    output reg  [      2:0] position
);

  // mode 0 BPSK, 1 QPSK on the diagonals, 2 8PSK, 3 four sectors on the axes
  localparam [1:0] MODE_BPSK = 2'd0;
  localparam [1:0] MODE_QPSK = 2'd1;
  localparam [1:0] MODE_8PSK = 2'd2;
  localparam [1:0] MODE_AXES = 2'd3;

  // cos(pi/8) and sin(pi/8) at 4096
  localparam signed [15:0] COS_PI8 = 16'sd3784;
  localparam signed [15:0] SIN_PI8 = 16'sd1567;
  localparam integer PROD_W = WIDTH + 16;

  wire signed [ WIDTH-1:0] re = in_i;
  wire signed [ WIDTH-1:0] im = in_q;
  wire signed [   WIDTH:0] diff = {re[WIDTH-1], re} - {im[WIDTH-1], im};
  wire signed [   WIDTH:0] sum = {re[WIDTH-1], re} + {im[WIDTH-1], im};

  reg         [       1:0] mode_reg;
  reg                      re_neg_reg;
  reg                      im_neg_reg;
  reg                      diff_neg_reg;
  reg                      sum_neg_reg;
  reg signed  [PROD_W-1:0] im_cos_reg;
  reg signed  [PROD_W-1:0] re_sin_reg;
  reg signed  [PROD_W-1:0] im_sin_reg;
  reg signed  [PROD_W-1:0] re_cos_reg;
  reg         [       3:0] side;

  // boundary products and axis sums
  always @(posedge clk) begin
    mode_reg     <= mode;
    re_neg_reg   <= re[WIDTH-1];
    im_neg_reg   <= im[WIDTH-1];
    diff_neg_reg <= diff[WIDTH];
    sum_neg_reg  <= sum[WIDTH];
    im_cos_reg   <= im * COS_PI8;
    re_sin_reg   <= re * SIN_PI8;
    im_sin_reg   <= im * SIN_PI8;
    re_cos_reg   <= re * COS_PI8;
  end

  // side of the boundary lines at pi/8, 3pi/8, 5pi/8 and 7pi/8
  always @(*) begin
    side[0] = (im_cos_reg - re_sin_reg) >= 0;
    side[1] = (im_sin_reg - re_cos_reg) >= 0;
    side[2] = (-im_sin_reg - re_cos_reg) >= 0;
    side[3] = (-im_cos_reg - re_sin_reg) >= 0;
  end

  always @(*) begin
    case (mode_reg)
      MODE_BPSK: position = re_neg_reg ? 3'd4 : 3'd0;
      MODE_QPSK: begin
        case ({
          re_neg_reg, im_neg_reg
        })
          2'b00:   position = 3'd1;
          2'b10:   position = 3'd3;
          2'b11:   position = 3'd5;
          default: position = 3'd7;
        endcase
      end
      MODE_8PSK: begin
        case (side)
          4'b0000: position = 3'd0;
          4'b0001: position = 3'd1;
          4'b0011: position = 3'd2;
          4'b0111: position = 3'd3;
          4'b1111: position = 3'd4;
          4'b1110: position = 3'd5;
          4'b1100: position = 3'd6;
          4'b1000: position = 3'd7;
          default: position = 3'd0;
        endcase
      end
      MODE_AXES: begin
        case ({
          diff_neg_reg, sum_neg_reg
        })
          2'b00:   position = 3'd0;
          2'b10:   position = 3'd2;
          2'b11:   position = 3'd4;
          default: position = 3'd6;
        endcase
      end
      default:   position = 3'd0;
    endcase
  end

endmodule
