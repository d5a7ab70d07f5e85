`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_shifter_sva #(
    parameter integer LANE_W = `CNR_LDPC_APP_W,
    parameter integer LANES  = `CNR_LDPC_LANES
) (
    input wire                         clk,
    input wire [     LANES*LANE_W-1:0] in_data,
    input wire [`CNR_LDPC_SHIFT_W-1:0] shift,
    input wire [                  1:0] lift,
    input wire [     LANES*LANE_W-1:0] out_data
);

  // the rotation of the input two cycles before: lane i of a group takes lane i + s, less Z past the end
  function automatic logic [LANES*LANE_W-1:0] rotated(input logic [LANES*LANE_W-1:0] data,
                                                      input logic [`CNR_LDPC_SHIFT_W-1:0] amount,
                                                      input logic [1:0] size);
    int lift_size;
    int base;
    int offset;
    lift_size = (size == `CNR_LDPC_LIFT_24) ? 24 : (size == `CNR_LDPC_LIFT_48) ? 48 : 96;
    for (int lane = 0; lane < LANES; lane++) begin
      base   = lane - lane % lift_size;
      offset = lane - base + int'(amount);
      if (offset >= lift_size) offset -= lift_size;
      rotated[lane*LANE_W+:LANE_W] = data[(base+offset)*LANE_W+:LANE_W];
    end
  endfunction

  int steps = 0;

  always_ff @(posedge clk) begin
    if (steps < 2) steps <= steps + 1;
  end

  // shifts at or past Z name no rotation, and the pipeline only takes them in cycles whose data is unused
  wire valid_shift = (lift == `CNR_LDPC_LIFT_24) ? (shift < 7'd24) :
      (lift == `CNR_LDPC_LIFT_48) ? (shift < 7'd48) : (lift == `CNR_LDPC_LIFT_96) && (shift < 7'd96);

  a_rotation :
  assert property (@(posedge clk) steps == 2 && $past(
      valid_shift, 2
  ) |-> out_data == rotated(
      $past(in_data, 2), $past(shift, 2), $past(lift, 2)
  ))
  else $error("shifter output differs from the rotation by %0d", $past(shift, 2));

endmodule

bind cnr_ldpc_engine_shifter cnr_ldpc_engine_shifter_sva #(
    .LANE_W(LANE_W),
    .LANES (LANES)
) u_shifter_sva (
    .clk     (clk),
    .in_data (in_data),
    .shift   (shift),
    .lift    (lift),
    .out_data(out_data)
);
