module cnr_acq_delay #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg [WIDTH*DEPTH-1:0] stage_reg;

  always @(posedge clk) begin : p_shift
    integer d;
    stage_reg[0+:WIDTH] <= in_data;
    for (d = 1; d < DEPTH; d = d + 1) begin
      stage_reg[d*WIDTH+:WIDTH] <= stage_reg[(d-1)*WIDTH+:WIDTH];
    end
  end

  assign out_data = stage_reg[(DEPTH-1)*WIDTH+:WIDTH];

endmodule
