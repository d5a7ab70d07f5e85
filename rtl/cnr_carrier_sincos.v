`include "cnr_defs.vh"

module cnr_carrier_sincos (
    input  wire                     clk,
    input  wire [             11:0] phase,
    output reg  [`CNR_SAMPLE_W-1:0] cos_out,
    output reg  [`CNR_SAMPLE_W-1:0] sin_out
);

  reg  [ 2:0] octant_reg;
  reg  [ 8:0] index_reg;
  reg  [ 2:0] octant_table_reg;
  reg  [31:0] sincos_word;
  reg  [31:0] sincos_reg;

  // the phase is rounded to the nearest table step, and odd octants read the table backwards from
  // its entry at pi/4, so that a phase of zero is applied exactly
  wire [10:0] rounded = phase[11:1] + {10'd0, phase[0]};

  always @(posedge clk) begin
    octant_reg <= rounded[10:8];
    index_reg  <= rounded[8] ? 9'd256 - {1'b0, rounded[7:0]} : {1'b0, rounded[7:0]};
  end

  always @(*) begin
    case (index_reg)
      `include "cnr_carrier_sincos_table.vh"
      default: sincos_word = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    octant_table_reg <= octant_reg;
    sincos_reg       <= sincos_word;
  end

  // swap and negate by octant
  wire signed [15:0] c = sincos_reg[31:16];
  wire signed [15:0] s = sincos_reg[15:0];

  always @(posedge clk) begin
    case (octant_table_reg)
      3'd0: begin
        cos_out <= c;
        sin_out <= s;
      end
      3'd1: begin
        cos_out <= s;
        sin_out <= c;
      end
      3'd2: begin
        cos_out <= -s;
        sin_out <= c;
      end
      3'd3: begin
        cos_out <= -c;
        sin_out <= s;
      end
      3'd4: begin
        cos_out <= -c;
        sin_out <= -s;
      end
      3'd5: begin
        cos_out <= -s;
        sin_out <= -c;
      end
      3'd6: begin
        cos_out <= s;
        sin_out <= -c;
      end
      default: begin
        cos_out <= c;
        sin_out <= -s;
      end
    endcase
  end

endmodule
