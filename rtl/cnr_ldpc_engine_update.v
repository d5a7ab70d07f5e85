`include "cnr_ldpc_defs.vh"

module cnr_ldpc_engine_update #(
    parameter integer QUEUE_W = 6,
    parameter integer LAYER_DEPTH = 4,
    parameter integer LAYER_SLOT_W = 2,
    parameter integer MAG_W = `CNR_LDPC_APP_W - 1,
    parameter integer RESULT_W = 2 * MAG_W + `CNR_LDPC_COL_W + 1,
    parameter integer ENTRY_W = `CNR_LDPC_APP_W + 1,
    parameter integer QUEUE_DATA_W = `CNR_LDPC_LANES * ENTRY_W + `CNR_LDPC_COL_W + `CNR_LDPC_SHIFT_W
) (
    input wire clk,
    input wire rst_n,

    // run control
    input  wire                          start,
    input  wire [                   1:0] lift,
    input  wire [                   2:0] count,
    input  wire [  `CNR_LDPC_ITER_W-1:0] max_iter,
    output wire                          flush,
    output reg                           finish,
    output reg  [4*`CNR_LDPC_ITER_W-1:0] finish_iter,
    output reg  [                   3:0] finish_decoded,

    // layers from the minimum stage
    input wire                                  layer_ready,
    input wire [                   QUEUE_W-1:0] layer_slot,
    input wire [      `CNR_LDPC_EDGE_IDX_W-1:0] layer_edge,
    input wire [           `CNR_LDPC_COL_W-1:0] layer_position,
    input wire                                  layer_iter_last,
    input wire [          `CNR_LDPC_ITER_W-1:0] layer_iter,
    input wire [              LAYER_SLOT_W-1:0] result_slot,
    input wire [`CNR_LDPC_LANES*RESULT_W-1:0] result_data,
    input wire                                  parity_valid,
    input wire [              LAYER_SLOT_W-1:0] parity_slot,
    input wire [                           3:0] parity_fail,

    // layer queue of Q words
    output wire                    queue_rd_en,
    output wire [     QUEUE_W-1:0] queue_rd_addr,
    input  wire [QUEUE_DATA_W-1:0] queue_rd_data,
    output wire                    queue_pop,
    output wire                    layer_done,

    // new check messages
    output wire                                      msg_wr_en,
    output wire [          `CNR_LDPC_EDGE_IDX_W-1:0] msg_wr_addr,
    output wire [`CNR_LDPC_LANES*`CNR_LDPC_MSG_W-1:0] msg_wr_data,

    // column writes
    output wire                                       wr_valid,
    output wire [                                3:0] wr_quarter,
    output wire [                `CNR_LDPC_COL_W-1:0] wr_column,
    output wire [`CNR_LDPC_LANES*`CNR_LDPC_APP_W-1:0] wr_data
);

  localparam integer LANES = `CNR_LDPC_LANES;
  localparam integer APP_W = `CNR_LDPC_APP_W;
  localparam integer MSG_W = `CNR_LDPC_MSG_W;
  localparam integer ITER_W = `CNR_LDPC_ITER_W;
  localparam integer QUARTER = LANES / 4;
  localparam [APP_W-1:0] APP_MAX = (1 << (APP_W - 1)) - 1;
  localparam [MSG_W-1:0] MSG_MAX = (1 << (MSG_W - 1)) - 1;
  localparam integer DESC_W = QUEUE_W + `CNR_LDPC_EDGE_IDX_W + `CNR_LDPC_COL_W + 1 + ITER_W;

  // ready layers in order
  reg  [DESC_W-1:0] desc_mem      [0:LAYER_DEPTH-1];
  reg  [LAYER_SLOT_W-1:0] desc_wr_reg;
  reg  [LAYER_SLOT_W-1:0] desc_rd_reg;
  reg  [2:0] desc_count_reg;
  wire [DESC_W-1:0] desc_in = {layer_slot, layer_edge, layer_position, layer_iter_last, layer_iter};
  wire [DESC_W-1:0] desc_head;
  wire desc_valid;
  wire desc_take;
  wire desc_from_queue;

  // sequencer
  reg seq_active_reg;
  reg [QUEUE_W-1:0] seq_slot_reg;
  reg [`CNR_LDPC_EDGE_IDX_W-1:0] seq_edge_reg;
  reg [`CNR_LDPC_COL_W-1:0] seq_position_reg;
  reg [`CNR_LDPC_COL_W-1:0] seq_last_reg;
  reg seq_iter_last_reg;
  reg [ITER_W-1:0] seq_iter_reg;
  reg [LAYER_SLOT_W-1:0] seq_layer_reg;
  wire seq_issue;
  wire seq_end;

  // run state
  reg run_reg;
  reg [3:0] stopped_reg;
  reg [3:0] changed_acc_reg;
  reg [3:0] parity_acc_reg;
  reg [3:0] parity_mem [0:LAYER_DEPTH-1];
  reg finish_flush_reg;

  assign flush = finish_flush_reg;

  // results of the layers
  reg [LANES*RESULT_W-1:0] result_mem[0:LAYER_DEPTH-1];

  always @(posedge clk) begin
    if (layer_ready) begin
      result_mem[result_slot] <= result_data;
    end
    if (parity_valid) begin
      parity_mem[parity_slot] <= parity_fail;
    end
  end

  // a layer is taken as soon as its last edge passes the minimum stage
  assign desc_valid = (desc_count_reg != 3'd0) || layer_ready;
  assign desc_from_queue = (desc_count_reg != 3'd0);
  assign desc_head = desc_from_queue ? desc_mem[desc_rd_reg] : desc_in;
  assign desc_take = desc_valid && !seq_active_reg && run_reg && !finish_flush_reg;

  always @(posedge clk) begin
    if (layer_ready) begin
      desc_mem[desc_wr_reg] <= desc_in;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      desc_wr_reg    <= {LAYER_SLOT_W{1'b0}};
      desc_rd_reg    <= {LAYER_SLOT_W{1'b0}};
      desc_count_reg <= 3'd0;
    end else begin
      if (layer_ready) begin
        desc_wr_reg <= desc_wr_reg + 1'b1;
      end
      if (desc_take) begin
        desc_rd_reg <= desc_rd_reg + 1'b1;
      end
      desc_count_reg <= desc_count_reg + {2'd0, layer_ready} - {2'd0, desc_take};
    end
  end

  // The first edge of a layer goes out in the cycle the layer is taken, the others one a cycle after it.
  wire [`CNR_LDPC_COL_W-1:0] take_last = desc_head[ITER_W+1+:`CNR_LDPC_COL_W];
  wire [QUEUE_W-1:0] take_slot = desc_head[DESC_W-1-:QUEUE_W] -
      {{(QUEUE_W - `CNR_LDPC_COL_W) {1'b0}}, take_last};
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] take_edge = desc_head[ITER_W+1+`CNR_LDPC_COL_W+:`CNR_LDPC_EDGE_IDX_W] -
      {{(`CNR_LDPC_EDGE_IDX_W - `CNR_LDPC_COL_W) {1'b0}}, take_last};
  wire [QUEUE_W-1:0] issue_slot = desc_take ? take_slot : seq_slot_reg;
  wire [`CNR_LDPC_EDGE_IDX_W-1:0] issue_edge = desc_take ? take_edge : seq_edge_reg;
  wire [`CNR_LDPC_COL_W-1:0] issue_position = desc_take ? {`CNR_LDPC_COL_W{1'b0}} : seq_position_reg;
  wire issue_iter_last = desc_take ? desc_head[ITER_W] : seq_iter_last_reg;
  wire [ITER_W-1:0] issue_iter = desc_take ? desc_head[ITER_W-1:0] : seq_iter_reg;

  assign seq_issue = desc_take || seq_active_reg;
  assign seq_end = desc_take ? (take_last == {`CNR_LDPC_COL_W{1'b0}}) : (seq_active_reg && (seq_position_reg == seq_last_reg));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      seq_active_reg <= 1'b0;
      seq_layer_reg  <= {LAYER_SLOT_W{1'b0}};
    end else begin
      if (seq_issue) begin
        seq_active_reg <= !seq_end;
      end
      if (seq_end) begin
        seq_layer_reg <= seq_layer_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_issue) begin
      seq_slot_reg     <= issue_slot + 1'b1;
      seq_edge_reg     <= issue_edge + 1'b1;
      seq_position_reg <= issue_position + 1'b1;
    end
    if (desc_take) begin
      seq_last_reg      <= take_last;
      seq_iter_last_reg <= desc_head[ITER_W];
      seq_iter_reg      <= desc_head[ITER_W-1:0];
    end
  end

  assign queue_rd_en = seq_issue;
  assign queue_rd_addr = issue_slot;
  assign queue_pop = seq_issue;
  assign layer_done = seq_end;

  // stage 1: queue word and layer result arrive, new message
  reg w1_valid_reg;
  reg w1_layer_last_reg;
  reg w1_iter_last_reg;
  reg [ITER_W-1:0] w1_iter_reg;
  reg [`CNR_LDPC_COL_W-1:0] w1_position_reg;
  reg [`CNR_LDPC_EDGE_IDX_W-1:0] w1_edge_reg;
  reg [LAYER_SLOT_W-1:0] w1_layer_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w1_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= seq_issue;
    end
    w1_layer_last_reg <= seq_end;
    w1_iter_last_reg  <= issue_iter_last;
    w1_iter_reg       <= issue_iter;
    w1_position_reg   <= issue_position;
    w1_edge_reg       <= issue_edge;
    w1_layer_reg      <= seq_layer_reg;
  end

  wire [LANES*RESULT_W-1:0] result = result_mem[w1_layer_reg];
  wire [`CNR_LDPC_COL_W-1:0] w1_column = queue_rd_data[QUEUE_DATA_W-1-:`CNR_LDPC_COL_W];
  wire [`CNR_LDPC_SHIFT_W-1:0] w1_shift = queue_rd_data[LANES*ENTRY_W+:`CNR_LDPC_SHIFT_W];
  wire [`CNR_LDPC_SHIFT_W-1:0] lift_size = (lift == `CNR_LDPC_LIFT_24) ? 7'd24 : (lift == `CNR_LDPC_LIFT_48) ? 7'd48 : 7'd96;

  reg w2_valid_reg;
  reg w2_layer_last_reg;
  reg w2_iter_last_reg;
  reg [ITER_W-1:0] w2_iter_reg;
  reg [LAYER_SLOT_W-1:0] w2_layer_reg;
  reg [`CNR_LDPC_EDGE_IDX_W-1:0] w2_edge_reg;
  reg [`CNR_LDPC_COL_W-1:0] w2_column_reg;
  reg [`CNR_LDPC_SHIFT_W-1:0] w2_shift_reg;
  reg [LANES*APP_W-1:0] w2_q_reg;
  reg [LANES-1:0] w2_decision_reg;
  reg [LANES*MSG_W-1:0] w2_message_reg;
  integer lane;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w2_valid_reg <= 1'b0;
    end else begin
      w2_valid_reg <= w1_valid_reg;
    end
    w2_layer_last_reg <= w1_layer_last_reg;
    w2_iter_last_reg  <= w1_iter_last_reg;
    w2_iter_reg       <= w1_iter_reg;
    w2_layer_reg      <= w1_layer_reg;
    w2_edge_reg       <= w1_edge_reg;
    w2_column_reg     <= w1_column;
    w2_shift_reg      <= (w1_shift == {`CNR_LDPC_SHIFT_W{1'b0}}) ? {`CNR_LDPC_SHIFT_W{1'b0}} :
        lift_size - w1_shift;
  end

  always @(posedge clk) begin : new_message
    reg [RESULT_W-1:0] lane_result;
    reg [APP_W-1:0] q;
    reg [MAG_W-1:0] smallest;
    reg [MAG_W+3:0] scaled_full;
    reg [MAG_W-1:0] scaled;
    reg [MSG_W-1:0] magnitude;
    reg sign;
    reg unused_low;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_result = result[lane*RESULT_W+:RESULT_W];
      q = queue_rd_data[lane*ENTRY_W+:APP_W];
      smallest = (lane_result[2*MAG_W+:`CNR_LDPC_COL_W] == w1_position_reg) ?
          lane_result[MAG_W+:MAG_W] : lane_result[0+:MAG_W];
      scaled_full = {smallest, 4'b0000} - {4'b0000, smallest};
      scaled = scaled_full[MAG_W+3:4];
      unused_low = ^scaled_full[3:0];
      magnitude = (scaled > {{(MAG_W - MSG_W + 1) {1'b0}}, MSG_MAX[MSG_W-2:0]}) ?
          MSG_MAX : scaled[MSG_W-1:0];
      sign = lane_result[RESULT_W-1] ^ q[APP_W-1];
      w2_message_reg[lane*MSG_W+:MSG_W] <= sign ? -magnitude : magnitude;
      w2_q_reg[lane*APP_W+:APP_W] <= q;
      w2_decision_reg[lane] <= queue_rd_data[lane*ENTRY_W+APP_W];
    end
  end

  // stage 2: message written, APP = sat(Q + R)
  assign msg_wr_en   = w2_valid_reg;
  assign msg_wr_addr = w2_edge_reg;
  assign msg_wr_data = w2_message_reg;

  reg w3_valid_reg;
  reg w3_layer_last_reg;
  reg w3_iter_last_reg;
  reg [ITER_W-1:0] w3_iter_reg;
  reg [LAYER_SLOT_W-1:0] w3_layer_reg;
  reg [`CNR_LDPC_COL_W-1:0] w3_column_reg;
  reg [`CNR_LDPC_SHIFT_W-1:0] w3_shift_reg;
  reg [LANES*APP_W-1:0] w3_app_reg;
  reg [LANES-1:0] w3_changed_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w3_valid_reg <= 1'b0;
    end else begin
      w3_valid_reg <= w2_valid_reg;
    end
    w3_layer_last_reg <= w2_layer_last_reg;
    w3_iter_last_reg  <= w2_iter_last_reg;
    w3_iter_reg       <= w2_iter_reg;
    w3_layer_reg      <= w2_layer_reg;
    w3_column_reg     <= w2_column_reg;
    w3_shift_reg      <= w2_shift_reg;
  end

  always @(posedge clk) begin : new_app
    reg signed [APP_W:0] sum;
    reg [APP_W-1:0] app;
    reg [MSG_W-1:0] message;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      message = w2_message_reg[lane*MSG_W+:MSG_W];
      sum = $signed({w2_q_reg[lane*APP_W+APP_W-1], w2_q_reg[lane*APP_W+:APP_W]}) +
          $signed({{(APP_W + 1 - MSG_W) {message[MSG_W-1]}}, message});
      if (sum > $signed({1'b0, APP_MAX})) begin
        app = APP_MAX;
      end else if (sum < -$signed({1'b0, APP_MAX})) begin
        app = -APP_MAX;
      end else begin
        app = sum[APP_W-1:0];
      end
      w3_app_reg[lane*APP_W+:APP_W] <= app;
      w3_changed_reg[lane] <= app[APP_W-1] ^ w2_decision_reg[lane];
    end
  end

  // stages 3 and 4: rotation back to column order, changed decisions reduced per codeword
  wire [LANES*APP_W-1:0] rotated;

  cnr_ldpc_engine_shifter #(
      .LANE_W(APP_W),
      .LANES (LANES)
  ) u_shifter (
      .clk     (clk),
      .in_data (w3_app_reg),
      .shift   (w3_shift_reg),
      .lift    (lift),
      .out_data(rotated)
  );

  reg w4_valid_reg;
  reg w4_layer_last_reg;
  reg w4_iter_last_reg;
  reg [ITER_W-1:0] w4_iter_reg;
  reg [LAYER_SLOT_W-1:0] w4_layer_reg;
  reg [`CNR_LDPC_COL_W-1:0] w4_column_reg;
  reg [3:0] w4_changed_reg;
  reg w5_valid_reg;
  reg w5_layer_last_reg;
  reg w5_iter_last_reg;
  reg [ITER_W-1:0] w5_iter_reg;
  reg [LAYER_SLOT_W-1:0] w5_layer_reg;
  reg [`CNR_LDPC_COL_W-1:0] w5_column_reg;
  reg [3:0] w5_changed_reg;
  integer quarter;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w4_valid_reg <= 1'b0;
      w5_valid_reg <= 1'b0;
    end else begin
      w4_valid_reg <= w3_valid_reg;
      w5_valid_reg <= w4_valid_reg;
    end
    w4_layer_last_reg <= w3_layer_last_reg;
    w4_iter_last_reg  <= w3_iter_last_reg;
    w4_iter_reg       <= w3_iter_reg;
    w4_layer_reg      <= w3_layer_reg;
    w4_column_reg     <= w3_column_reg;
    w5_layer_last_reg <= w4_layer_last_reg;
    w5_iter_last_reg  <= w4_iter_last_reg;
    w5_iter_reg       <= w4_iter_reg;
    w5_layer_reg      <= w4_layer_reg;
    w5_column_reg     <= w4_column_reg;
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      w4_changed_reg[quarter] <= |w3_changed_reg[quarter*QUARTER+:QUARTER];
    end
    case (lift)
      `CNR_LDPC_LIFT_24: w5_changed_reg <= w4_changed_reg;
      `CNR_LDPC_LIFT_48:
      w5_changed_reg <= {2'b00, w4_changed_reg[3] | w4_changed_reg[2], w4_changed_reg[1] | w4_changed_reg[0]};
      default: w5_changed_reg <= {3'b000, |w4_changed_reg};
    endcase
  end

  // stage 5: column write, the lanes of a stopped codeword keep their values
  reg [3:0] frozen_quarter;

  always @(*) begin
    case (lift)
      `CNR_LDPC_LIFT_24: frozen_quarter = stopped_reg;
      `CNR_LDPC_LIFT_48: frozen_quarter = {stopped_reg[1], stopped_reg[1], stopped_reg[0], stopped_reg[0]};
      default: frozen_quarter = {4{stopped_reg[0]}};
    endcase
  end

  assign wr_valid = w5_valid_reg;
  assign wr_quarter = {4{w5_valid_reg}} & ~frozen_quarter;
  assign wr_column = w5_column_reg;
  assign wr_data = rotated;

  // early stop at the end of every iteration
  wire [3:0] changed_now = changed_acc_reg | w5_changed_reg;
  wire [3:0] parity_now = parity_acc_reg | parity_mem[w5_layer_reg];
  wire iteration_end = w5_valid_reg && w5_layer_last_reg && w5_iter_last_reg;
  wire [3:0] stop_now = ~(changed_now | parity_now) & ~stopped_reg;
  reg [3:0] stopped_next;
  reg [4*ITER_W-1:0] iter_next;
  integer group;

  always @(*) begin
    stopped_next = stopped_reg;
    iter_next = finish_iter;
    for (group = 0; group < 4; group = group + 1) begin
      if (iteration_end && stop_now[group]) begin
        stopped_next[group] = 1'b1;
        iter_next[group*ITER_W+:ITER_W] = w5_iter_reg;
      end else if (iteration_end && !stopped_reg[group]) begin
        iter_next[group*ITER_W+:ITER_W] = w5_iter_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg          <= 1'b0;
      stopped_reg      <= 4'hF;
      changed_acc_reg  <= 4'h0;
      parity_acc_reg   <= 4'h0;
      finish           <= 1'b0;
      finish_flush_reg <= 1'b0;
      finish_iter      <= {4 * ITER_W{1'b0}};
      finish_decoded   <= 4'h0;
    end else if (start) begin
      run_reg          <= 1'b1;
      stopped_reg      <= (count == 3'd4) ? 4'h0 : (count == 3'd3) ? 4'h8 : (count == 3'd2) ? 4'hC : 4'hE;
      changed_acc_reg  <= 4'h0;
      parity_acc_reg   <= 4'h0;
      finish           <= 1'b0;
      finish_flush_reg <= 1'b0;
      finish_iter      <= {4 * ITER_W{1'b0}};
      finish_decoded   <= 4'h0;
    end else begin
      finish           <= 1'b0;
      finish_flush_reg <= 1'b0;
      if (run_reg && w5_valid_reg) begin
        if (iteration_end) begin
          changed_acc_reg <= 4'h0;
          parity_acc_reg  <= 4'h0;
        end else begin
          changed_acc_reg <= changed_now;
          if (w5_layer_last_reg) begin
            parity_acc_reg <= parity_now;
          end
        end
        stopped_reg <= stopped_next;
        finish_iter <= iter_next;
        if (iteration_end) begin
          finish_decoded <= finish_decoded | stop_now;
        end
        if (iteration_end && ((&stopped_next) || (w5_iter_reg == max_iter))) begin
          run_reg          <= 1'b0;
          finish           <= 1'b1;
          finish_flush_reg <= 1'b1;
        end
      end
    end
  end

endmodule
