`include "cnr_ldpc_defs.vh"

module ldpc_shifter_formal (
    input wire                                       clk,
    input wire [`CNR_LDPC_LANES*`CNR_LDPC_APP_W-1:0] in_data,
    input wire [              `CNR_LDPC_SHIFT_W-1:0] shift,
    input wire [                                1:0] lift
);

  localparam integer LANE_W = `CNR_LDPC_APP_W;
  localparam integer LANES = `CNR_LDPC_LANES;
  localparam integer LATENCY = 2;

  wire [LANES*LANE_W-1:0] out_data;

  cnr_ldpc_engine_shifter #(
      .LANE_W(LANE_W),
      .LANES (LANES)
  ) u_shifter (
      .clk     (clk),
      .in_data (in_data),
      .shift   (shift),
      .lift    (lift),
      .out_data(out_data)
  );

  // inputs as they entered the shifter two cycles ago
  reg [LANES*LANE_W-1:0] data_first;
  reg [LANES*LANE_W-1:0] data_second;
  reg [`CNR_LDPC_SHIFT_W-1:0] shift_first;
  reg [`CNR_LDPC_SHIFT_W-1:0] shift_second;
  reg [1:0] lift_first;
  reg [1:0] lift_second;
  reg [1:0] steps = 2'd0;

  always @(posedge clk) begin
    data_first   <= in_data;
    data_second  <= data_first;
    shift_first  <= shift;
    shift_second <= shift_first;
    lift_first   <= lift;
    lift_second  <= lift_first;
    if (steps != LATENCY[1:0]) begin
      steps <= steps + 2'd1;
    end
  end

  // reference rotation within every group of Z lanes: lane i of a group takes lane i + s, less Z past the end
  reg [LANES*LANE_W-1:0] expected;
  reg [7:0] lift_size;
  reg [7:0] base;
  reg [7:0] source;
  integer lane;
  integer candidate;

  always @(*) begin
    lift_size = (lift_second == `CNR_LDPC_LIFT_24) ? 8'd24 : (lift_second == `CNR_LDPC_LIFT_48) ? 8'd48 : 8'd96;
    expected = {LANES * LANE_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      case (lift_second)
        `CNR_LDPC_LIFT_24: base = lane - lane % 24;
        `CNR_LDPC_LIFT_48: base = lane - lane % 48;
        default: base = 8'd0;
      endcase
      source = lane[7:0] - base + {1'b0, shift_second};
      if (source >= lift_size) begin
        source = source - lift_size;
      end
      source = source + base;
      for (candidate = 0; candidate < LANES; candidate = candidate + 1) begin
        if (source == candidate[7:0]) begin
          expected[lane*LANE_W+:LANE_W] = data_second[candidate*LANE_W+:LANE_W];
        end
      end
    end
  end

  // every lifting size and every shift below it
  always @(*) begin
    assume (lift != 2'd3);
    assume ({1'b0, shift} < ((lift == `CNR_LDPC_LIFT_24) ? 8'd24 : (lift == `CNR_LDPC_LIFT_48) ? 8'd48 : 8'd96));
  end

  always @(posedge clk) begin
    if (steps == LATENCY[1:0]) begin
      a_rotation : assert (out_data == expected);
    end
  end

  // every lifting size reaches the largest shift
  always @(posedge clk) begin
    if (steps == LATENCY[1:0]) begin
      c_last_24 : cover (lift_second == `CNR_LDPC_LIFT_24 && shift_second == 7'd23);
      c_last_48 : cover (lift_second == `CNR_LDPC_LIFT_48 && shift_second == 7'd47);
      c_last_96 : cover (lift_second == `CNR_LDPC_LIFT_96 && shift_second == 7'd95);
    end
  end

endmodule
