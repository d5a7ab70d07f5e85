module cnr_acq_sum #(
    parameter integer COUNT  = 16,
    parameter integer IN_W   = 17,
    parameter integer OUT_W  = 22,
    parameter integer SIGNED = 0,
    parameter integer LEVELS = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  wire                  clk,
    input  wire [COUNT*IN_W-1:0] in_data,
    output wire [     OUT_W-1:0] out_data
);

  localparam integer LEAVES = 1 << LEVELS;
  localparam integer LOW_W = (OUT_W + 1) / 2;
  localparam integer HIGH_W = OUT_W - LOW_W;

  // heap order, node n adds nodes 2n and 2n+1, leaves from LEAVES up
  wire [2*LEAVES*OUT_W-1:OUT_W] node;
  reg  [  LEAVES*OUT_W-1:OUT_W] node_reg;

  genvar n;
  generate
    for (n = 0; n < LEAVES; n = n + 1) begin : g_leaf
      if (n < COUNT) begin : g_used
        if (SIGNED != 0) begin : g_signed
          assign node[(LEAVES+n)*OUT_W+:OUT_W] = {
            {(OUT_W - IN_W) {in_data[n*IN_W+IN_W-1]}}, in_data[n*IN_W+:IN_W]
          };
        end else begin : g_unsigned
          assign node[(LEAVES+n)*OUT_W+:OUT_W] = {{(OUT_W - IN_W) {1'b0}}, in_data[n*IN_W+:IN_W]};
        end
      end else begin : g_pad
        assign node[(LEAVES+n)*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      end
    end

    // each add is split in halves with the upper half formed for both carries, because the whole block's
    // synthesis built full-width node adds as ripple chains that missed the clock
    for (n = 1; n < LEAVES; n = n + 1) begin : g_node
      wire [OUT_W-1:0] left = node[2*n*OUT_W+:OUT_W];
      wire [OUT_W-1:0] right = node[(2*n+1)*OUT_W+:OUT_W];
      wire [LOW_W:0] low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
      wire [HIGH_W-1:0] high = left[OUT_W-1:LOW_W] + right[OUT_W-1:LOW_W];
      wire [HIGH_W-1:0] high_carry = left[OUT_W-1:LOW_W] + right[OUT_W-1:LOW_W] + 1'b1;

      assign node[n*OUT_W+:OUT_W] = node_reg[n*OUT_W+:OUT_W];

      always @(posedge clk) begin
        node_reg[n*OUT_W+:OUT_W] <= {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
      end
    end
  endgenerate

  assign out_data = node[OUT_W+:OUT_W];

endmodule
