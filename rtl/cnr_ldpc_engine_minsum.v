`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_minsum #(
    parameter integer QUEUE_W = 6,
    parameter integer LAYER_SLOT_W = 2,
    parameter integer MAG_W = `CNR_LDPC_APP_W - 1,
    parameter integer RESULT_W = 2 * MAG_W + `CNR_LDPC_COL_W + 1,
    parameter integer ENTRY_W = `CNR_LDPC_APP_W + 1,
    parameter integer QUEUE_DATA_W = `CNR_LDPC_LANES * ENTRY_W + `CNR_LDPC_COL_W + `CNR_LDPC_SHIFT_W
) (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire [1:0] lift,

    // reads from the issue stage
    input wire                            rd_valid,
    input wire                            rd_bypass,
    input wire [     `CNR_LDPC_COL_W-1:0] rd_column,
    input wire [   `CNR_LDPC_SHIFT_W-1:0] rd_shift,
    input wire [`CNR_LDPC_EDGE_IDX_W-1:0] rd_edge,
    input wire [     `CNR_LDPC_COL_W-1:0] rd_position,
    input wire                            rd_layer_last,
    input wire                            rd_iter_last,
    input wire                            rd_first_iter,
    input wire [    `CNR_LDPC_ITER_W-1:0] rd_iter,
    input wire [             QUEUE_W-1:0] rd_slot,

    // column store read data and the write of the same cycle
    input wire [`CNR_LDPC_LANES*`CNR_LDPC_APP_W-1:0] app_data,
    input wire [                               3:0] wr_quarter,
    input wire [`CNR_LDPC_LANES*`CNR_LDPC_APP_W-1:0] wr_data,

    // old check messages
    output wire                                      msg_rd_en,
    output wire [          `CNR_LDPC_EDGE_IDX_W-1:0] msg_rd_addr,
    input  wire [`CNR_LDPC_LANES*`CNR_LDPC_MSG_W-1:0] msg_rd_data,

    // layer queue of Q words
    output wire                    queue_wr_en,
    output wire [     QUEUE_W-1:0] queue_wr_addr,
    output wire [QUEUE_DATA_W-1:0] queue_wr_data,

    // layer results, ready when the layer's last edge is in the minimum stage
    output wire                                  layer_ready,
    output wire [                   QUEUE_W-1:0] layer_slot,
    output wire [      `CNR_LDPC_EDGE_IDX_W-1:0] layer_edge,
    output wire [           `CNR_LDPC_COL_W-1:0] layer_position,
    output wire                                  layer_iter_last,
    output wire [          `CNR_LDPC_ITER_W-1:0] layer_iter,
    output wire [              LAYER_SLOT_W-1:0] result_slot,
    output wire [`CNR_LDPC_LANES*RESULT_W-1:0] result_data,
    output reg                                   parity_valid,
    output reg  [              LAYER_SLOT_W-1:0] parity_slot,
    output reg  [                           3:0] parity_fail
);

  localparam integer LANES = `CNR_LDPC_LANES;
  localparam integer APP_W = `CNR_LDPC_APP_W;
  localparam integer MSG_W = `CNR_LDPC_MSG_W;
  localparam integer QUARTER = LANES / 4;
  localparam integer CTRL_W = 1 + `CNR_LDPC_COL_W + `CNR_LDPC_SHIFT_W + `CNR_LDPC_EDGE_IDX_W +
      `CNR_LDPC_COL_W + 3 + `CNR_LDPC_ITER_W + QUEUE_W;
  localparam integer STAGES = 5;
  localparam [APP_W-1:0] APP_MAX = (1 << (APP_W - 1)) - 1;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};

  // control of an edge in the pipeline
  localparam integer C_SLOT = 0;
  localparam integer C_ITER = C_SLOT + QUEUE_W;
  localparam integer C_FIRST_ITER = C_ITER + `CNR_LDPC_ITER_W;
  localparam integer C_ITER_LAST = C_FIRST_ITER + 1;
  localparam integer C_LAYER_LAST = C_ITER_LAST + 1;
  localparam integer C_POSITION = C_LAYER_LAST + 1;
  localparam integer C_EDGE = C_POSITION + `CNR_LDPC_COL_W;
  localparam integer C_SHIFT = C_EDGE + `CNR_LDPC_EDGE_IDX_W;
  localparam integer C_COLUMN = C_SHIFT + `CNR_LDPC_SHIFT_W;
  localparam integer C_VALID = C_COLUMN + `CNR_LDPC_COL_W;

  reg  [            CTRL_W-1:0] ctrl_reg          [1:STAGES];
  reg                           bypass_reg;
  reg  [                   3:0] bypass_quarter_reg;
  reg  [       LANES*APP_W-1:0] bypass_data_reg;
  reg  [       LANES*APP_W-1:0] read_reg;
  wire [       LANES*APP_W-1:0] shifted;
  wire [                   1:0] lift_shift;
  integer                       stage;
  integer                       lane;

  // pipeline control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (stage = 1; stage <= STAGES; stage = stage + 1) begin
        ctrl_reg[stage][C_VALID] <= 1'b0;
      end
    end else begin
      ctrl_reg[1][C_VALID] <= rd_valid;
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        ctrl_reg[stage][C_VALID] <= ctrl_reg[stage-1][C_VALID];
      end
    end
  end

  always @(posedge clk) begin
    ctrl_reg[1][C_VALID-1:0] <= {
      rd_column,
      rd_shift,
      rd_edge,
      rd_position,
      rd_layer_last,
      rd_iter_last,
      rd_first_iter,
      rd_iter,
      rd_slot
    };
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      ctrl_reg[stage][C_VALID-1:0] <= ctrl_reg[stage-1][C_VALID-1:0];
    end
  end

  // read data with the bypass of a write made in the read cycle
  always @(posedge clk) begin
    bypass_reg         <= rd_bypass;
    bypass_quarter_reg <= wr_quarter;
    bypass_data_reg    <= wr_data;
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (bypass_reg && bypass_quarter_reg[lane/QUARTER]) begin
        read_reg[lane*APP_W+:APP_W] <= bypass_data_reg[lane*APP_W+:APP_W];
      end else begin
        read_reg[lane*APP_W+:APP_W] <= app_data[lane*APP_W+:APP_W];
      end
    end
  end

  // rotation into check order
  assign lift_shift = lift;

  cnr_ldpc_engine_shifter #(
      .LANE_W(APP_W),
      .LANES (LANES)
  ) u_shifter (
      .clk     (clk),
      .in_data (read_reg),
      .shift   (ctrl_reg[2][C_SHIFT+:`CNR_LDPC_SHIFT_W]),
      .lift    (lift_shift),
      .out_data(shifted)
  );

  // old messages, read to meet the rotated word
  assign msg_rd_en   = ctrl_reg[3][C_VALID];
  assign msg_rd_addr = ctrl_reg[3][C_EDGE+:`CNR_LDPC_EDGE_IDX_W];

  // Q = sat(A - R)
  reg [LANES*APP_W-1:0] q_reg;
  reg [      LANES-1:0] decision_reg;

  always @(posedge clk) begin : q_stage
    reg signed [APP_W:0] difference;
    reg signed [APP_W-1:0] app;
    reg signed [MSG_W-1:0] message;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      app = shifted[lane*APP_W+:APP_W];
      message = ctrl_reg[4][C_FIRST_ITER] ? {MSG_W{1'b0}} : msg_rd_data[lane*MSG_W+:MSG_W];
      difference = {app[APP_W-1], app} - {{(APP_W + 1 - MSG_W) {message[MSG_W-1]}}, message};
      if (difference > $signed({1'b0, APP_MAX})) begin
        q_reg[lane*APP_W+:APP_W] <= APP_MAX;
      end else if (difference < -$signed({1'b0, APP_MAX})) begin
        q_reg[lane*APP_W+:APP_W] <= -APP_MAX;
      end else begin
        q_reg[lane*APP_W+:APP_W] <= difference[APP_W-1:0];
      end
      decision_reg[lane] <= app[APP_W-1];
    end
  end

  // the layer's Q words wait in the queue for the update
  assign queue_wr_en = ctrl_reg[5][C_VALID];
  assign queue_wr_addr = ctrl_reg[5][C_SLOT+:QUEUE_W];

  genvar entry_lane;
  generate
    for (entry_lane = 0; entry_lane < LANES; entry_lane = entry_lane + 1) begin : g_entry
      assign queue_wr_data[entry_lane*ENTRY_W+:ENTRY_W] = {
        decision_reg[entry_lane], q_reg[entry_lane*APP_W+:APP_W]
      };
    end
  endgenerate
  assign queue_wr_data[QUEUE_DATA_W-1:LANES*ENTRY_W] = {
    ctrl_reg[5][C_COLUMN+:`CNR_LDPC_COL_W], ctrl_reg[5][C_SHIFT+:`CNR_LDPC_SHIFT_W]
  };

  // two smallest magnitudes, index of the smallest, sign product and parity per lane
  reg  [     LANES*MAG_W-1:0] min1_reg;
  reg  [     LANES*MAG_W-1:0] min2_reg;
  reg  [LANES*`CNR_LDPC_COL_W-1:0] index_reg;
  reg  [           LANES-1:0] sign_reg;
  reg  [           LANES-1:0] parity_reg;
  reg  [     LANES*MAG_W-1:0] min1_next;
  reg  [     LANES*MAG_W-1:0] min2_next;
  reg  [LANES*`CNR_LDPC_COL_W-1:0] index_next;
  reg  [           LANES-1:0] sign_next;
  reg  [           LANES-1:0] parity_next;
  wire                        edge_valid = ctrl_reg[5][C_VALID];
  wire                        edge_first = (ctrl_reg[5][C_POSITION+:`CNR_LDPC_COL_W] == {`CNR_LDPC_COL_W{1'b0}});
  wire [ `CNR_LDPC_COL_W-1:0] position = ctrl_reg[5][C_POSITION+:`CNR_LDPC_COL_W];

  always @(*) begin : min_track
    reg [APP_W-1:0] q;
    reg [MAG_W-1:0] magnitude;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      q = q_reg[lane*APP_W+:APP_W];
      magnitude = q[APP_W-1] ? -q[MAG_W-1:0] : q[MAG_W-1:0];
      if (edge_first) begin
        min1_next[lane*MAG_W+:MAG_W] = magnitude;
        min2_next[lane*MAG_W+:MAG_W] = MAG_MAX;
        index_next[lane*`CNR_LDPC_COL_W+:`CNR_LDPC_COL_W] = position;
        sign_next[lane] = q[APP_W-1];
        parity_next[lane] = decision_reg[lane];
      end else begin
        if (magnitude < min1_reg[lane*MAG_W+:MAG_W]) begin
          min1_next[lane*MAG_W+:MAG_W] = magnitude;
          min2_next[lane*MAG_W+:MAG_W] = min1_reg[lane*MAG_W+:MAG_W];
          index_next[lane*`CNR_LDPC_COL_W+:`CNR_LDPC_COL_W] = position;
        end else begin
          min1_next[lane*MAG_W+:MAG_W] = min1_reg[lane*MAG_W+:MAG_W];
          min2_next[lane*MAG_W+:MAG_W] = (magnitude < min2_reg[lane*MAG_W+:MAG_W]) ?
              magnitude : min2_reg[lane*MAG_W+:MAG_W];
          index_next[lane*`CNR_LDPC_COL_W+:`CNR_LDPC_COL_W] =
              index_reg[lane*`CNR_LDPC_COL_W+:`CNR_LDPC_COL_W];
        end
        sign_next[lane] = sign_reg[lane] ^ q[APP_W-1];
        parity_next[lane] = parity_reg[lane] ^ decision_reg[lane];
      end
    end
  end

  always @(posedge clk) begin
    if (edge_valid) begin
      min1_reg   <= min1_next;
      min2_reg   <= min2_next;
      index_reg  <= index_next;
      sign_reg   <= sign_next;
      parity_reg <= parity_next;
    end
  end

  // result of a layer, written into its slot as the last edge passes
  reg [LAYER_SLOT_W-1:0] result_slot_reg;
  wire                   layer_end = edge_valid && ctrl_reg[5][C_LAYER_LAST];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      result_slot_reg <= {LAYER_SLOT_W{1'b0}};
    end else if (layer_end) begin
      result_slot_reg <= result_slot_reg + 1'b1;
    end
  end

  genvar result_lane;
  generate
    for (result_lane = 0; result_lane < LANES; result_lane = result_lane + 1) begin : g_result
      assign result_data[result_lane*RESULT_W+:RESULT_W] = {
        sign_next[result_lane],
        index_next[result_lane*`CNR_LDPC_COL_W+:`CNR_LDPC_COL_W],
        min2_next[result_lane*MAG_W+:MAG_W],
        min1_next[result_lane*MAG_W+:MAG_W]
      };
    end
  endgenerate

  assign layer_ready = layer_end;
  assign layer_slot = ctrl_reg[5][C_SLOT+:QUEUE_W];
  assign layer_edge = ctrl_reg[5][C_EDGE+:`CNR_LDPC_EDGE_IDX_W];
  assign layer_position = position;
  assign layer_iter_last = ctrl_reg[5][C_ITER_LAST];
  assign layer_iter = ctrl_reg[5][C_ITER+:`CNR_LDPC_ITER_W];
  assign result_slot = result_slot_reg;

  // parity over the lanes of every codeword, in two stages
  reg                    check_valid_reg;
  reg [LAYER_SLOT_W-1:0] check_slot_reg;
  reg [       LANES-1:0] check_reg;
  reg                    quarter_valid_reg;
  reg [LAYER_SLOT_W-1:0] quarter_slot_reg;
  reg [             3:0] quarter_reg;
  integer                quarter;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      check_valid_reg   <= 1'b0;
      quarter_valid_reg <= 1'b0;
      parity_valid      <= 1'b0;
    end else begin
      check_valid_reg   <= layer_end;
      quarter_valid_reg <= check_valid_reg;
      parity_valid      <= quarter_valid_reg;
    end
  end

  always @(posedge clk) begin
    check_reg        <= parity_next;
    check_slot_reg   <= result_slot_reg;
    quarter_slot_reg <= check_slot_reg;
    parity_slot      <= quarter_slot_reg;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      quarter_reg[quarter] <= |check_reg[quarter*QUARTER+:QUARTER];
    end
    case (lift)
      `CNR_LDPC_LIFT_24: parity_fail <= quarter_reg;
      `CNR_LDPC_LIFT_48: parity_fail <= {2'b00, quarter_reg[3] | quarter_reg[2], quarter_reg[1] | quarter_reg[0]};
      default: parity_fail <= {3'b000, |quarter_reg};
    endcase
  end

endmodule
