module cnr_sincos (
    input wire clk,

    input wire [11:0] phase,

    output reg [14:0] cos_mag,
    output reg        cos_neg,
    output reg [14:0] sin_mag,
    output reg        sin_neg
);

  `include "cnr_sincos_table.vh"

  wire [ 1:0] quadrant;
  wire [ 9:0] index;
  wire [14:0] rising;
  wire [14:0] falling;

  // rising is sin and falling is cos of the angle within the quadrant
  assign quadrant = phase[11:10];
  assign index = phase[9:0];
  assign rising = cnr_sine_quarter(index);
  assign falling = cnr_cosine_quarter(index);

  always @(posedge clk) begin
    sin_mag <= quadrant[0] ? falling : rising;
    cos_mag <= quadrant[0] ? rising : falling;
    sin_neg <= quadrant[1];
    cos_neg <= quadrant[1] ^ quadrant[0];
  end

endmodule
