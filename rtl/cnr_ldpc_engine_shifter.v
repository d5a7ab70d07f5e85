`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_shifter #(
    parameter integer LANE_W = `CNR_LDPC_APP_W,
    parameter integer LANES  = `CNR_LDPC_LANES
) (
    input  wire                        clk,
    input  wire [LANES*LANE_W-1:0]     in_data,
    input  wire [`CNR_LDPC_SHIFT_W-1:0] shift,
    input  wire [                 1:0] lift,
    output reg  [LANES*LANE_W-1:0]     out_data
);

  // The rotation by s is done as rotations by the powers of two set in s, all modulo Z. Rotations modulo Z
  // compose by adding their amounts, so every Z can use the same binary stages. Bits 0 to 3 are taken in the
  // first stage and bits 4 to 6 in the second.
  localparam integer FIRST_BITS = 4;

  function integer source_lane;
    input integer lane;
    input integer amount;
    input integer lift_size;
    integer base;
    begin
      base = (lane / lift_size) * lift_size;
      source_lane = base + ((lane - base + amount) % lift_size);
    end
  endfunction

  reg  [LANES*LANE_W-1:0] first_reg;
  reg  [             2:0] high_reg;
  reg  [             1:0] lift_reg;
  wire [LANES*LANE_W-1:0] first_step   [0:FIRST_BITS];
  wire [LANES*LANE_W-1:0] second_step  [FIRST_BITS:`CNR_LDPC_SHIFT_W];

  assign first_step[0] = in_data;
  assign second_step[FIRST_BITS] = first_reg;

  genvar bit_index;
  genvar lane;
  generate
    for (bit_index = 0; bit_index < `CNR_LDPC_SHIFT_W; bit_index = bit_index + 1) begin : g_bit
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer FROM_24 = source_lane(lane, 1 << bit_index, 24);
        localparam integer FROM_48 = source_lane(lane, 1 << bit_index, 48);
        localparam integer FROM_96 = source_lane(lane, 1 << bit_index, 96);

        if (bit_index < FIRST_BITS) begin : g_first
          reg [LANE_W-1:0] moved;

          always @(*) begin
            case (lift)
              `CNR_LDPC_LIFT_24: moved = first_step[bit_index][FROM_24*LANE_W+:LANE_W];
              `CNR_LDPC_LIFT_48: moved = first_step[bit_index][FROM_48*LANE_W+:LANE_W];
              default: moved = first_step[bit_index][FROM_96*LANE_W+:LANE_W];
            endcase
          end

          assign first_step[bit_index+1][lane*LANE_W+:LANE_W] =
              shift[bit_index] ? moved : first_step[bit_index][lane*LANE_W+:LANE_W];
        end else begin : g_second
          reg [LANE_W-1:0] moved;

          always @(*) begin
            case (lift_reg)
              `CNR_LDPC_LIFT_24: moved = second_step[bit_index][FROM_24*LANE_W+:LANE_W];
              `CNR_LDPC_LIFT_48: moved = second_step[bit_index][FROM_48*LANE_W+:LANE_W];
              default: moved = second_step[bit_index][FROM_96*LANE_W+:LANE_W];
            endcase
          end

          assign second_step[bit_index+1][lane*LANE_W+:LANE_W] =
              high_reg[bit_index-FIRST_BITS] ? moved : second_step[bit_index][lane*LANE_W+:LANE_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_reg <= first_step[FIRST_BITS];
    high_reg  <= shift[`CNR_LDPC_SHIFT_W-1:FIRST_BITS];
    lift_reg  <= lift;
    out_data  <= second_step[`CNR_LDPC_SHIFT_W];
  end

endmodule
