module cnr_carrier_cordic #(
    parameter integer IN_W    = 20,
    parameter integer WIDTH   = 21,
    parameter integer ANGLE_W = 18,
    parameter integer STEPS   = 12
) (
    input wire clk,

    // vector
    input wire [IN_W-1:0] in_re,
    input wire [IN_W-1:0] in_im,

    // its angle in cycles * 2^ANGLE_W, STEPS + 1 cycles later
    output wire [ANGLE_W-1:0] angle
);

  localparam integer TABLE_ANGLE_W = 18;
  localparam integer TABLE_STEPS = 12;
  localparam [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};

  generate
    if (ANGLE_W != TABLE_ANGLE_W || STEPS > TABLE_STEPS || STEPS < 3 || WIDTH <= IN_W) begin : g_bad_size
      cnr_elab_error_carrier_cordic_size u_error ();
    end
  endgenerate

  function [ANGLE_W-1:0] atan_step;
    input integer step;
    begin
      case (step)
        `include "cnr_carrier_atan_table.vh"
        default: atan_step = {ANGLE_W{1'b0}};
      endcase
    end
  endfunction

  integer                   k;

  // the last iteration needs only the sign of y, and the one before it no new x
  reg signed  [  WIDTH-1:0] x_pipe                                              [0:STEPS-2];
  reg signed  [  WIDTH-1:0] y_pipe                                              [0:STEPS-1];
  reg         [ANGLE_W-1:0] z_pipe                                              [  0:STEPS];

  wire signed [  WIDTH-1:0] re_wide = {{(WIDTH - IN_W) {in_re[IN_W-1]}}, in_re};
  wire signed [  WIDTH-1:0] im_wide = {{(WIDTH - IN_W) {in_im[IN_W-1]}}, in_im};

  // a half turn first puts the vector in the right half-plane, where the iterations converge
  always @(posedge clk) begin
    if (in_re[IN_W-1]) begin
      x_pipe[0] <= -re_wide;
      y_pipe[0] <= -im_wide;
      z_pipe[0] <= HALF_TURN;
    end else begin
      x_pipe[0] <= re_wide;
      y_pipe[0] <= im_wide;
      z_pipe[0] <= {ANGLE_W{1'b0}};
    end
  end

  // one iteration per stage, turning towards the real axis
  always @(posedge clk) begin
    for (k = 0; k < STEPS - 2; k = k + 1) begin
      x_pipe[k+1] <= y_pipe[k][WIDTH-1] ? x_pipe[k] - (y_pipe[k] >>> k) : x_pipe[k] + (y_pipe[k] >>> k);
    end
    for (k = 0; k < STEPS - 1; k = k + 1) begin
      y_pipe[k+1] <= y_pipe[k][WIDTH-1] ? y_pipe[k] + (x_pipe[k] >>> k) : y_pipe[k] - (x_pipe[k] >>> k);
    end
    for (k = 0; k < STEPS; k = k + 1) begin
      z_pipe[k+1] <= y_pipe[k][WIDTH-1] ? z_pipe[k] - atan_step(k) : z_pipe[k] + atan_step(k);
    end
  end

  assign angle = z_pipe[STEPS];

endmodule
